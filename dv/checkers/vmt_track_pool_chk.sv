// ============================================================================
// vmt_track_pool_chk.sv
// Tracking pool assertions
// ============================================================================

module vmt_track_pool_chk
  import vmt_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES
) (
    input logic clk,
    // Assertions sample the asynchronous reset as their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // ports
    /* verilator lint_off UNUSEDSIGNAL */
    // only the identifier of a candidate and the bank of a write have rules
    input eng_cand_t            gath_pool_cand,
    input pt_wr_t               regs_pool_pt_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 gath_pool_valid,
    input logic                 pool_gath_ready,
    input logic                 dec_pool_abort_valid,
    input logic      [ID_W-1:0] dec_pool_abort_id,
    input logic                 pool_dec_valid,
    input result_t              pool_dec_result,

    // engines and table slots
    input logic               phase,
    input logic               load_take,
    input logic [ENGINES-1:0] pool_eng_load,
    input logic [ENGINES-1:0] eng_pool_busy,
    input logic [ENGINES-1:0] pool_eng_grant,
    input logic [ENGINES-1:0] eng_lut_valid,
    input logic [ENGINES-1:0] eng_lut_bank
);

  localparam int unsigned AGE_W = 8;
  localparam int unsigned OUTSTANDING_W = 5;

  // ==========================================================================
  // Loads
  // ==========================================================================
  a_load_one_engine :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pool_eng_load));

  a_load_into_free :
  assert property (@(posedge clk) disable iff (!rst_n) (pool_eng_load & eng_pool_busy) == '0);

  a_load_needs_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_take |-> (gath_pool_valid && pool_gath_ready && (pool_eng_load != '0)));

  a_ready_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (pool_gath_ready == !(&eng_pool_busy)));

  // ==========================================================================
  // Table slots
  // ==========================================================================
  for (genvar copy = 0; copy < ENGINES / 2; copy++) begin : g_copy
    a_slot_not_shared :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(eng_lut_valid[2*copy] && eng_lut_valid[2*copy+1]));

    a_slot_even :
    assert property (@(posedge clk) disable iff (!rst_n) eng_lut_valid[2*copy] |-> !phase);

    a_slot_odd :
    assert property (@(posedge clk) disable iff (!rst_n) eng_lut_valid[2*copy+1] |-> phase);
  end

  // The table takes a write one cycle after the port, so the written bank
  // must not be looked up in either cycle.
  logic write_valid_s1;
  logic write_bank_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_s1 <= 1'b0;
      write_bank_s1  <= 1'b0;
    end else begin
      write_valid_s1 <= regs_pool_pt_wr.valid;
      write_bank_s1  <= regs_pool_pt_wr.bank;
    end
  end

  a_write_other_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_pool_pt_wr.valid |->
      ((eng_lut_valid & (regs_pool_pt_wr.bank ? eng_lut_bank : ~eng_lut_bank)) == '0));

  a_staged_write_other_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid_s1 |-> ((eng_lut_valid & (write_bank_s1 ? eng_lut_bank : ~eng_lut_bank)) == '0));

  // ==========================================================================
  // Engine occupancy
  // ==========================================================================
  logic [ENGINES-1:0][AGE_W-1:0] engine_age;
  logic [ENGINES-1:0][ ID_W-1:0] engine_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_age <= '0;
      engine_id  <= '0;
    end else begin
      for (int eng = 0; eng < ENGINES; eng++) begin
        if (pool_eng_load[eng]) begin
          engine_age[eng] <= AGE_W'(1);
          engine_id[eng]  <= gath_pool_cand.id;
        end else if (eng_pool_busy[eng] && (engine_age[eng] != '1)) begin
          engine_age[eng] <= engine_age[eng] + AGE_W'(1);
        end
      end
    end
  end

  for (genvar eng = 0; eng < ENGINES; eng++) begin : g_eng
    // busy in cycles 1 to R - 1 after a load in cycle 0 and a result in R
    a_busy_budget :
    assert property (@(posedge clk) disable iff (!rst_n)
        eng_pool_busy[eng] |-> (engine_age[eng] < AGE_W'(TRACK_BUDGET)));

    a_result_id :
    assert property (@(posedge clk) disable iff (!rst_n)
        pool_eng_grant[eng] |=> (pool_dec_result.id == $past(
        engine_id[eng]
    )));

    a_grant_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        pool_eng_grant[eng] |-> eng_pool_busy[eng]);

    a_free_by_result_or_abort :
    assert property (@(posedge clk) disable iff (!rst_n)
        (eng_pool_busy[eng] && !pool_eng_grant[eng]
         && !(dec_pool_abort_valid && (dec_pool_abort_id == engine_id[eng])))
        |=> eng_pool_busy[eng]);

    a_abort_frees :
    assert property (@(posedge clk) disable iff (!rst_n)
        (dec_pool_abort_valid && eng_pool_busy[eng] && (dec_pool_abort_id == engine_id[eng]))
        |=> !eng_pool_busy[eng]);
  end

  a_grant_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pool_eng_grant));

  a_result_follows_grant :
  assert property (@(posedge clk) disable iff (!rst_n) (pool_eng_grant != '0) |=> pool_dec_valid);

  a_result_needs_grant :
  assert property (@(posedge clk) disable iff (!rst_n) (pool_eng_grant == '0) |=> !pool_dec_valid);

  // ==========================================================================
  // Results per identifier
  // ==========================================================================
  logic [NUM_IDS-1:0][OUTSTANDING_W-1:0] outstanding;
  logic [NUM_IDS-1:0]                    killed;
  logic                                  abort_valid_s1;
  logic                                  abort_valid_s2;
  logic [   ID_W-1:0]                    abort_id_s1;
  logic [   ID_W-1:0]                    abort_id_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding    <= '0;
      killed         <= '0;
      abort_valid_s1 <= 1'b0;
      abort_valid_s2 <= 1'b0;
      abort_id_s1    <= '0;
      abort_id_s2    <= '0;
    end else begin
      abort_valid_s1 <= dec_pool_abort_valid;
      abort_valid_s2 <= abort_valid_s1;
      abort_id_s1    <= dec_pool_abort_id;
      abort_id_s2    <= abort_id_s1;
      for (int id = 0; id < NUM_IDS; id++) begin
        if (dec_pool_abort_valid && (dec_pool_abort_id == ID_W'(id))) begin
          outstanding[id] <= '0;
        end else begin
          outstanding[id] <= outstanding[id]
              + OUTSTANDING_W'(load_take && (gath_pool_cand.id == ID_W'(id)))
              - OUTSTANDING_W'(pool_dec_valid && (pool_dec_result.id == ID_W'(id)));
        end
        if (load_take && (gath_pool_cand.id == ID_W'(id))) begin
          killed[id] <= 1'b0;
        end else if (abort_valid_s2 && (abort_id_s2 == ID_W'(id))) begin
          killed[id] <= 1'b1;
        end
      end
    end
  end

  a_result_was_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_dec_valid |-> (outstanding[pool_dec_result.id] != '0));

  a_no_result_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_dec_valid |-> !killed[pool_dec_result.id]);

  // ==========================================================================
  // Result word
  // ==========================================================================
  a_result_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_dec_valid |-> (pool_dec_result.pt1 >= pool_dec_result.pt2));

  a_result_tracks :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_dec_valid |-> (pool_dec_result.tracks <= TRACKS_W'(PADS_SMALL)));

  a_result_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pool_dec_valid && (pool_dec_result.tracks == '0))
      |-> ((pool_dec_result.pt1 == '0) && (pool_dec_result.pt2 == '0)));

  a_result_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pool_dec_valid && (pool_dec_result.tracks == TRACKS_W'(1))) |-> (pool_dec_result.pt2 == '0));

endmodule
