// ============================================================================
// vmt_cal_spy_bind.sv
// Binds the spy checker
// ============================================================================

bind vmt_cal_spy vmt_cal_spy_chk #(
    .ADMIT_DEPTH(ADMIT_DEPTH),
    .LEVEL_W    (ADMIT_LEVEL_W)
) u_spy_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .regs_spy_req         (regs_spy_req),
    .spy_regs_resp        (spy_regs_resp),
    .align_xing           (align_xing),
    .spy_regs_frozen      (spy_regs_frozen),
    .active_opmode        (active_opmode),
    .regs_spy_freeze      (regs_spy_freeze),
    .align_xing_valid     (align_xing_valid),
    .align_spy_fetch_valid(align_spy_fetch_valid),
    .spy_grid_lanes       (spy_grid_lanes),
    .frm_valid            (frm_valid),
    .frm_first            (frm_first),
    .in_record            (in_record),
    .row_write_q          (row_write_q),
    .fetch_q              (fetch_q),
    .fetch_read           (fetch_read),
    .fetch_data_q         (fetch_data_q),
    .cmd_in_go            (cmd_in_go),
    .cmd_out_go           (cmd_out_go),
    .beat_write           (beat_write),
    .admit_head           (admit_head),
    .out_record_q         (out_record_q),
    .out_beat_q           (out_beat_q),
    .admitted_q           (admitted_q)
);
