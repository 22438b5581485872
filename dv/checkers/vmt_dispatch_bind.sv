// ============================================================================
// vmt_dispatch_bind.sv
// Binds the dispatcher checker
// ============================================================================

bind vmt_dispatch vmt_dispatch_chk u_vmt_dispatch_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ident_disp_valid    (ident_disp_valid),
    .dec_disp_open       (dec_disp_open),
    .dec_disp_abort_valid(dec_disp_abort_valid),
    .dec_disp_abort_id   (dec_disp_abort_id),
    .gath_disp_free      (gath_disp_free),
    .disp_gath_wr_valid  (disp_gath_wr_valid),
    .disp_gath_wr_slot   (disp_gath_wr_slot),
    .disp_gath_wr_cand   (disp_gath_wr_cand),
    .req_valid           (req_valid),
    .req_ready           (req_ready),
    .req_data            (req_data),
    .disp_dec_count_valid(disp_dec_count_valid),
    .disp_dec_count      (disp_dec_count),
    .disp_regs_idle      (disp_regs_idle),
    .list_queue          (list_queue),
    .list_direct         (list_direct),
    .queue_count_q       (queue_count_q),
    .direct_valid_q      (direct_valid_q),
    .cur_finish          (cur_finish),
    .cur_issue           (cur_issue),
    .m1_tbl_write        (m1_tbl_write),
    .lane_push           (lane_push_s3),
    .fifo_count          (fifo_count)
);
