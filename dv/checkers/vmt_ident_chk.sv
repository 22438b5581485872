// ============================================================================
// vmt_ident_chk.sv
// Identification array assertions
// ============================================================================

module vmt_ident_chk
  import vmt_pkg::*;
#(
    parameter int unsigned LATENCY = 16
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // disable iff samples the asynchronous reset as a level
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // aligned crossing
    input logic  align_ident_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the resync tag is not part of the list
    input xing_t align_ident_xing,
    /* verilator lint_on UNUSEDSIGNAL */

    // configuration
    input cfg_bank_t [1:0] regs_ident_cfg_bank,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the table select of a write is checked
    input tbl_wr_t         regs_ident_tbl_wr,
    /* verilator lint_on UNUSEDSIGNAL */

    // candidate list
    input logic       ident_disp_valid,
    input cand_list_t ident_disp_list
);

  localparam int unsigned FLIGHT_W = 3;

  // ==========================================================================
  // Crossings in flight
  // ==========================================================================
  logic [FLIGHT_W-1:0] in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else if (align_ident_valid != ident_disp_valid) begin
      in_flight <= align_ident_valid ? in_flight + FLIGHT_W'(1) : in_flight - FLIGHT_W'(1);
    end
  end

  // ==========================================================================
  // Input cadence and table writes
  // ==========================================================================
  a_input_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    align_ident_valid |=> !align_ident_valid [* (CYCLES_PER_XING - 1)]);

  a_table_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_ident_tbl_wr.valid && (regs_ident_tbl_wr.table_sel == TBL_NBR)
    |-> (in_flight == '0) && !align_ident_valid);

  // ==========================================================================
  // One list per crossing, in order
  // ==========================================================================
  logic  [LATENCY-1:0] expect_valid;
  xing_t [LATENCY-1:0] expect_xing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid <= '0;
    end else begin
      expect_valid <= {expect_valid[LATENCY-2:0], align_ident_valid};
    end
  end

  always_ff @(posedge clk) begin
    expect_xing <= {expect_xing[LATENCY-2:0], align_ident_xing};
  end

  a_list_per_crossing :
  assert property (@(posedge clk) disable iff (!rst_n) ident_disp_valid == expect_valid[LATENCY-1]);

  a_list_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    ident_disp_valid |->
      (ident_disp_list.id == expect_xing[LATENCY-1].id) &&
      (ident_disp_list.ts == expect_xing[LATENCY-1].ts) &&
      (ident_disp_list.bank == expect_xing[LATENCY-1].bank) &&
      (ident_disp_list.lut_bank == expect_xing[LATENCY-1].lut_bank) &&
      (ident_disp_list.sync_err == expect_xing[LATENCY-1].sync_err));

  // ==========================================================================
  // Counts, cap and rejection
  // ==========================================================================
  logic [CAP_W-1:0] list_cap;

  assign list_cap = regs_ident_cfg_bank[ident_disp_list.bank].cap;

  a_n_max :
  assert property (@(posedge clk) disable iff (!rst_n)
    ident_disp_valid |-> ident_disp_list.n <= CAND_N_W'(MAX_CAND));

  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n)
    ident_disp_valid |-> ident_disp_list.count <= CAND_COUNT_W'(NUM_SECTORS));

  a_overflow_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
    ident_disp_valid |->
      ident_disp_list.overflow == (ident_disp_list.count > CAND_COUNT_W'(list_cap)));

  a_reject_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    ident_disp_valid && (ident_disp_list.overflow || ident_disp_list.sync_err)
    |-> ident_disp_list.n == '0);

  a_sync_not_evaluated :
  assert property (@(posedge clk) disable iff (!rst_n)
    ident_disp_valid && ident_disp_list.sync_err |-> ident_disp_list.count == '0);

  a_n_equals_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    ident_disp_valid && !ident_disp_list.overflow && !ident_disp_list.sync_err
    |-> CAND_COUNT_W'(ident_disp_list.n) == ident_disp_list.count);

  // ==========================================================================
  // Entries
  // ==========================================================================
  for (genvar entry = 0; entry < MAX_CAND; entry++) begin : g_entry
    a_seed_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      ident_disp_valid && (ident_disp_list.n > CAND_N_W'(entry))
      |-> ident_disp_list.cand[entry].seed < SECTOR_W'(NUM_SECTORS));

    a_unused_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      ident_disp_valid && (ident_disp_list.n <= CAND_N_W'(entry))
      |-> ident_disp_list.cand[entry] == '0);

    if (entry > 0) begin : g_order
      a_seed_increasing :
      assert property (@(posedge clk) disable iff (!rst_n)
        ident_disp_valid && (ident_disp_list.n > CAND_N_W'(entry))
        |-> ident_disp_list.cand[entry].seed > ident_disp_list.cand[entry-1].seed);
    end
  end

endmodule
