// ============================================================================
// vmt_cal_regs_bind.sv
// Binds the register file checker
// ============================================================================

bind vmt_cal_regs vmt_cal_regs_chk #(
    .INFLIGHT_W  (INFLIGHT_W),
    .NUM_COUNTERS(NUM_COUNTERS)
) u_regs_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .psel             (psel),
    .penable          (penable),
    .paddr            (paddr),
    .pwrite           (pwrite),
    .prdata           (prdata),
    .last_id          (align_status.last_id),
    .pready           (pready),
    .pslverr          (pslverr),
    .regs_cfg         (regs_cfg),
    .regs_active_bank (regs_active_bank),
    .regs_commit_ready(regs_commit_ready),
    .regs_enable      (regs_enable),
    .regs_spy_req     (regs_spy_req),
    .spy_regs_resp    (spy_regs_resp),
    .align_event      (align_event),
    .frame_done       (frame_done),
    .apb_wdata_q      (apb_wdata_q),
    .frame_done_valid (frame_done_valid),
    .irq              (irq),
    .commit_pending_q (commit_pending_q),
    .block_idle       (block_idle),
    .wr_err           (wr_err),
    .err_q            (err_q),
    .irq_en_q         (irq_en_q),
    .lane_en_q        (lane_en_q),
    .mask_q           (mask_q),
    .shadow_q         (shadow_q),
    .inflight_q       (inflight_q),
    .cnt_value        (cnt_value),
    .cnt_clear        (cnt_clear)
);
