// ============================================================================
// vmt_cal_egamma_chk.sv
// Step, candidate field and peak assertions of the e/gamma finder
// ============================================================================

module vmt_cal_egamma_chk
  import vmt_cal_pkg::*;
#(
    parameter int unsigned LATENCY = 3
) (
    input logic clk,
    // The assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Only the seed of each bank is checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input cal_cfg_t [1:0] regs_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input cal_step_t                      grid_step,
    input cal_step_t                      eg_step,
    input cal_eg_t   [CAL_EG_ANCHORS-1:0] eg_cand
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

  localparam int unsigned ROW_ANCHORS = CAL_CORE_SIZE;
  localparam logic [CAL_EG_ET_W-1:0] CLUSTER_MAX = CAL_EG_ET_W'(4 * (int'(CAL_ENERGY_SAT) - 1));

  // ==========================================================================
  // Step line
  // ==========================================================================
  cal_step_t [LATENCY-1:0] step_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_line <= '0;
    end else begin
      step_line <= {step_line[LATENCY-2:0], grid_step};
    end
  end

  ast_step_delay :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) eg_step == step_line[LATENCY-1])
  else $error("eg_step %h differs from grid_step %0d cycles before", eg_step, LATENCY);

  ast_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !eg_step.valid |-> eg_cand == '0)
  else $error("candidates without a phase");

  // ==========================================================================
  // Candidate fields
  // ==========================================================================
  for (genvar k = 0; k < CAL_EG_ANCHORS; k++) begin : g_cand
    localparam logic ROW = 1'(k / ROW_ANCHORS);
    localparam logic [CAL_EG_POS_W-1:0] PHI = CAL_EG_POS_W'(k % ROW_ANCHORS);

    ast_empty_zero :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !eg_cand[k].valid |-> eg_cand[k] == '0)
    else $error("entry %0d has fields without a candidate", k);

    ast_position :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        eg_cand[k].valid |-> eg_cand[k].eta == {eg_step.phase, ROW} && eg_cand[k].phi == PHI)
    else $error("entry %0d reports eta %0d phi %0d", k, eg_cand[k].eta, eg_cand[k].phi);

    ast_seed :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        eg_cand[k].valid |-> eg_cand[k].et >= regs_cfg[eg_step.bank].eg_seed)
    else $error("entry %0d below EG_SEED with et %0d", k, eg_cand[k].et);

    // Four unsaturated towers reach 1016 at most, so 1023 means saturated.
    ast_et_range :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        eg_cand[k].valid |-> eg_cand[k].et <= CLUSTER_MAX || eg_cand[k].et == CAL_EG_ET_SAT)
    else $error("entry %0d has et %0d", k, eg_cand[k].et);

    ast_saturated_flag :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        eg_cand[k].valid && eg_cand[k].et == CAL_EG_ET_SAT |-> eg_cand[k].sat_any)
    else $error("entry %0d saturated without sat_any", k);
  end

  // ==========================================================================
  // Neighbouring peaks
  // ==========================================================================
  // The tie rule leaves at most one local maximum among two neighbouring
  // anchors, and both anchor rows of a phase are side by side.
  for (genvar q = 0; q < ROW_ANCHORS; q++) begin : g_pair
    ast_pair_below :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !(eg_cand[q].valid && eg_cand[q+ROW_ANCHORS].valid))
    else $error("candidates at column %0d of both anchor rows", q);

    if (q + 1 < ROW_ANCHORS) begin : g_right
      ast_pair_right :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          !(eg_cand[q].valid && eg_cand[q+1].valid) &&
          !(eg_cand[q+ROW_ANCHORS].valid && eg_cand[q+ROW_ANCHORS+1].valid))
      else $error("candidates at columns %0d and %0d of one row", q, q + 1);

      ast_pair_diagonal :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          !(eg_cand[q].valid && eg_cand[q+ROW_ANCHORS+1].valid) &&
          !(eg_cand[q+1].valid && eg_cand[q+ROW_ANCHORS].valid))
      else $error("diagonal candidates at columns %0d and %0d", q, q + 1);
    end
  end

endmodule
