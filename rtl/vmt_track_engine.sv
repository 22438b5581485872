// ============================================================================
// vmt_track_engine.sv
// Tracking engine, one candidate, one seed every two cycles
// ============================================================================

module vmt_track_engine
  import vmt_pkg::*;
#(
    // cycle parity of this engine's pT lookups
    parameter logic LOOKUP_PHASE = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // load
    input  logic                         pool_eng_load,
    // the bank tag is resolved by the pool
    /* verilator lint_off UNUSEDSIGNAL */
    input  eng_cand_t                    pool_eng_cand,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [3:0][FOI_X_W-1:0] pool_eng_foi_x,
    input  logic      [3:0][FOI_Y_W-1:0] pool_eng_foi_y,
    output logic                         eng_pool_busy,

    // pT lookup
    input  logic                pool_eng_phase,
    output logic                eng_lut_valid,
    output logic                eng_lut_bank,
    output logic [PT_IDX_W-1:0] eng_lut_index,
    input  logic [    PT_W-1:0] lut_eng_pt,

    // abort
    input logic            dec_eng_abort_valid,
    input logic [ID_W-1:0] dec_eng_abort_id,

    // result
    output logic    eng_pool_result_valid,
    output result_t eng_pool_result,
    input  logic    pool_eng_grant
);

  // ==========================================================================
  // Widths and station indices
  // ==========================================================================
  localparam int unsigned DX_W = 14;  // signed half-unit differences
  localparam int unsigned LIM_W = 10;  // field half-widths in half units
  localparam int unsigned BOUND_W = LIM_W + 1;  // pad step less or plus a half-width
  localparam int unsigned COL_W = 4;
  localparam int unsigned SUM_W = COL_W + 2;  // column sums 0 to 32
  localparam int unsigned STEP9_W = 9;  // 9 (2c+1), c below 16
  localparam int unsigned STEP7_W = 8;  // 7 (2c+1), c below 16
  localparam int unsigned OFFSET_W = 8;  // M1-M2 offset field of the pT index
  localparam int unsigned X_TOP_W = 2;  // M1 position bits in the pT index
  localparam int unsigned FINE_W = REGION_W + 2;  // bits below a doubled M1 pad step
  localparam int unsigned SPLIT_W = COL_W + 2;  // -16 to 0
  localparam int unsigned UPPER_W = LIM_W - COL_W;  // M1 base bits above the column field
  localparam int unsigned NUM_REF = 7;  // M1 x4, M2, M4, M5
  localparam int unsigned REF_M2 = 4;
  localparam int unsigned REF_M4 = 5;
  localparam int unsigned REF_M5 = 6;
  localparam int unsigned GEO_M3 = 5;
  localparam int unsigned ISSUE_TO_LOOKUP = 6;
  localparam int unsigned NUM_SCALES = 1 << REGION_W;
  localparam int unsigned NUM_CAND = 2 * NUM_M1_WIN;
  localparam int unsigned M2_EDGE_COPIES = 4;  // scale copies for the M2 field edges

  typedef logic signed [DX_W-1:0] dx_t;
  typedef logic signed [BOUND_W-1:0] bound_t;
  typedef logic signed [SPLIT_W-1:0] split_t;

  // ==========================================================================
  // Functions
  // ==========================================================================
  function automatic int unsigned geo_of_ref(input int unsigned ref_index);
    return (ref_index < 5) ? ref_index : ref_index + 1;
  endfunction

  // With q = floor((base + 2^(r+1)) / 2^(r+2)), column c has
  // base + (2c+1) * 2^(r+1) < 0 exactly when c + q < 0
  function automatic logic [PADS_SMALL-1:0] below_mask(input dx_t coarse);
    split_t                  split;
    logic   [PADS_SMALL-1:0] mask;
    if (!coarse[DX_W-1]) begin
      split = '0;
    end else if (coarse < -dx_t'(PADS_SMALL)) begin
      split = -split_t'(PADS_SMALL);
    end else begin
      split = split_t'(coarse);
    end
    for (int col = 0; col < PADS_SMALL; col++) begin
      mask[col] = split < -split_t'(col);
    end
    return mask;
  endfunction

  // (2c+1) * 2^r under a one-hot r
  function automatic bound_t column_step(input int unsigned column,
                                         input logic [NUM_SCALES-1:0] scale);
    bound_t value;
    value = '0;
    for (int region = 0; region < NUM_SCALES; region++) begin
      if (scale[region]) begin
        value = value | (bound_t'(2 * column + 1) <<< region);
      end
    end
    return value;
  endfunction

  // top bits of the pad centre 2 ox + step
  function automatic logic [X_TOP_W-1:0] centre_top(input logic [ORIGIN_W-1:0] origin,
                                                    input bound_t step);
    logic [POS_W-1:0] centre;
    centre = (POS_W'(origin) << 1) + POS_W'(step);
    return X_TOP_W'(centre >> (POS_W - X_TOP_W));
  endfunction

  // step * 2^r under a one-hot r
  function automatic dx_t scale_step(input logic [STEP9_W-1:0] step,
                                     input logic [NUM_SCALES-1:0] scale);
    dx_t value;
    value = '0;
    for (int region = 0; region < NUM_SCALES; region++) begin
      if (scale[region]) begin
        value = value | (dx_t'(step) <<< region);
      end
    end
    return value;
  endfunction

  // centre step (2c+1) * 2^shift
  function automatic dx_t centre_step(input int unsigned column, input logic [2:0] shift);
    return dx_t'(2 * column + 1) <<< shift;
  endfunction

  function automatic logic [PADS_SMALL-1:0] lowest16(input logic [PADS_SMALL-1:0] bits);
    logic [PADS_SMALL-1:0] one_hot;
    logic                  seen;
    one_hot = '0;
    seen    = 1'b0;
    for (int i = 0; i < PADS_SMALL; i++) begin
      one_hot[i] = bits[i] && !seen;
      seen       = seen || bits[i];
    end
    return one_hot;
  endfunction

  function automatic logic [PADS_SMALL-1:0] highest16(input logic [PADS_SMALL-1:0] bits);
    logic [PADS_SMALL-1:0] one_hot;
    logic                  seen;
    one_hot = '0;
    seen    = 1'b0;
    for (int i = PADS_SMALL - 1; i >= 0; i--) begin
      one_hot[i] = bits[i] && !seen;
      seen       = seen || bits[i];
    end
    return one_hot;
  endfunction

  function automatic logic [COL_W-1:0] encode16(input logic [PADS_SMALL-1:0] one_hot);
    logic [COL_W-1:0] index;
    index = '0;
    for (int i = 0; i < PADS_SMALL; i++) begin
      if (one_hot[i]) begin
        index = index | COL_W'(i);
      end
    end
    return index;
  endfunction

  // ==========================================================================
  // Candidate registers
  // ==========================================================================
  logic                                     busy;
  logic                                     result_pending;
  logic [   PADS_SMALL-1:0]                 seeds_left;
  geo_t [NUM_SECT_CAND-1:0]                 cand_geo;
  logic [   NUM_M1_WIN-1:0][PADS_LARGE-1:0] cand_m1_pads;
  logic [   PADS_LARGE-1:0]                 cand_m2_pads;
  logic [   PADS_SMALL-1:0]                 cand_m4_pads;
  logic [   PADS_SMALL-1:0]                 cand_m5_pads;
  logic [         ID_W-1:0]                 cand_id;
  logic                                     cand_lut_bank;

  logic                                     abort_hit;
  logic                                     seed_issue;
  logic [   PADS_SMALL-1:0]                 seed_pick;
  logic                                     result_last;

  assign abort_hit = busy && dec_eng_abort_valid && (dec_eng_abort_id == cand_id);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy           <= 1'b0;
      result_pending <= 1'b0;
      seeds_left     <= '0;
    end else if (pool_eng_load) begin
      busy           <= 1'b1;
      result_pending <= (pool_eng_cand.m3_pads == '0);
      seeds_left     <= pool_eng_cand.m3_pads;
    end else if (abort_hit || pool_eng_grant) begin
      busy           <= 1'b0;
      result_pending <= 1'b0;
      seeds_left     <= '0;
    end else begin
      if (result_last) begin
        result_pending <= 1'b1;
      end
      if (seed_issue) begin
        seeds_left <= seeds_left & ~seed_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pool_eng_load) begin
      cand_geo      <= pool_eng_cand.geo;
      cand_m2_pads  <= pool_eng_cand.m2_pads;
      cand_m4_pads  <= pool_eng_cand.m4_pads;
      cand_m5_pads  <= pool_eng_cand.m5_pads;
      cand_id       <= pool_eng_cand.id;
      cand_lut_bank <= pool_eng_cand.lut_bank;
      for (int win = 0; win < NUM_M1_WIN; win++) begin
        cand_m1_pads[win] <= pool_eng_cand.m1_valid[win] ? pool_eng_cand.m1_pads[win] : '0;
      end
    end
  end

  assign eng_pool_busy = busy;

  // ==========================================================================
  // Field half-widths of the seed region
  // ==========================================================================
  // The limits and the one-hot M1 regions are registered at the load, so the
  // first seed can issue in the next cycle with the shifters off its paths.
  logic [      REGION_W-1:0]                 load_region;
  logic [         LIM_W-1:0]                 m1_limit_x;  // doubled, against 2X - E
  logic [         LIM_W-1:0]                 m2_limit_x;
  logic [         LIM_W-1:0]                 m4_limit_x;
  logic [         LIM_W-1:0]                 m5_limit_x;
  logic [         LIM_W-1:0]                 m1_limit_y;
  logic [         LIM_W-1:0]                 m2_limit_y;
  logic [         LIM_W-1:0]                 m4_limit_y;
  logic [         LIM_W-1:0]                 m5_limit_y;
  logic [    NUM_M1_WIN-1:0][NUM_SCALES-1:0] m1_scale;
  logic [    NUM_M1_WIN-1:0][           2:0] m1_shift;  // r + 1
  logic [    NUM_M1_WIN-1:0][           2:0] m1_split_shift;  // r + 2
  logic [    NUM_M1_WIN-1:0][      FINE_W:0] m1_round;  // 2^(r+1)
  logic [    NUM_SCALES-1:0]                 m2_scale;
  // marked keep, or synthesis merges the copies back into m2_scale
  (* keep *)
  logic [M2_EDGE_COPIES-1:0][NUM_SCALES-1:0] m2_edge_scale;
  logic [    NUM_SCALES-1:0]                 m4_scale;
  logic [    NUM_SCALES-1:0]                 m5_scale;
  logic [               2:0]                 offset_shift;  // r3 + 2

  assign load_region = pool_eng_cand.geo[GEO_M3].region;

  always_ff @(posedge clk) begin
    if (pool_eng_load) begin
      m1_limit_x <= LIM_W'(pool_eng_foi_x[FOI_M1]) << (3'(load_region) + 3'd1);
      m2_limit_x <= LIM_W'(pool_eng_foi_x[FOI_M2]) << load_region;
      m4_limit_x <= LIM_W'(pool_eng_foi_x[FOI_M4]) << (3'(load_region) + 3'd1);
      m5_limit_x <= LIM_W'(pool_eng_foi_x[FOI_M5]) << (3'(load_region) + 3'd1);
      m1_limit_y <= LIM_W'(pool_eng_foi_y[FOI_M1]) << load_region;
      m2_limit_y <= LIM_W'(pool_eng_foi_y[FOI_M2]) << load_region;
      m4_limit_y <= LIM_W'(pool_eng_foi_y[FOI_M4]) << load_region;
      m5_limit_y <= LIM_W'(pool_eng_foi_y[FOI_M5]) << load_region;
      m2_scale   <= NUM_SCALES'(1) << pool_eng_cand.geo[REF_M2].region;
      // The field edges read copies of their own, each for four columns, to
      // keep the scale fanout low enough for the edges to settle in the cycle
      // after the load.
      for (int copy = 0; copy < M2_EDGE_COPIES; copy++) begin
        m2_edge_scale[copy] <= NUM_SCALES'(1) << pool_eng_cand.geo[REF_M2].region;
      end
      m4_scale <= NUM_SCALES'(1) << pool_eng_cand.geo[geo_of_ref(REF_M4)].region;
      m5_scale <= NUM_SCALES'(1) << pool_eng_cand.geo[geo_of_ref(REF_M5)].region;
      offset_shift <= 3'(load_region) + 3'd2;
      for (int win = 0; win < NUM_M1_WIN; win++) begin
        m1_scale[win] <= NUM_SCALES'(1) << pool_eng_cand.geo[win].region;
        m1_shift[win] <= 3'(pool_eng_cand.geo[win].region) + 3'd1;
        m1_split_shift[win] <= 3'(pool_eng_cand.geo[win].region) + 3'd2;
        m1_round[win] <= (FINE_W + 1)'(2) << pool_eng_cand.geo[win].region;
      end
    end
  end

  // The M1 centre tops are registered the cycle after the load, beside the
  // field edges of the field stage.
  logic                                               bounds_load;
  logic [NUM_M1_WIN-1:0][PADS_SMALL-1:0][X_TOP_W-1:0] m1_x_top;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bounds_load <= 1'b0;
    end else begin
      bounds_load <= pool_eng_load;
    end
  end

  always_ff @(posedge clk) begin
    if (bounds_load) begin
      for (int win = 0; win < NUM_M1_WIN; win++) begin
        for (int col = 0; col < PADS_SMALL; col++) begin
          m1_x_top[win][col] <= centre_top(cand_geo[win].ox, column_step(col, m1_scale[win]));
        end
      end
    end
  end

  // ==========================================================================
  // Stage 1: seed issue and offsets from the seed
  // ==========================================================================
  // Seeds issue on alternate cycles chosen so that each lookup lands in this
  // engine's table slot six cycles later. The steps of the next seed are
  // registered in the idle cycle between two issues, to keep the priority pick
  // off the base adders. The first seed takes steps registered from the load
  // port in every cycle, because the load decision comes too late to steer
  // that pick.
  logic               issue_slot;
  logic [  COL_W-1:0] next_bit;
  logic [  COL_W-1:0] load_bit;
  dx_t                next_step_x;
  dx_t                next_step_y;
  dx_t                load_step_x;
  dx_t                load_step_y;
  dx_t                seed_step_x;
  dx_t                seed_step_y;
  dx_t  [NUM_REF-1:0] ref_base_x;
  dx_t  [NUM_REF-1:0] ref_base_y;

  logic               valid_s2;
  logic               last_s2;
  dx_t  [NUM_REF-1:0] base_x_s2;
  dx_t  [NUM_REF-1:0] base_y_s2;

  assign next_bit = encode16(lowest16(seeds_left));
  assign load_bit = encode16(lowest16(pool_eng_cand.m3_pads));

  always_ff @(posedge clk) begin
    next_step_x <= centre_step(
        0, 3'(cand_geo[GEO_M3].region) + 3'd1
    ) + (dx_t'(next_bit[2:0]) <<< (3'(cand_geo[GEO_M3].region) + 3'd2));
    next_step_y <= next_bit[3] ? (dx_t'(3) <<< cand_geo[GEO_M3].region)
                               : (dx_t'(1) <<< cand_geo[GEO_M3].region);
    load_step_x <= centre_step(
        0, 3'(load_region) + 3'd1
    ) + (dx_t'(load_bit[2:0]) <<< (3'(load_region) + 3'd2));
    load_step_y <= load_bit[3] ? (dx_t'(3) <<< load_region) : (dx_t'(1) <<< load_region);
  end

  assign seed_step_x = bounds_load ? load_step_x : next_step_x;
  assign seed_step_y = bounds_load ? load_step_y : next_step_y;
  assign issue_slot  = (pool_eng_phase ^ ISSUE_TO_LOOKUP[0]) == LOOKUP_PHASE;
  assign seed_issue  = busy && (seeds_left != '0) && issue_slot;
  assign seed_pick   = lowest16(seeds_left);

  // base = 2 o(sector) - P3, so a pad at step s sits at base + s from the seed
  for (genvar ref_index = 0; ref_index < NUM_REF; ref_index++) begin : g_base
    localparam int unsigned GEO = geo_of_ref(ref_index);
    assign ref_base_x[ref_index] = (dx_t'(cand_geo[GEO].ox) <<< 1)
                                 - (dx_t'(cand_geo[GEO_M3].ox) <<< 1) - seed_step_x;
    assign ref_base_y[ref_index] = (dx_t'(cand_geo[GEO].oy) <<< 1)
                                 - (dx_t'(cand_geo[GEO_M3].oy) <<< 1) - seed_step_y;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      last_s2  <= 1'b0;
    end else begin
      valid_s2 <= seed_issue && !abort_hit;
      last_s2  <= (seeds_left & ~seed_pick) == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (seed_issue) begin
      base_x_s2 <= ref_base_x;
      base_y_s2 <= ref_base_y;
    end
  end

  // ==========================================================================
  // Stage 2: M4, M5 and M2 fields, M1 rows
  // ==========================================================================
  logic                                valid_s3;
  logic                                last_s3;
  logic                                outer_ok_s3;
  logic [PADS_SMALL-1:0]               m2_left_s3;
  logic [PADS_SMALL-1:0]               m2_right_s3;
  dx_t                                 m2_scaled_s3;
  logic [NUM_M1_WIN-1:0][         1:0] m1_row_ok_s3;
  dx_t  [NUM_M1_WIN-1:0]               m1_pre_s3;
  dx_t                                 m2_pre7_s3;
  logic [NUM_M1_WIN-1:0][REGION_W-1:0] m1_region;

  for (genvar win = 0; win < NUM_M1_WIN; win++) begin : g_m1_region
    assign m1_region[win] = cand_geo[win].region;
  end

  vmt_track_field #(
      .NUM_SCALES(NUM_SCALES),
      .NUM_COPIES(M2_EDGE_COPIES),
      .DX_W      (DX_W),
      .LIM_W     (LIM_W),
      .NUM_REF   (NUM_REF),
      .REF_M2    (REF_M2),
      .REF_M4    (REF_M4),
      .REF_M5    (REF_M5)
  ) u_field (
      .clk               (clk),
      .eng_fld_load      (bounds_load),
      .eng_fld_m2_limit_x(m2_limit_x),
      .eng_fld_m4_limit_x(m4_limit_x),
      .eng_fld_m5_limit_x(m5_limit_x),
      .eng_fld_m1_limit_y(m1_limit_y),
      .eng_fld_m2_limit_y(m2_limit_y),
      .eng_fld_m4_limit_y(m4_limit_y),
      .eng_fld_m5_limit_y(m5_limit_y),
      .eng_fld_m2_scale  (m2_edge_scale),
      .eng_fld_m4_scale  (m4_scale),
      .eng_fld_m5_scale  (m5_scale),
      .eng_fld_m1_region (m1_region),
      .eng_fld_m2_region (cand_geo[REF_M2].region),
      .eng_fld_m4_region (cand_geo[geo_of_ref(REF_M4)].region),
      .eng_fld_m5_region (cand_geo[geo_of_ref(REF_M5)].region),
      .eng_fld_m2_pads   (cand_m2_pads),
      .eng_fld_m4_pads   (cand_m4_pads),
      .eng_fld_m5_pads   (cand_m5_pads),
      .eng_fld_valid     (valid_s2),
      .eng_fld_base_x    (base_x_s2),
      .eng_fld_base_y    (base_y_s2),
      .fld_eng_outer_ok  (outer_ok_s3),
      .fld_eng_m2_left   (m2_left_s3),
      .fld_eng_m2_right  (m2_right_s3),
      .fld_eng_m2_scaled (m2_scaled_s3),
      .fld_eng_m1_row_ok (m1_row_ok_s3),
      .fld_eng_m1_pre    (m1_pre_s3),
      .fld_eng_m2_pre7   (m2_pre7_s3)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      last_s3  <= 1'b0;
    end else begin
      valid_s3 <= valid_s2 && !abort_hit;
      last_s3  <= last_s2;
    end
  end

  // ==========================================================================
  // Stage 3: closest M2 column
  // ==========================================================================
  // The left column cl is nearer than the right column cr, or as near, when
  // cl + cr + 1 >= -(base >>> r2). The threshold is clamped to 0..32.
  logic [   STEP9_W-1:0]      m2_step9_left;
  logic [   STEP9_W-1:0]      m2_step9_right;
  logic [   STEP7_W-1:0]      m2_step7_left;
  logic [   STEP7_W-1:0]      m2_step7_right;
  logic [     SUM_W-1:0]      m2_threshold;
  logic [     COL_W-1:0]      m2_column_left;
  logic [     COL_W-1:0]      m2_column_right;
  logic [     SUM_W-1:0]      m2_column_sum;
  logic                       m2_has_left;
  logic                       m2_has_right;
  logic                       m2_take_left;

  logic                       valid_s4;
  logic                       last_s4;
  logic                       outer_ok_s4;
  dx_t                        m2_step9_s4;
  dx_t                        m2_step7_s4;
  dx_t  [NUM_M1_WIN-1:0]      m1_pre_side_s4;
  dx_t  [NUM_M1_WIN-1:0]      m1_pre_high_s4;
  dx_t  [NUM_M1_WIN-1:0]      m1_pre_low_s4;
  dx_t                        m2_pre7_s4;
  logic [NUM_M1_WIN-1:0][1:0] m1_row_ok_s4;

  always_comb begin
    if (!m2_scaled_s3[DX_W-1]) begin
      m2_threshold = '0;
    end else if (m2_scaled_s3 < -dx_t'(2 ** (SUM_W - 1))) begin
      m2_threshold = SUM_W'(2 ** (SUM_W - 1));
    end else begin
      m2_threshold = SUM_W'(-m2_scaled_s3);
    end
  end

  assign m2_column_left = encode16(highest16(m2_left_s3));
  assign m2_column_right = encode16(lowest16(m2_right_s3));
  assign m2_column_sum = SUM_W'(m2_column_left) + SUM_W'(m2_column_right) + SUM_W'(1);
  assign m2_has_left = |m2_left_s3;
  assign m2_has_right = |m2_right_s3;
  assign m2_take_left = m2_has_left && (!m2_has_right || (m2_column_sum >= m2_threshold));

  // 9 and 7 times the pad step (2c+1) of both columns, before the shift
  assign m2_step9_left = STEP9_W'(9 * (2 * m2_column_left + 1));
  assign m2_step9_right = STEP9_W'(9 * (2 * m2_column_right + 1));
  assign m2_step7_left = STEP7_W'(7 * (2 * m2_column_left + 1));
  assign m2_step7_right = STEP7_W'(7 * (2 * m2_column_right + 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
      last_s4  <= 1'b0;
    end else begin
      valid_s4 <= valid_s3 && !abort_hit;
      last_s4  <= last_s3;
    end
  end

  // The M1 field edges and the rounding of the split counts are folded into
  // the extrapolation bases here.
  always_ff @(posedge clk) begin
    if (valid_s3) begin
      outer_ok_s4  <= outer_ok_s3 && (m2_has_left || m2_has_right);
      m2_step9_s4  <= scale_step(m2_take_left ? m2_step9_left : m2_step9_right, m2_scale);
      m2_step7_s4  <= scale_step(STEP9_W'(m2_take_left ? m2_step7_left : m2_step7_right), m2_scale);
      m2_pre7_s4   <= m2_pre7_s3;
      m1_row_ok_s4 <= m1_row_ok_s3;
      for (int win = 0; win < NUM_M1_WIN; win++) begin
        m1_pre_side_s4[win] <= m1_pre_s3[win] + dx_t'(m1_round[win]);
        m1_pre_high_s4[win] <= m1_pre_s3[win] + ~dx_t'(m1_limit_x) + dx_t'(m1_round[win]);
        m1_pre_low_s4[win]  <= m1_pre_s3[win] + dx_t'(m1_limit_x) + dx_t'(m1_round[win]);
      end
    end
  end

  // ==========================================================================
  // Stage 4: M1 extrapolation
  // ==========================================================================
  dx_t  [NUM_M1_WIN-1:0]                 m1_coarse;
  dx_t  [NUM_M1_WIN-1:0]                 m1_ext_side;
  dx_t  [NUM_M1_WIN-1:0]                 m1_ext_high;
  dx_t  [NUM_M1_WIN-1:0]                 m1_ext_low;

  logic                                  valid_s5;
  logic                                  last_s5;
  logic                                  outer_ok_s5;
  dx_t  [NUM_M1_WIN-1:0]                 m1_base_s5;
  logic [NUM_M1_WIN-1:0][   UPPER_W-1:0] m1_upper_next_s5;
  logic [NUM_M1_WIN-1:0][    FINE_W-1:0] m1_fine_s5;
  logic [NUM_M1_WIN-1:0][PADS_SMALL-1:0] m1_side_s5;
  logic [NUM_M1_WIN-1:0][PADS_SMALL-1:0] m1_high_s5;
  logic [NUM_M1_WIN-1:0][PADS_SMALL-1:0] m1_low_s5;
  dx_t                                   m2_dx7_s5;
  logic [NUM_M1_WIN-1:0][           1:0] m1_row_ok_s5;

  // 2X - E = 2(X - X3) - 9(X2 - X3) for an M1 pad at X, with the M2 offset
  // split into its base, taken in stage 2, and its column step. The sums wrap
  // on DX_W bits, which is exact because an in-field M2 hit keeps the result
  // inside that range.
  for (genvar win = 0; win < NUM_M1_WIN; win++) begin : g_ext
    assign m1_coarse[win]   = m1_ext_side[win] >>> m1_shift[win];
    assign m1_ext_side[win] = m1_pre_side_s4[win] - m2_step9_s4;
    assign m1_ext_high[win] = m1_pre_high_s4[win] - m2_step9_s4;
    assign m1_ext_low[win]  = m1_pre_low_s4[win] - m2_step9_s4;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
      last_s5  <= 1'b0;
    end else begin
      valid_s5 <= valid_s4 && !abort_hit;
      last_s5  <= last_s4;
    end
  end

  // The search takes each window base floored by 2^(r+1), plus one, with the
  // bits below, and masks of the columns left of E and below each field edge.
  // The bits of that base above the column field are also registered plus
  // one, so the column sums need only a short adder and a carry select.
  always_ff @(posedge clk) begin
    if (valid_s4) begin
      outer_ok_s5  <= outer_ok_s4;
      m2_dx7_s5    <= m2_pre7_s4 + m2_step7_s4;
      m1_row_ok_s5 <= m1_row_ok_s4;
      for (int win = 0; win < NUM_M1_WIN; win++) begin
        m1_base_s5[win] <= m1_coarse[win];
        m1_upper_next_s5[win] <= UPPER_W'(m1_coarse[win] >>> (COL_W + 1)) + UPPER_W'(1);
        m1_fine_s5[win] <= FINE_W'(m1_ext_side[win]) & FINE_W'((5'd1 << m1_shift[win]) - 5'd1);
        m1_side_s5[win] <= below_mask(m1_ext_side[win] >>> m1_split_shift[win]);
        m1_high_s5[win] <= below_mask(m1_ext_high[win] >>> m1_split_shift[win]);
        m1_low_s5[win] <= below_mask(m1_ext_low[win] >>> m1_split_shift[win]);
      end
    end
  end

  // ==========================================================================
  // Stages 5 and 6: nearest M1 hit and pT index
  // ==========================================================================
  logic                              valid_s6;
  logic                              last_s6;
  logic                              outer_ok_s6;
  dx_t                               m2_dx7_s6;
  logic                              m1_found;
  logic [NUM_CAND-1:0]               m1_winner;
  logic [NUM_CAND-1:0][   COL_W-1:0] m1_column;
  dx_t  [NUM_CAND-1:0]               m1_diff;
  logic [NUM_CAND-1:0][PT_IDX_W-1:0] cand_index;
  logic [PT_IDX_W-1:0]               pt_index;

  logic                              valid_s7;
  logic                              last_s7;
  logic                              track_s7;
  logic [PT_IDX_W-1:0]               index_s7;

  vmt_track_m1_search #(
      .NUM_SCALES(NUM_SCALES),
      .DX_W      (DX_W),
      .LIM_W     (LIM_W),
      .COL_W     (COL_W),
      .FINE_W    (FINE_W),
      .UPPER_W   (UPPER_W)
  ) u_m1_search (
      .clk              (clk),
      .eng_m1_valid     (valid_s5),
      .eng_m1_base      (m1_base_s5),
      .eng_m1_upper_next(m1_upper_next_s5),
      .eng_m1_fine      (m1_fine_s5),
      .eng_m1_side      (m1_side_s5),
      .eng_m1_high      (m1_high_s5),
      .eng_m1_low       (m1_low_s5),
      .eng_m1_scale     (m1_scale),
      .eng_m1_pads      (cand_m1_pads),
      .eng_m1_row_ok    (m1_row_ok_s5),
      .m1_eng_found     (m1_found),
      .m1_eng_winner    (m1_winner),
      .m1_eng_column    (m1_column),
      .m1_eng_diff      (m1_diff)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
      last_s6  <= 1'b0;
    end else begin
      valid_s6 <= valid_s5 && !abort_hit;
      last_s6  <= last_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      outer_ok_s6 <= outer_ok_s5;
      m2_dx7_s6   <= m2_dx7_s5;
    end
  end

  // Every one of the eight nearest hits forms its index while the winner is
  // chosen, to keep the offset adder out of the selection.
  // off = floor((X1 - X2) / 2^(r3+1)) = (2X1 - E + 7(X2 - X3)) >> (r3+2)
  for (genvar cand = 0; cand < NUM_CAND; cand++) begin : g_index
    localparam int unsigned WIN = cand / 2;
    dx_t                 offset_x2;
    logic [OFFSET_W-1:0] offset;

    assign offset_x2 = m1_diff[cand] + m2_dx7_s6;
    assign offset = OFFSET_W'(offset_x2 >>> offset_shift);
    assign cand_index[cand] = {cand_geo[WIN].region, m1_x_top[WIN][m1_column[cand]], offset};
  end

  always_comb begin
    pt_index = '0;
    for (int cand = 0; cand < NUM_CAND; cand++) begin
      if (m1_winner[cand]) begin
        pt_index = pt_index | cand_index[cand];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
      last_s7  <= 1'b0;
      track_s7 <= 1'b0;
    end else begin
      valid_s7 <= valid_s6 && !abort_hit;
      last_s7  <= last_s6;
      track_s7 <= outer_ok_s6 && m1_found;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6) begin
      index_s7 <= pt_index;
    end
  end

  // ==========================================================================
  // Stage 7: pT lookup in this engine's slot
  // ==========================================================================
  logic valid_s8;
  logic last_s8;
  logic track_s8;

  assign eng_lut_valid = valid_s7 && track_s7;
  assign eng_lut_bank  = cand_lut_bank;
  assign eng_lut_index = index_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s8 <= 1'b0;
      last_s8  <= 1'b0;
      track_s8 <= 1'b0;
    end else begin
      valid_s8 <= valid_s7 && !abort_hit;
      last_s8  <= last_s7;
      track_s8 <= track_s7;
    end
  end

  // ==========================================================================
  // Stage 8: top two and result
  // ==========================================================================
  // The last seed's merge goes straight to the pool arbiter, so a granted
  // result leaves one cycle after its last table read.
  logic merge;

  assign merge = valid_s8 && track_s8;
  assign result_last = valid_s8 && last_s8;

  vmt_track_top_two u_top_two (
      .clk           (clk),
      .rst_n         (rst_n),
      .eng_top_clear (pool_eng_load),
      .eng_top_merge (merge),
      .eng_top_pt    (lut_eng_pt),
      .top_eng_first (eng_pool_result.pt1),
      .top_eng_second(eng_pool_result.pt2),
      .top_eng_count (eng_pool_result.tracks)
  );

  assign eng_pool_result_valid = (result_pending || result_last) && !abort_hit;
  assign eng_pool_result.id = cand_id;

endmodule
