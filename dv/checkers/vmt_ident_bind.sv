// ============================================================================
// vmt_ident_bind.sv
// Binds the identification checker into vmt_ident
// ============================================================================

bind vmt_ident vmt_ident_chk u_ident_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .align_ident_valid  (align_ident_valid),
    .align_ident_xing   (align_ident_xing),
    .regs_ident_cfg_bank(regs_ident_cfg_bank),
    .regs_ident_tbl_wr  (regs_ident_tbl_wr),
    .ident_disp_valid   (ident_disp_valid),
    .ident_disp_list    (ident_disp_list)
);
