// ============================================================================
// vmt_align_bind.sv
// Binds the alignment checker into vmt_align
// ============================================================================

bind vmt_align vmt_align_chk u_align_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .now                       (now),
    .regs_align_cfg_bank       (regs_align_cfg_bank),
    .regs_align_active_bank    (regs_align_active_bank),
    .regs_align_active_lut_bank(regs_align_active_lut_bank),
    .fifo_write                (fifo_write),
    .fifo_pop                  (fifo_pop),
    .fifo_full                 (fifo_full),
    .fifo_empty                (fifo_empty),
    .fifo_overflow             (fifo_overflow),
    .fifo_count                (fifo_count),
    .fifo_flush                (fifo_flush),
    .overflow_q                (overflow_q),
    .head_marker               (head_marker),
    .all_marker                (all_marker),
    .hunting                   (hunting),
    .in_read                   (in_read),
    .in_inject                 (in_inject),
    .stopped                   (stopped),
    .in_wait                   (in_wait),
    .xing_pop                  (xing_pop),
    .discard                   (discard),
    .sync_error                (sync_error),
    .align_all_xing_valid      (align_all_xing_valid),
    .align_all_xing            (align_all_xing),
    .align_spy_inj_req         (align_spy_inj_req),
    .align_spy_inj_id          (align_spy_inj_id),
    .align_regs_commit_ok      (align_regs_commit_ok),
    .align_regs_ev_recovery    (align_regs_ev_recovery)
);
