// ============================================================================
// vmt_cal_grid_bind.sv
// Binds the tower grid checker
// ============================================================================

bind vmt_cal_grid vmt_cal_grid_chk u_grid_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .align_grid_valid    (align_grid_valid),
    .align_grid_xing     (align_grid_xing),
    .align_grid_lanes    (align_grid_lanes),
    .spy_grid_lanes      (spy_grid_lanes),
    .regs_grid_lane_en   (regs_grid_lane_en),
    .regs_grid_tower_mask(regs_grid_tower_mask),
    .grid_step           (grid_step),
    .grid_window         (grid_window),
    .grid_colsum_valid   (grid_colsum_valid),
    .grid_colsum_bank    (grid_colsum_bank),
    .grid_colsum         (grid_colsum),
    .grid_core_sat       (grid_core_sat)
);
