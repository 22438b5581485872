// ============================================================================
// vmt_decision_bind.sv
// Binds the decision builder checker
// ============================================================================

bind vmt_decision vmt_decision_chk #(
    .NUM_RING (NUM_RING),
    .RING_ID_W(RING_ID_W),
    .LEVEL_W  (LEVEL_W)
) u_decision_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .now                 (now),
    .regs_dec_cfg_bank   (regs_dec_cfg_bank),
    .align_dec_valid     (align_dec_valid),
    .align_dec_xing      (align_dec_xing),
    .disp_dec_count_valid(disp_dec_count_valid),
    .disp_dec_count      (disp_dec_count),
    .pool_dec_valid      (pool_dec_valid),
    .pool_dec_result     (pool_dec_result),
    .dec_valid           (dec_valid),
    .dec_data            (dec_data),
    .dec_all_open        (dec_all_open),
    .dec_disp_close_valid(dec_disp_close_valid),
    .dec_disp_close_id   (dec_disp_close_id),
    .dec_all_abort_valid (dec_all_abort_valid),
    .dec_all_abort_id    (dec_all_abort_id),
    .dec_spy_row_valid   (dec_spy_row_valid),
    .dec_spy_row         (dec_spy_row),
    .queue_head_valid    (queue_head_valid),
    .queue_head_time     (queue_head_time),
    .queue_full          (queue_full),
    .queue_level         (queue_level),
    .bank_dec            (bank_dec),
    .lut_dec             (lut_dec),
    .bank_inflight       (bank_inflight),
    .lut_inflight        (lut_inflight)
);
