// ============================================================================
// vmt_cal_egamma_bind.sv
// Binds the e/gamma finder checker
// ============================================================================

bind vmt_cal_egamma vmt_cal_egamma_chk u_egamma_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .regs_cfg (regs_cfg),
    .grid_step(grid_step),
    .eg_step  (eg_step),
    .eg_cand  (eg_cand)
);
