// ============================================================================
// vmt_cal_sums_bind.sv
// Binds the energy sums checker
// ============================================================================

bind vmt_cal_sums vmt_cal_sums_chk u_sums_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .grid_colsum_valid(grid_colsum_valid),
    .grid_colsum_bank (grid_colsum_bank),
    .grid_colsum      (grid_colsum),
    .jet_step         (jet_step),
    .jet_cand         (jet_cand),
    .regs_cfg         (regs_cfg),
    .sums_valid       (sums_valid),
    .sums             (sums),
    .step_active_q    (step_active_q),
    .total_valid_q    (total_valid_q),
    .column_ready_q   (column_ready_q),
    .ht_acc_done_q    (ht_acc_done_q),
    .ht_ready_q       (ht_ready_q)
);
