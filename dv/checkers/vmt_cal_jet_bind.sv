// ============================================================================
// vmt_cal_jet_bind.sv
// Binds the jet finder checker
// ============================================================================

bind vmt_cal_jet vmt_cal_jet_chk #(
    .LATENCY(LATENCY)
) u_jet_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .grid_step  (grid_step),
    .grid_window(grid_window),
    .regs_cfg   (regs_cfg),
    .jet_step   (jet_step),
    .jet_cand   (jet_cand)
);
