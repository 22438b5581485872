// ============================================================================
// vmt_track_pool_bind.sv
// Binds the tracking pool checker into vmt_track_pool
// ============================================================================

bind vmt_track_pool vmt_track_pool_chk #(
    .ENGINES(ENGINES)
) u_track_pool_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .gath_pool_cand      (gath_pool_cand),
    .gath_pool_valid     (gath_pool_valid),
    .pool_gath_ready     (pool_gath_ready),
    .regs_pool_pt_wr     (regs_pool_pt_wr),
    .dec_pool_abort_valid(dec_pool_abort_valid),
    .dec_pool_abort_id   (dec_pool_abort_id),
    .pool_dec_valid      (pool_dec_valid),
    .pool_dec_result     (pool_dec_result),
    .phase               (phase),
    .load_take           (load_take),
    .pool_eng_load       (pool_eng_load),
    .eng_pool_busy       (eng_pool_busy),
    .pool_eng_grant      (pool_eng_grant),
    .eng_lut_valid       (eng_lut_valid),
    .eng_lut_bank        (eng_lut_bank)
);
