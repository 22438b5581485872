// ============================================================================
// vmt_engine_cover_bind.sv
// Binds the tie cover points into every tracking engine
// ============================================================================

bind vmt_track_engine vmt_engine_cover #(
    .SUM_W     (SUM_W),
    .MAG_W     (LIM_W),
    .DX_W      (DX_W),
    .NUM_SCALES(NUM_SCALES)
) u_engine_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid_s3     (valid_s3),
    .m2_has_left  (m2_has_left),
    .m2_has_right (m2_has_right),
    .m2_column_sum(m2_column_sum),
    .m2_pre7      (m2_pre7_s3),
    .m2_scale     (m2_scale),
    .valid_s6     (valid_s6),
    .m1_has       (u_m1_search.has_s6),
    .m1_mag       (u_m1_search.mag_s6)
);
