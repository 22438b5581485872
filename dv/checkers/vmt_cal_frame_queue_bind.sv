// ============================================================================
// vmt_cal_frame_queue_bind.sv
// Binds the frame queue checker
// ============================================================================

bind vmt_cal_frame_queue vmt_cal_frame_queue_chk #(
    .PAYLOAD_W(PAYLOAD_W),
    .DEPTH    (DEPTH),
    .TS_W     (TS_W)
) u_queue_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .stamp        (stamp),
    .write        (write),
    .write_release(write_release),
    .write_payload(write_payload),
    .head_start   (head_start),
    .head_payload (head_payload)
);
