// ============================================================================
// vmt_cal_cover_bind.sv
// Binds the cover points into vmt_cal_top
// ============================================================================

bind vmt_cal_top vmt_cal_cover u_cover (
    .clk                 (clk),
    .rst_n               (rst_sync_n),
    .regs_all_cfg        (regs_all_cfg),
    .regs_all_active_bank(regs_all_active_bank),
    .grid_find_step      (grid_find_step),
    .grid_find_window    (grid_find_window),
    .align_all_xing      (align_all_xing),
    .align_all_xing_valid(align_all_xing_valid),
    .align_regs_event    (align_regs_event),
    .frm_valid           (frm_valid),
    .frm_first           (frm_first),
    .frm_data            (frm_data)
);
