// ============================================================================
// vmt_cal_sums_chk.sv
// Energy sums assertions and reference sums
// ============================================================================

module vmt_cal_sums_chk
  import vmt_cal_pkg::*;
(
    input logic clk,
    // The assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Only some fields of each record are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                                 grid_colsum_valid,
    input logic                                                 grid_colsum_bank,
    input logic      [     CAL_CORE_SIZE-1:0][CAL_COLSUM_W-1:0] grid_colsum,
    input cal_step_t                                            jet_step,
    input cal_jet_t  [CAL_JETS_PER_PHASE-1:0]                   jet_cand,
    input cal_cfg_t  [                   1:0]                   regs_cfg,
    input logic                                                 sums_valid,
    input cal_sums_t                                            sums,
    /* verilator lint_on UNUSEDSIGNAL */

    // internal state
    input logic step_active_q,
    input logic total_valid_q,
    input logic column_ready_q,
    input logic ht_acc_done_q,
    input logic ht_ready_q
);

  // ==========================================================================
  // Reset gate
  // ==========================================================================
  // Reset loads a key rather than a single bit, so that no random start state
  // passes for a reset and nothing is checked before the first one.
  localparam logic [31:0] RESET_KEY = 32'h6a09_e667;

  logic [31:0] reset_key_q;
  logic        reset_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_key_q <= RESET_KEY;
    end
  end

  assign reset_seen = reset_key_q == RESET_KEY;

  localparam int unsigned REF_DEPTH = 4;
  localparam int unsigned REF_PTR_W = $clog2(REF_DEPTH);
  localparam int unsigned REF_LEVEL_W = REF_PTR_W + 1;
  localparam int SUM_MAX = (1 << CAL_SUM_W) - 1;
  localparam int MISS_MAX = (1 << (CAL_SUM_W - 1)) - 1;
  localparam int MISS_MIN = -(1 << (CAL_SUM_W - 1));
  localparam logic [CAL_PHASE_W-1:0] LAST_PHASE = CAL_PHASE_W'(CAL_PHASES - 1);

  typedef struct packed {
    logic                        ovf;
    logic [CAL_SUM_W-1:0]        et;
    logic signed [CAL_SUM_W-1:0] ex;
    logic signed [CAL_SUM_W-1:0] ey;
  } column_ref_t;

  typedef struct packed {
    logic                 ovf;
    logic [CAL_SUM_W-1:0] ht;
  } ht_ref_t;

  function automatic int clip(int value, int low, int high);
    return (value > high) ? high : (value < low) ? low : value;
  endfunction

  // ==========================================================================
  // Reference column sums
  // ==========================================================================
  // The exact products are summed in 32 bits and floored by an arithmetic
  // shift, independent of the pipelined accumulators.
  column_ref_t column_ref;

  always_comb begin
    int et_exact;
    int ex_exact;
    int ey_exact;
    et_exact = 0;
    ex_exact = 0;
    ey_exact = 0;
    for (int k = 0; k < CAL_CORE_SIZE; k++) begin
      et_exact += int'(grid_colsum[k]);
      ex_exact += int'(grid_colsum[k]) * int'($signed(regs_cfg[grid_colsum_bank].cos[k]));
      ey_exact += int'(grid_colsum[k]) * int'($signed(regs_cfg[grid_colsum_bank].sin[k]));
    end
    ex_exact = ex_exact >>> CAL_COEF_SHIFT;
    ey_exact = ey_exact >>> CAL_COEF_SHIFT;
    column_ref.et = CAL_SUM_W'(clip(et_exact, 0, SUM_MAX));
    column_ref.ex = CAL_SUM_W'(clip(ex_exact, MISS_MIN, MISS_MAX));
    column_ref.ey = CAL_SUM_W'(clip(ey_exact, MISS_MIN, MISS_MAX));
    column_ref.ovf = (et_exact > SUM_MAX) || (ex_exact > MISS_MAX) || (ex_exact < MISS_MIN) ||
        (ey_exact > MISS_MAX) || (ey_exact < MISS_MIN);
  end

  // ==========================================================================
  // Reference HT
  // ==========================================================================
  int ht_phase;
  int ht_total_q;
  ht_ref_t ht_ref;

  always_comb begin
    ht_phase = 0;
    for (int k = 0; k < CAL_JETS_PER_PHASE; k++) begin
      if (jet_cand[k].valid && jet_cand[k].et >= regs_cfg[jet_step.bank].ht_thr) begin
        ht_phase += int'(jet_cand[k].et);
      end
    end
    ht_ref.ht  = CAL_SUM_W'(clip(ht_total_q + ht_phase, 0, SUM_MAX));
    ht_ref.ovf = (ht_total_q + ht_phase) > SUM_MAX;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ht_total_q <= 0;
    end else if (jet_step.valid) begin
      ht_total_q <= ((jet_step.phase == '0) ? 0 : ht_total_q) + ht_phase;
    end
  end

  logic ht_last;

  assign ht_last = jet_step.valid && (jet_step.phase == LAST_PHASE);

  // ==========================================================================
  // Expected results in crossing order
  // ==========================================================================
  column_ref_t [  REF_DEPTH-1:0] column_mem;
  ht_ref_t     [  REF_DEPTH-1:0] ht_mem;
  logic        [  REF_PTR_W-1:0] column_wr_q;
  logic        [  REF_PTR_W-1:0] column_rd_q;
  logic        [REF_LEVEL_W-1:0] column_level_q;
  logic        [  REF_PTR_W-1:0] ht_wr_q;
  logic        [  REF_PTR_W-1:0] ht_rd_q;
  logic        [REF_LEVEL_W-1:0] ht_level_q;
  column_ref_t                   column_expect;
  ht_ref_t                       ht_expect;

  assign column_expect = column_mem[column_rd_q];
  assign ht_expect     = ht_mem[ht_rd_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_mem     <= '0;
      column_wr_q    <= '0;
      column_rd_q    <= '0;
      column_level_q <= '0;
      ht_mem         <= '0;
      ht_wr_q        <= '0;
      ht_rd_q        <= '0;
      ht_level_q     <= '0;
    end else begin
      if (grid_colsum_valid) begin
        column_mem[column_wr_q] <= column_ref;
        column_wr_q             <= column_wr_q + 1'b1;
      end
      if (ht_last) begin
        ht_mem[ht_wr_q] <= ht_ref;
        ht_wr_q         <= ht_wr_q + 1'b1;
      end
      if (sums_valid) begin
        column_rd_q <= column_rd_q + 1'b1;
        ht_rd_q     <= ht_rd_q + 1'b1;
      end
      column_level_q <= column_level_q + REF_LEVEL_W'(grid_colsum_valid) - REF_LEVEL_W'(sums_valid);
      ht_level_q <= ht_level_q + REF_LEVEL_W'(ht_last) - REF_LEVEL_W'(sums_valid);
    end
  end

  // ==========================================================================
  // Inputs
  // ==========================================================================
  ast_jet_phase_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      jet_step.valid && jet_step.phase != '0 |->
          $past(
      jet_step.valid
  ) && $past(
      jet_step.phase
  ) + 1'b1 == jet_step.phase && $past(
      jet_step.bank
  ) == jet_step.bank)
  else $error("jet phase %0d out of order", $sampled(jet_step.phase));

  // The multipliers read the column sums in the eight cycles after the pulse.
  ast_colsum_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_colsum_valid |=> !grid_colsum_valid [* CAL_XING_CYCLES - 1])
  else $error("column sums pulsed twice within a crossing");

  ast_colsum_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) step_active_q |-> $stable(
      grid_colsum
  ) && $stable(
      grid_colsum_bank
  ))
  else $error("column sums changed while the multipliers read them");

  // ==========================================================================
  // Pairing
  // ==========================================================================
  ast_column_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) total_valid_q |-> !column_ready_q)
  else $error("column sums of a crossing overwritten before the output");

  ast_ht_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ht_acc_done_q |-> !ht_ready_q)
  else $error("HT of a crossing overwritten before the output");

  ast_column_level :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) column_level_q <= REF_LEVEL_W'(2))
  else $error("%0d column sums waiting for the output", $sampled(column_level_q));

  ast_ht_level :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ht_level_q <= REF_LEVEL_W'(2))
  else $error("%0d HT totals waiting for the output", $sampled(ht_level_q));

  // ==========================================================================
  // Output
  // ==========================================================================
  ast_valid_complete :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sums_valid |-> column_level_q != '0 && ht_level_q != '0)
  else $error("sums pulse without both parts of a crossing");

  ast_valid_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sums_valid |=> !sums_valid)
  else $error("sums valid high for two cycles");

  ast_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !sums_valid |-> $stable(sums))
  else $error("sums changed without a pulse");

  ast_et_value :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sums_valid |-> sums.et == column_expect.et)
  else $error("et %0d, expected %0d", $sampled(sums.et), $sampled(column_expect.et));

  ast_ex_value :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sums_valid |-> sums.ex == column_expect.ex)
  else $error("ex %0d, expected %0d", $sampled(sums.ex), $sampled(column_expect.ex));

  ast_ey_value :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sums_valid |-> sums.ey == column_expect.ey)
  else $error("ey %0d, expected %0d", $sampled(sums.ey), $sampled(column_expect.ey));

  ast_ht_value :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sums_valid |-> sums.ht == ht_expect.ht)
  else $error("ht %0d, expected %0d", $sampled(sums.ht), $sampled(ht_expect.ht));

  ast_ovf :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sums_valid |-> sums.ovf == (column_expect.ovf || ht_expect.ovf))
  else $error("ovf %0d disagrees with the reference", $sampled(sums.ovf));

endmodule
