// ============================================================================
// vmt_gather_bind.sv
// Binds the gatherer checker
// ============================================================================

bind vmt_gather vmt_gather_chk u_vmt_gather_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .disp_gath_wr_valid  (disp_gath_wr_valid),
    .disp_gath_wr_slot   (disp_gath_wr_slot),
    .gath_disp_free      (gath_disp_free),
    .dec_gath_abort_valid(dec_gath_abort_valid),
    .dec_gath_abort_id   (dec_gath_abort_id),
    .gath_pool_valid     (gath_pool_valid),
    .gath_pool_cand      (gath_pool_cand),
    .pool_gath_ready     (pool_gath_ready),
    .gath_dec_waiting    (gath_dec_waiting),
    .slot_cand_q         (slot_cand_q),
    .slot_valid_q        (slot_valid_q),
    .slot_complete       (slot_complete),
    .slot_abort_s1       (slot_abort_s1),
    .slot_before_q       (slot_before_q),
    .pick_q              (pick_q),
    .pick_cand           (pick_cand),
    .pick_valid_q        (pick_valid_q)
);
