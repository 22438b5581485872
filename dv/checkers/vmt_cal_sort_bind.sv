// ============================================================================
// vmt_cal_sort_bind.sv
// Binds the sorter checker
// ============================================================================

bind vmt_cal_sort vmt_cal_sort_chk #(
    .INPUTS (INPUTS),
    .KEY_W  (KEY_W),
    .POS_W  (POS_W),
    .DATA_W (DATA_W),
    .LATENCY(LATENCY)
) u_sort_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_step       (in_step),
    .in_valid      (in_valid),
    .out_valid     (out_valid),
    .out_slot_valid(out_slot_valid),
    .out_key       (out_key),
    .out_pos       (out_pos),
    .out_data      (out_data),
    .out_count     (out_count),
    .merged_q      ({quad_q, pair_q})
);
