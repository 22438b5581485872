// ============================================================================
// M19_equiv.sv
// Tracking engine against its last_s3 reset mutant
// ============================================================================

module M19_equiv
  import vmt_pkg::*;
#(
    parameter logic LOOKUP_PHASE = 1'b0
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              pool_eng_load,
    input eng_cand_t                         pool_eng_cand,
    input logic      [     3:0][FOI_X_W-1:0] pool_eng_foi_x,
    input logic      [     3:0][FOI_Y_W-1:0] pool_eng_foi_y,
    input logic                              pool_eng_phase,
    input logic      [PT_W-1:0]              lut_eng_pt,
    input logic                              dec_eng_abort_valid,
    input logic      [ID_W-1:0]              dec_eng_abort_id,
    input logic                              pool_grant
);

  // ==========================================================================
  // Original and mutant
  // ==========================================================================
  logic                   busy_orig;
  logic                   busy_mut;
  logic                   lut_valid_orig;
  logic                   lut_valid_mut;
  logic                   lut_bank_orig;
  logic                   lut_bank_mut;
  logic    [PT_IDX_W-1:0] lut_index_orig;
  logic    [PT_IDX_W-1:0] lut_index_mut;
  logic                   result_valid_orig;
  logic                   result_valid_mut;
  result_t                result_orig;
  result_t                result_mut;

  vmt_track_engine #(
      .LOOKUP_PHASE(LOOKUP_PHASE)
  ) u_orig (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pool_eng_load        (pool_eng_load),
      .pool_eng_cand        (pool_eng_cand),
      .pool_eng_foi_x       (pool_eng_foi_x),
      .pool_eng_foi_y       (pool_eng_foi_y),
      .eng_pool_busy        (busy_orig),
      .pool_eng_phase       (pool_eng_phase),
      .eng_lut_valid        (lut_valid_orig),
      .eng_lut_bank         (lut_bank_orig),
      .eng_lut_index        (lut_index_orig),
      .lut_eng_pt           (lut_eng_pt),
      .dec_eng_abort_valid  (dec_eng_abort_valid),
      .dec_eng_abort_id     (dec_eng_abort_id),
      .eng_pool_result_valid(result_valid_orig),
      .eng_pool_result      (result_orig),
      .pool_eng_grant       (pool_grant)
  );

  vmt_track_engine_mutant #(
      .LOOKUP_PHASE(LOOKUP_PHASE)
  ) u_mut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pool_eng_load        (pool_eng_load),
      .pool_eng_cand        (pool_eng_cand),
      .pool_eng_foi_x       (pool_eng_foi_x),
      .pool_eng_foi_y       (pool_eng_foi_y),
      .eng_pool_busy        (busy_mut),
      .pool_eng_phase       (pool_eng_phase),
      .eng_lut_valid        (lut_valid_mut),
      .eng_lut_bank         (lut_bank_mut),
      .eng_lut_index        (lut_index_mut),
      .lut_eng_pt           (lut_eng_pt),
      .dec_eng_abort_valid  (dec_eng_abort_valid),
      .dec_eng_abort_id     (dec_eng_abort_id),
      .eng_pool_result_valid(result_valid_mut),
      .eng_pool_result      (result_mut),
      .pool_eng_grant       (pool_grant)
  );

  // ==========================================================================
  // Register pairs
  // ==========================================================================
  // Flops without reset start alike in both copies, as in one device built
  // either way. Flops with reset are cleared in the first cycle.
  logic held_same;
  logic reset_same;
  logic stage_same;

  assign held_same = {
    u_orig.cand_geo,
    u_orig.cand_m1_pads,
    u_orig.cand_m2_pads,
    u_orig.cand_m4_pads,
    u_orig.cand_m5_pads,
    u_orig.cand_id,
    u_orig.cand_lut_bank,
    u_orig.m1_limit_x,
    u_orig.m2_limit_x,
    u_orig.m4_limit_x,
    u_orig.m5_limit_x,
    u_orig.m1_limit_y,
    u_orig.m2_limit_y,
    u_orig.m4_limit_y,
    u_orig.m5_limit_y,
    u_orig.m1_scale,
    u_orig.m1_shift,
    u_orig.m1_split_shift,
    u_orig.m1_round,
    u_orig.m2_scale,
    u_orig.m2_edge_scale,
    u_orig.m4_scale,
    u_orig.m5_scale,
    u_orig.offset_shift,
    u_orig.u_field.m2_region,
    u_orig.u_field.m4_region,
    u_orig.u_field.m5_region,
    u_orig.u_field.m2_step_less,
    u_orig.u_field.m2_bound_high,
    u_orig.u_field.m2_bound_low,
    u_orig.u_field.m2_row_high,
    u_orig.u_field.m2_row_low,
    u_orig.u_field.m4_bound_high,
    u_orig.u_field.m4_bound_low,
    u_orig.u_field.m5_bound_high,
    u_orig.u_field.m5_bound_low,
    u_orig.u_field.m1_row_high,
    u_orig.u_field.m1_row_low,
    u_orig.m1_x_top,
    u_orig.next_step_x,
    u_orig.next_step_y,
    u_orig.load_step_x,
    u_orig.load_step_y,
    u_orig.base_x_s2,
    u_orig.base_y_s2,
    u_orig.outer_ok_s3,
    u_orig.m2_left_s3,
    u_orig.m2_right_s3,
    u_orig.m2_scaled_s3,
    u_orig.m1_row_ok_s3,
    u_orig.m1_pre_s3,
    u_orig.m2_pre7_s3,
    u_orig.outer_ok_s4,
    u_orig.m2_step9_s4,
    u_orig.m2_step7_s4,
    u_orig.m1_pre_side_s4,
    u_orig.m1_pre_high_s4,
    u_orig.m1_pre_low_s4,
    u_orig.m2_pre7_s4,
    u_orig.m1_row_ok_s4,
    u_orig.outer_ok_s5,
    u_orig.m1_base_s5,
    u_orig.m1_upper_next_s5,
    u_orig.m1_fine_s5,
    u_orig.m1_side_s5,
    u_orig.m1_high_s5,
    u_orig.m1_low_s5,
    u_orig.m2_dx7_s5,
    u_orig.m1_row_ok_s5,
    u_orig.outer_ok_s6,
    u_orig.m2_dx7_s6,
    u_orig.index_s7,
    u_orig.u_m1_search.has_s6,
    u_orig.u_m1_search.mag_s6,
    u_orig.u_m1_search.column_s6,
    u_orig.u_m1_search.upper_s6
  } == {
    u_mut.cand_geo,
    u_mut.cand_m1_pads,
    u_mut.cand_m2_pads,
    u_mut.cand_m4_pads,
    u_mut.cand_m5_pads,
    u_mut.cand_id,
    u_mut.cand_lut_bank,
    u_mut.m1_limit_x,
    u_mut.m2_limit_x,
    u_mut.m4_limit_x,
    u_mut.m5_limit_x,
    u_mut.m1_limit_y,
    u_mut.m2_limit_y,
    u_mut.m4_limit_y,
    u_mut.m5_limit_y,
    u_mut.m1_scale,
    u_mut.m1_shift,
    u_mut.m1_split_shift,
    u_mut.m1_round,
    u_mut.m2_scale,
    u_mut.m2_edge_scale,
    u_mut.m4_scale,
    u_mut.m5_scale,
    u_mut.offset_shift,
    u_mut.u_field.m2_region,
    u_mut.u_field.m4_region,
    u_mut.u_field.m5_region,
    u_mut.u_field.m2_step_less,
    u_mut.u_field.m2_bound_high,
    u_mut.u_field.m2_bound_low,
    u_mut.u_field.m2_row_high,
    u_mut.u_field.m2_row_low,
    u_mut.u_field.m4_bound_high,
    u_mut.u_field.m4_bound_low,
    u_mut.u_field.m5_bound_high,
    u_mut.u_field.m5_bound_low,
    u_mut.u_field.m1_row_high,
    u_mut.u_field.m1_row_low,
    u_mut.m1_x_top,
    u_mut.next_step_x,
    u_mut.next_step_y,
    u_mut.load_step_x,
    u_mut.load_step_y,
    u_mut.base_x_s2,
    u_mut.base_y_s2,
    u_mut.outer_ok_s3,
    u_mut.m2_left_s3,
    u_mut.m2_right_s3,
    u_mut.m2_scaled_s3,
    u_mut.m1_row_ok_s3,
    u_mut.m1_pre_s3,
    u_mut.m2_pre7_s3,
    u_mut.outer_ok_s4,
    u_mut.m2_step9_s4,
    u_mut.m2_step7_s4,
    u_mut.m1_pre_side_s4,
    u_mut.m1_pre_high_s4,
    u_mut.m1_pre_low_s4,
    u_mut.m2_pre7_s4,
    u_mut.m1_row_ok_s4,
    u_mut.outer_ok_s5,
    u_mut.m1_base_s5,
    u_mut.m1_upper_next_s5,
    u_mut.m1_fine_s5,
    u_mut.m1_side_s5,
    u_mut.m1_high_s5,
    u_mut.m1_low_s5,
    u_mut.m2_dx7_s5,
    u_mut.m1_row_ok_s5,
    u_mut.outer_ok_s6,
    u_mut.m2_dx7_s6,
    u_mut.index_s7,
    u_mut.u_m1_search.has_s6,
    u_mut.u_m1_search.mag_s6,
    u_mut.u_m1_search.column_s6,
    u_mut.u_m1_search.upper_s6
  };

  assign reset_same = {
    u_orig.busy,
    u_orig.result_pending,
    u_orig.seeds_left,
    u_orig.bounds_load,
    u_orig.valid_s2,
    u_orig.last_s2,
    u_orig.valid_s3,
    u_orig.valid_s4,
    u_orig.valid_s5,
    u_orig.valid_s6,
    u_orig.valid_s7,
    u_orig.valid_s8,
    u_orig.track_s7,
    u_orig.track_s8,
    u_orig.u_top_two.top_first,
    u_orig.u_top_two.top_second,
    u_orig.u_top_two.track_count
  } == {
    u_mut.busy,
    u_mut.result_pending,
    u_mut.seeds_left,
    u_mut.bounds_load,
    u_mut.valid_s2,
    u_mut.last_s2,
    u_mut.valid_s3,
    u_mut.valid_s4,
    u_mut.valid_s5,
    u_mut.valid_s6,
    u_mut.valid_s7,
    u_mut.valid_s8,
    u_mut.track_s7,
    u_mut.track_s8,
    u_mut.u_top_two.top_first,
    u_mut.u_top_two.top_second,
    u_mut.u_top_two.track_count
  };

  // last flags may differ only behind an empty stage
  assign stage_same = ((u_orig.last_s3 == u_mut.last_s3) || !u_orig.valid_s3)
      && ((u_orig.last_s4 == u_mut.last_s4) || !u_orig.valid_s4)
      && ((u_orig.last_s5 == u_mut.last_s5) || !u_orig.valid_s5)
      && ((u_orig.last_s6 == u_mut.last_s6) || !u_orig.valid_s6)
      && ((u_orig.last_s7 == u_mut.last_s7) || !u_orig.valid_s7)
      && ((u_orig.last_s8 == u_mut.last_s8) || !u_orig.valid_s8);

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
      assume (held_same);
    end
  end

  // ==========================================================================
  // Equal ports
  // ==========================================================================
  always_comb begin
    assert (busy_orig == busy_mut);
    assert (lut_valid_orig == lut_valid_mut);
    assert (lut_bank_orig == lut_bank_mut);
    assert (lut_index_orig == lut_index_mut);
    assert (result_valid_orig == result_valid_mut);
    assert (result_orig == result_mut);
  end

  // ==========================================================================
  // Induction strengthening
  // ==========================================================================
  always_comb begin
    assert (held_same);
    assert (reset_same);
    assert (stage_same);
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    cover (u_orig.last_s5 != u_mut.last_s5);
    cover (result_valid_orig && (result_orig.tracks != '0) && !first_q);
  end

endmodule
