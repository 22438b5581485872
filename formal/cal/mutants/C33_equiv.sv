// ============================================================================
// C33_equiv.sv
// Sums block against its phase_last_q reset mutant
// ============================================================================

module C33_equiv
  import vmt_cal_pkg::*;
(
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 grid_colsum_valid,
    input logic                                                 grid_colsum_bank,
    input logic      [     CAL_CORE_SIZE-1:0][CAL_COLSUM_W-1:0] grid_colsum,
    input cal_step_t                                            jet_step,
    input cal_jet_t  [CAL_JETS_PER_PHASE-1:0]                   jet_cand,
    input cal_cfg_t  [                   1:0]                   regs_cfg
);

  // ==========================================================================
  // Original and mutant
  // ==========================================================================
  logic sums_valid_orig;
  logic sums_valid_mut;
  cal_sums_t sums_orig;
  cal_sums_t sums_mut;

  vmt_cal_sums u_orig (
      .clk(clk),
      .rst_n(rst_n),
      .grid_colsum_valid(grid_colsum_valid),
      .grid_colsum_bank(grid_colsum_bank),
      .grid_colsum(grid_colsum),
      .jet_step(jet_step),
      .jet_cand(jet_cand),
      .regs_cfg(regs_cfg),
      .sums_valid(sums_valid_orig),
      .sums(sums_orig)
  );

  vmt_cal_sums_mutant u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .grid_colsum_valid(grid_colsum_valid),
      .grid_colsum_bank(grid_colsum_bank),
      .grid_colsum(grid_colsum),
      .jet_step(jet_step),
      .jet_cand(jet_cand),
      .regs_cfg(regs_cfg),
      .sums_valid(sums_valid_mut),
      .sums(sums_mut)
  );

  // ==========================================================================
  // Register pairs
  // ==========================================================================
  logic state_same;
  logic phase_last_q_same;

  assign state_same = {
    u_orig.coef_q,
    u_orig.colsum_bank_q,
    u_orig.column_done_q,
    u_orig.column_ovf_q,
    u_orig.column_pair_q,
    u_orig.column_q,
    u_orig.column_ready_q,
    u_orig.et_acc_q,
    u_orig.et_q,
    u_orig.et_total_q,
    u_orig.ex_q,
    u_orig.ey_q,
    u_orig.half_first_q,
    u_orig.half_high_q,
    u_orig.half_last_q,
    u_orig.half_low_q,
    u_orig.half_valid_q,
    u_orig.high_acc_q,
    u_orig.high_lower_q,
    u_orig.high_part_q,
    u_orig.high_top_q,
    u_orig.high_total_q,
    u_orig.high_upper_q,
    u_orig.ht_acc_done_q,
    u_orig.ht_acc_q,
    u_orig.ht_ovf_q,
    u_orig.ht_q,
    u_orig.ht_ready_q,
    u_orig.low_acc_q,
    u_orig.low_lower_q,
    u_orig.low_part_q,
    u_orig.low_total_q,
    u_orig.low_upper_q,
    u_orig.operand_first_q,
    u_orig.operand_last_q,
    u_orig.operand_valid_q,
    u_orig.part_first_q,
    u_orig.part_last_q,
    u_orig.part_pair_q,
    u_orig.part_valid_q,
    u_orig.phase_first_q,
    u_orig.phase_sum_q,
    u_orig.phase_valid_q,
    u_orig.product_first_q,
    u_orig.product_last_q,
    u_orig.product_valid_q,
    u_orig.step_active_q,
    u_orig.step_q,
    u_orig.term_first_q,
    u_orig.term_last_q,
    u_orig.term_q,
    u_orig.term_valid_q,
    u_orig.total_valid_q
  } == {
    u_mut.coef_q,
    u_mut.colsum_bank_q,
    u_mut.column_done_q,
    u_mut.column_ovf_q,
    u_mut.column_pair_q,
    u_mut.column_q,
    u_mut.column_ready_q,
    u_mut.et_acc_q,
    u_mut.et_q,
    u_mut.et_total_q,
    u_mut.ex_q,
    u_mut.ey_q,
    u_mut.half_first_q,
    u_mut.half_high_q,
    u_mut.half_last_q,
    u_mut.half_low_q,
    u_mut.half_valid_q,
    u_mut.high_acc_q,
    u_mut.high_lower_q,
    u_mut.high_part_q,
    u_mut.high_top_q,
    u_mut.high_total_q,
    u_mut.high_upper_q,
    u_mut.ht_acc_done_q,
    u_mut.ht_acc_q,
    u_mut.ht_ovf_q,
    u_mut.ht_q,
    u_mut.ht_ready_q,
    u_mut.low_acc_q,
    u_mut.low_lower_q,
    u_mut.low_part_q,
    u_mut.low_total_q,
    u_mut.low_upper_q,
    u_mut.operand_first_q,
    u_mut.operand_last_q,
    u_mut.operand_valid_q,
    u_mut.part_first_q,
    u_mut.part_last_q,
    u_mut.part_pair_q,
    u_mut.part_valid_q,
    u_mut.phase_first_q,
    u_mut.phase_sum_q,
    u_mut.phase_valid_q,
    u_mut.product_first_q,
    u_mut.product_last_q,
    u_mut.product_valid_q,
    u_mut.step_active_q,
    u_mut.step_q,
    u_mut.term_first_q,
    u_mut.term_last_q,
    u_mut.term_q,
    u_mut.term_valid_q,
    u_mut.total_valid_q
  };

  // The mutant alone can hold phase_last_q after reset, while phase_valid_q
  // is still clear, and ht_acc_done_q reads the flag only beside it.
  assign phase_last_q_same = (u_orig.phase_last_q == u_mut.phase_last_q) || !u_orig.phase_valid_q;

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Equal ports
  // ==========================================================================
  always_comb begin
    assert (sums_valid_orig == sums_valid_mut);
    assert (sums_orig == sums_mut);
  end

  // ==========================================================================
  // Induction strengthening
  // ==========================================================================
  always_comb begin
    assert (state_same);
    assert (phase_last_q_same);
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    cover (!first_q && rst_n && (u_orig.phase_last_q != u_mut.phase_last_q));
    cover (!first_q && sums_valid_orig && (sums_orig.ht != '0));
  end

endmodule
