// ============================================================================
// vmt_cal_frame_fifo_bind.sv
// Binds the frame FIFO checker
// ============================================================================

bind vmt_cal_frame_fifo vmt_cal_frame_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .pop      (pop),
    .head     (head),
    .empty    (empty),
    .full     (full),
    .count    (count),
    .mem      (mem),
    .write_ptr(write_ptr_q),
    .read_ptr (read_ptr_q)
);
