// ============================================================================
// vmt_eval_cover_bind.sv
// Binds the coincidence cover points into every seed evaluator
// ============================================================================

bind vmt_ident_eval vmt_eval_cover u_eval_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid_s3    (valid_s3),
    .m4_masked_s3(m4_masked_s3),
    .m5_masked_s3(m5_masked_s3),
    .m2_hit_s3   (m2_hit_s3),
    .valid_s4    (valid_s4),
    .hit_s4      (hit_s4),
    .central_s4  (central_s4),
    .m4_one_s4   (m4_one_s4),
    .m5_one_s4   (m5_one_s4),
    .m2_any_s4   (m2_any_s4),
    .m2_one_s4   (m2_one_s4),
    .coinc_s4    (coinc_s4),
    .cand_s4     (cand_s4)
);
