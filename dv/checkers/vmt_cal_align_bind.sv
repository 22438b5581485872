// ============================================================================
// vmt_cal_align_bind.sv
// Binds the alignment checker into vmt_cal_align
// ============================================================================

bind vmt_cal_align vmt_cal_align_chk u_align_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .regs_align_enable      (regs_align_enable),
    .regs_align_lane_en     (regs_align_lane_en),
    .regs_align_cfg         (regs_align_cfg),
    .regs_align_active_bank (regs_align_active_bank),
    .regs_align_commit_ready(regs_align_commit_ready),
    .stamp                  (stamp),
    .fifo_write             (fifo_write),
    .fifo_pop               (fifo_pop),
    .fifo_flush             (fifo_flush),
    .fifo_full              (fifo_full),
    .fifo_empty             (fifo_empty),
    .fifo_overflow          (fifo_overflow),
    .fifo_head              (fifo_head),
    .overflow_q             (overflow_q),
    .head_marker            (head_marker),
    .all_marker             (all_marker),
    .state_q                (state_q),
    .since_q                (since_q),
    .wait_q                 (wait_q),
    .floor_q                (floor_q),
    .hunting                (hunting),
    .in_wait                (in_wait),
    .in_read                (in_read),
    .in_inject              (in_inject),
    .link_pop               (link_pop),
    .inject_pop             (inject_pop),
    .xing_pop               (xing_pop),
    .keep                   (keep),
    .sync_error             (sync_error),
    .align_xing_valid       (align_xing_valid),
    .align_xing             (align_xing),
    .align_spy_fetch_valid  (align_spy_fetch_valid),
    .align_spy_fetch_row    (align_spy_fetch_row),
    .align_regs_status      (align_regs_status),
    .align_regs_event       (align_regs_event)
);
