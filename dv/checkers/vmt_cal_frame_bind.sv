// ============================================================================
// vmt_cal_frame_bind.sv
// Binds the frame builder checker
// ============================================================================

bind vmt_cal_frame vmt_cal_frame_chk #(
    .HEADER_LEVEL_W(HEADER_LEVEL_W),
    .CORE_LEVEL_W  (CORE_LEVEL_W),
    .RESULT_LEVEL_W(RESULT_LEVEL_W),
    .LEVEL_W       (LEVEL_W)
) u_frame_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .stamp           (stamp),
    .align_xing_valid(align_xing_valid),
    .align_xing      (align_xing),
    .grid_core_sat   (grid_core_sat),
    .grid_core_valid (grid_core_valid),
    .eg_valid        (eg_valid),
    .eg_top          (eg_top),
    .eg_count        (eg_count),
    .jet_valid       (jet_valid),
    .jet_top         (jet_top),
    .jet_count       (jet_count),
    .sums_valid      (sums_valid),
    .sums            (sums),
    .frm_valid       (frm_valid),
    .frm_first       (frm_first),
    .frm_data        (frm_data),
    .frame_done_valid(frame_done_valid),
    .frame_done      (frame_done),
    .assemble        (assemble),
    .header_full     (header_full),
    .header_level    (header_level),
    .core_full       (core_full),
    .core_level      (core_level),
    .eg_full         (eg_full),
    .eg_level        (eg_level),
    .jet_full        (jet_full),
    .jet_level       (jet_level),
    .sums_full       (sums_full),
    .sums_level      (sums_level),
    .write_q         (write_q),
    .queue_level     (queue_level),
    .queue_fetch     (queue_fetch),
    .head_valid      (head_valid),
    .head_release    (head_release)
);
