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
  localparam int unsigned COL_W = 4;
  localparam int unsigned NUM_REF = 7;  // M1 x4, M2, M4, M5
  localparam int unsigned REF_M2 = 4;
  localparam int unsigned REF_M4 = 5;
  localparam int unsigned REF_M5 = 6;
  localparam int unsigned GEO_M3 = 5;
  localparam int unsigned ISSUE_TO_LOOKUP = 5;
  localparam int unsigned NUM_SCALES = 1 << REGION_W;

  typedef logic signed [DX_W-1:0] dx_t;
  typedef logic signed [LIM_W-1:0] near_t;  // an in-field M2 offset

  // ==========================================================================
  // Functions
  // ==========================================================================
  function automatic int unsigned geo_of_ref(input int unsigned ref_index);
    return (ref_index < 5) ? ref_index : ref_index + 1;
  endfunction

  function automatic logic in_field(input dx_t diff, input logic [LIM_W-1:0] limit);
    dx_t limit_s;
    limit_s = dx_t'(limit);
    return (diff <= limit_s) && (diff >= -limit_s);
  endfunction

  // centre step (2c+1) * 2^shift
  function automatic dx_t pad_step(input int unsigned column, input logic [2:0] shift);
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

  function automatic near_t select16(input logic [PADS_SMALL-1:0] one_hot,
                                     input near_t [PADS_SMALL-1:0] values);
    near_t value;
    value = '0;
    for (int i = 0; i < PADS_SMALL; i++) begin
      if (one_hot[i]) begin
        value = value | values[i];
      end
    end
    return value;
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
  logic [              3:0][   FOI_X_W-1:0] cand_foi_x;
  logic [              3:0][   FOI_Y_W-1:0] cand_foi_y;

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
      cand_foi_x    <= pool_eng_foi_x;
      cand_foi_y    <= pool_eng_foi_y;
      for (int win = 0; win < NUM_M1_WIN; win++) begin
        cand_m1_pads[win] <= pool_eng_cand.m1_valid[win] ? pool_eng_cand.m1_pads[win] : '0;
      end
    end
  end

  assign eng_pool_busy = busy;

  // ==========================================================================
  // Field half-widths of the seed region
  // ==========================================================================
  // The limits and the one-hot M1 regions are registered in the cycle after
  // the load, ahead of the first seed's stage 2, to keep the shifters off the
  // paths into the comparators.
  logic                                  seed_region_load;
  logic [  REGION_W-1:0]                 seed_region;
  logic [     LIM_W-1:0]                 m1_limit_x;  // doubled, against 2X - E
  logic [     LIM_W-1:0]                 m2_limit_x;
  logic [     LIM_W-1:0]                 m4_limit_x;
  logic [     LIM_W-1:0]                 m5_limit_x;
  logic [     LIM_W-1:0]                 m1_limit_y;
  logic [     LIM_W-1:0]                 m2_limit_y;
  logic [     LIM_W-1:0]                 m4_limit_y;
  logic [     LIM_W-1:0]                 m5_limit_y;
  logic [NUM_M1_WIN-1:0][NUM_SCALES-1:0] m1_scale;

  assign seed_region = cand_geo[GEO_M3].region;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_region_load <= 1'b0;
    end else begin
      seed_region_load <= pool_eng_load;
    end
  end

  always_ff @(posedge clk) begin
    if (seed_region_load) begin
      m1_limit_x <= LIM_W'(cand_foi_x[FOI_M1]) << (3'(seed_region) + 3'd1);
      m2_limit_x <= LIM_W'(cand_foi_x[FOI_M2]) << seed_region;
      m4_limit_x <= LIM_W'(cand_foi_x[FOI_M4]) << (3'(seed_region) + 3'd1);
      m5_limit_x <= LIM_W'(cand_foi_x[FOI_M5]) << (3'(seed_region) + 3'd1);
      m1_limit_y <= LIM_W'(cand_foi_y[FOI_M1]) << seed_region;
      m2_limit_y <= LIM_W'(cand_foi_y[FOI_M2]) << seed_region;
      m4_limit_y <= LIM_W'(cand_foi_y[FOI_M4]) << seed_region;
      m5_limit_y <= LIM_W'(cand_foi_y[FOI_M5]) << seed_region;
      for (int win = 0; win < NUM_M1_WIN; win++) begin
        m1_scale[win] <= NUM_SCALES'(1) << cand_geo[win].region;
      end
    end
  end

  // ==========================================================================
  // Stage 1: seed issue and offsets from the seed
  // ==========================================================================
  // Seeds issue on alternate cycles chosen so that each lookup lands in this
  // engine's table slot five cycles later.
  logic               issue_slot;
  logic [  COL_W-1:0] seed_bit;
  dx_t                seed_step_x;
  dx_t                seed_step_y;
  dx_t  [NUM_REF-1:0] ref_base_x;
  dx_t  [NUM_REF-1:0] ref_base_y;

  logic               valid_s2;
  logic               last_s2;
  dx_t  [NUM_REF-1:0] base_x_s2;
  dx_t  [NUM_REF-1:0] base_y_s2;

  assign issue_slot = (pool_eng_phase ^ ISSUE_TO_LOOKUP[0]) == LOOKUP_PHASE;
  assign seed_issue = busy && (seeds_left != '0) && issue_slot;
  assign seed_pick = lowest16(seeds_left);
  assign seed_bit = encode16(seed_pick);
  assign seed_step_x = pad_step(
      0, 3'(seed_region) + 3'd1
  ) + (dx_t'(seed_bit[2:0]) <<< (3'(seed_region) + 3'd2));
  assign seed_step_y = seed_bit[3] ? (dx_t'(3) <<< seed_region) : (dx_t'(1) <<< seed_region);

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
  logic  [  REGION_W-1:0]      m2_region;
  logic  [  REGION_W-1:0]      m4_region;
  logic  [  REGION_W-1:0]      m5_region;
  logic  [           1:0]      m4_row_ok;
  logic  [           1:0]      m5_row_ok;
  logic  [           1:0]      m2_row_ok;
  logic  [           7:0]      m4_col_ok;
  logic  [           7:0]      m5_col_ok;
  dx_t   [PADS_SMALL-1:0]      m2_dx;
  logic  [PADS_SMALL-1:0]      m2_left;
  logic  [PADS_SMALL-1:0]      m2_right;
  logic  [NUM_M1_WIN-1:0][1:0] m1_row_ok;
  logic                        m4_found;
  logic                        m5_found;

  logic                        valid_s3;
  logic                        last_s3;
  logic                        outer_ok_s3;
  near_t [PADS_SMALL-1:0]      m2_dx_s3;
  logic  [PADS_SMALL-1:0]      m2_left_s3;
  logic  [PADS_SMALL-1:0]      m2_right_s3;
  logic  [NUM_M1_WIN-1:0][1:0] m1_row_ok_s3;
  dx_t   [NUM_M1_WIN-1:0]      m1_pre_s3;
  dx_t                         m2_pre7_s3;
  logic  [  REGION_W-1:0]      m2_region_s3;

  assign m2_region = cand_geo[REF_M2].region;
  assign m4_region = cand_geo[geo_of_ref(REF_M4)].region;
  assign m5_region = cand_geo[geo_of_ref(REF_M5)].region;

  for (genvar row = 0; row < 2; row++) begin : g_row
    assign m4_row_ok[row] = in_field(base_y_s2[REF_M4] + pad_step(row, 3'(m4_region)), m4_limit_y);
    assign m5_row_ok[row] = in_field(base_y_s2[REF_M5] + pad_step(row, 3'(m5_region)), m5_limit_y);
    assign m2_row_ok[row] = in_field(base_y_s2[REF_M2] + pad_step(row, 3'(m2_region)), m2_limit_y);
    for (genvar win = 0; win < NUM_M1_WIN; win++) begin : g_m1
      assign m1_row_ok[win][row] = in_field(
          base_y_s2[win] + pad_step(row, 3'(cand_geo[win].region)), m1_limit_y
      );
    end
  end

  for (genvar col = 0; col < 8; col++) begin : g_small_col
    assign m4_col_ok[col] = in_field(
        base_x_s2[REF_M4] + pad_step(col, 3'(m4_region) + 3'd1), m4_limit_x
    );
    assign m5_col_ok[col] = in_field(
        base_x_s2[REF_M5] + pad_step(col, 3'(m5_region) + 3'd1), m5_limit_x
    );
  end

  assign m4_found = |((cand_m4_pads[7:0] & m4_col_ok & {8{m4_row_ok[0]}})
                    | (cand_m4_pads[15:8] & m4_col_ok & {8{m4_row_ok[1]}}));
  assign m5_found = |((cand_m5_pads[7:0] & m5_col_ok & {8{m5_row_ok[0]}})
                    | (cand_m5_pads[15:8] & m5_col_ok & {8{m5_row_ok[1]}}));

  // M2 columns, left at or below the seed and right above it
  for (genvar col = 0; col < PADS_SMALL; col++) begin : g_m2_col
    logic hit;
    assign m2_dx[col] = base_x_s2[REF_M2] + pad_step(col, 3'(m2_region));
    assign hit = in_field(
        m2_dx[col], m2_limit_x
    ) && ((cand_m2_pads[col] && m2_row_ok[0]) || (cand_m2_pads[16+col] && m2_row_ok[1]));
    assign m2_left[col] = hit && (m2_dx[col] <= 0);
    assign m2_right[col] = hit && (m2_dx[col] > 0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      last_s3  <= 1'b0;
    end else begin
      valid_s3 <= valid_s2 && !abort_hit;
      last_s3  <= last_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      outer_ok_s3 <= m4_found && m5_found;
      // only in-field offsets are ever selected, and those fit LIM_W bits
      for (int col = 0; col < PADS_SMALL; col++) begin
        m2_dx_s3[col] <= near_t'(m2_dx[col]);
      end
      m2_left_s3   <= m2_left;
      m2_right_s3  <= m2_right;
      m1_row_ok_s3 <= m1_row_ok;
      m2_pre7_s3   <= (base_x_s2[REF_M2] <<< 3) - base_x_s2[REF_M2];
      m2_region_s3 <= m2_region;
      for (int win = 0; win < NUM_M1_WIN; win++) begin
        m1_pre_s3[win] <= (base_x_s2[win] <<< 1) - (base_x_s2[REF_M2] <<< 3) - base_x_s2[REF_M2];
      end
    end
  end

  // ==========================================================================
  // Stage 3: closest M2 hit and M1 extrapolation
  // ==========================================================================
  // Both nearest M2 candidates are carried through the extrapolation and the
  // choice is made last, to keep the 32-way minimum inside one cycle.
  logic [PADS_SMALL-1:0]      m2_pick_left;
  logic [PADS_SMALL-1:0]      m2_pick_right;
  dx_t                        m2_dx_left;
  dx_t                        m2_dx_right;
  logic                       m2_has_left;
  logic                       m2_has_right;
  logic                       m2_take_left;
  dx_t                        m2_sum;
  logic [           8:0]      m2_step9_left;
  logic [           8:0]      m2_step9_right;
  logic [           7:0]      m2_step7_left;
  logic [           7:0]      m2_step7_right;
  logic [           7:0]      m2_step7;
  dx_t  [NUM_M1_WIN-1:0]      m1_ext_left;
  dx_t  [NUM_M1_WIN-1:0]      m1_ext_right;

  logic                       valid_s4;
  logic                       last_s4;
  logic                       outer_ok_s4;
  dx_t  [NUM_M1_WIN-1:0]      m1_ext_s4;
  dx_t                        m2_dx7_s4;
  logic [NUM_M1_WIN-1:0][1:0] m1_row_ok_s4;

  assign m2_pick_left = highest16(m2_left_s3);
  assign m2_pick_right = lowest16(m2_right_s3);
  assign m2_dx_left = dx_t'(select16(m2_pick_left, m2_dx_s3));
  assign m2_dx_right = dx_t'(select16(m2_pick_right, m2_dx_s3));
  assign m2_has_left = |m2_left_s3;
  assign m2_has_right = |m2_right_s3;
  assign m2_sum = m2_dx_left + m2_dx_right;
  assign m2_take_left = m2_has_left && (!m2_has_right || !m2_sum[DX_W-1]);

  // 9 and 7 times the pad step (2c+1) of the picked columns, before the shift
  always_comb begin
    m2_step9_left  = '0;
    m2_step9_right = '0;
    m2_step7_left  = '0;
    m2_step7_right = '0;
    for (int col = 0; col < PADS_SMALL; col++) begin
      if (m2_pick_left[col]) begin
        m2_step9_left = m2_step9_left | 9'(9 * (2 * col + 1));
        m2_step7_left = m2_step7_left | 8'(7 * (2 * col + 1));
      end
      if (m2_pick_right[col]) begin
        m2_step9_right = m2_step9_right | 9'(9 * (2 * col + 1));
        m2_step7_right = m2_step7_right | 8'(7 * (2 * col + 1));
      end
    end
  end

  assign m2_step7 = m2_take_left ? m2_step7_left : m2_step7_right;

  // 2X - E = 2(X - X3) - 9(X2 - X3) for an M1 pad at X, with the M2 offset
  // split into its base, taken in stage 2, and its column step. The sums wrap
  // on DX_W bits, which is exact because an in-field M2 hit keeps the result
  // inside that range.
  for (genvar win = 0; win < NUM_M1_WIN; win++) begin : g_ext
    assign m1_ext_left[win]  = m1_pre_s3[win] - (dx_t'(m2_step9_left) <<< m2_region_s3);
    assign m1_ext_right[win] = m1_pre_s3[win] - (dx_t'(m2_step9_right) <<< m2_region_s3);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
      last_s4  <= 1'b0;
    end else begin
      valid_s4 <= valid_s3 && !abort_hit;
      last_s4  <= last_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      outer_ok_s4 <= outer_ok_s3 && (m2_has_left || m2_has_right);
      m1_ext_s4 <= m2_take_left ? m1_ext_left : m1_ext_right;
      m2_dx7_s4    <= m2_pre7_s3 + (dx_t'(m2_step7) <<< m2_region_s3);
      m1_row_ok_s4 <= m1_row_ok_s3;
    end
  end

  // ==========================================================================
  // Stages 4 and 5: nearest M1 hit and pT index
  // ==========================================================================
  logic                  valid_s5;
  logic                  last_s5;
  logic                  outer_ok_s5;
  dx_t                   m2_dx7_s5;
  logic                  m1_found;
  logic [NUM_M1_WIN-1:0] m1_window;
  logic [     COL_W-1:0] m1_column;
  dx_t                   m1_diff;
  logic [  REGION_W-1:0] m1_hit_region;
  logic [  ORIGIN_W-1:0] m1_hit_ox;
  dx_t                   offset_x2;
  logic [           7:0] offset;
  // only the two top bits of the M1 position enter the index
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     POS_W-1:0] m1_hit_x;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  PT_IDX_W-1:0] pt_index;

  logic                  valid_s6;
  logic                  last_s6;
  logic                  track_s6;
  logic [  PT_IDX_W-1:0] index_s6;

  vmt_track_m1_search #(
      .NUM_SCALES(NUM_SCALES),
      .DX_W      (DX_W),
      .LIM_W     (LIM_W)
  ) u_m1_search (
      .clk          (clk),
      .eng_m1_valid (valid_s4),
      .eng_m1_base  (m1_ext_s4),
      .eng_m1_scale (m1_scale),
      .eng_m1_pads  (cand_m1_pads),
      .eng_m1_row_ok(m1_row_ok_s4),
      .eng_m1_limit (m1_limit_x),
      .m1_eng_found (m1_found),
      .m1_eng_window(m1_window),
      .m1_eng_column(m1_column),
      .m1_eng_diff  (m1_diff)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
      last_s5  <= 1'b0;
    end else begin
      valid_s5 <= valid_s4 && !abort_hit;
      last_s5  <= last_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      outer_ok_s5 <= outer_ok_s4;
      m2_dx7_s5   <= m2_dx7_s4;
    end
  end

  always_comb begin
    m1_hit_region = '0;
    m1_hit_ox     = '0;
    for (int win = 0; win < NUM_M1_WIN; win++) begin
      if (m1_window[win]) begin
        m1_hit_region = m1_hit_region | cand_geo[win].region;
        m1_hit_ox     = m1_hit_ox | cand_geo[win].ox;
      end
    end
  end

  // off = floor((X1 - X2) / 2^(r3+1)) = (2X1 - E + 7(X2 - X3)) >> (r3+2)
  assign offset_x2 = m1_diff + m2_dx7_s5;
  assign offset = 8'(offset_x2 >>> (3'(seed_region) + 3'd2));
  assign m1_hit_x = (POS_W'(m1_hit_ox) << 1) + POS_W'(pad_step(32'(m1_column), 3'(m1_hit_region)));
  assign pt_index = {m1_hit_region, m1_hit_x[POS_W-1-:2], offset};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
      last_s6  <= 1'b0;
      track_s6 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5 && !abort_hit;
      last_s6  <= last_s5;
      track_s6 <= outer_ok_s5 && m1_found;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      index_s6 <= pt_index;
    end
  end

  // ==========================================================================
  // Stage 6: pT lookup in this engine's slot
  // ==========================================================================
  logic valid_s7;
  logic last_s7;
  logic track_s7;

  assign eng_lut_valid = valid_s6 && track_s6;
  assign eng_lut_bank  = cand_lut_bank;
  assign eng_lut_index = index_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
      last_s7  <= 1'b0;
      track_s7 <= 1'b0;
    end else begin
      valid_s7 <= valid_s6 && !abort_hit;
      last_s7  <= last_s6;
      track_s7 <= track_s6;
    end
  end

  // ==========================================================================
  // Stage 7: top two and result
  // ==========================================================================
  // The last seed's merge goes straight to the pool arbiter, so a granted
  // result leaves one cycle after its last table read.
  logic [    PT_W-1:0] top_first;
  logic [    PT_W-1:0] top_second;
  logic [TRACKS_W-1:0] track_count;
  logic [    PT_W-1:0] next_first;
  logic [    PT_W-1:0] next_second;
  logic [TRACKS_W-1:0] next_count;
  logic                merge;

  assign merge = valid_s7 && track_s7;
  assign result_last = valid_s7 && last_s7;

  always_comb begin
    next_first  = top_first;
    next_second = top_second;
    next_count  = track_count;
    if (merge) begin
      next_count = track_count + TRACKS_W'(1);
      if (lut_eng_pt > top_first) begin
        next_first  = lut_eng_pt;
        next_second = top_first;
      end else if (lut_eng_pt > top_second) begin
        next_second = lut_eng_pt;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_first   <= '0;
      top_second  <= '0;
      track_count <= '0;
    end else if (pool_eng_load) begin
      top_first   <= '0;
      top_second  <= '0;
      track_count <= '0;
    end else if (merge) begin
      top_first   <= next_first;
      top_second  <= next_second;
      track_count <= next_count;
    end
  end

  assign eng_pool_result_valid = (result_pending || result_last) && !abort_hit;
  assign eng_pool_result.id = cand_id;
  assign eng_pool_result.pt1 = next_first;
  assign eng_pool_result.pt2 = next_second;
  assign eng_pool_result.tracks = next_count;

endmodule
