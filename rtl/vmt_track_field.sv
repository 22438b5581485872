// ============================================================================
// vmt_track_field.sv
// Field edges and M2, M4, M5 field stage of an engine
// ============================================================================

module vmt_track_field
  import vmt_pkg::*;
#(
    parameter int unsigned NUM_SCALES = 4,
    parameter int unsigned NUM_COPIES = 4,
    parameter int unsigned DX_W = 14,
    parameter int unsigned LIM_W = 10,
    parameter int unsigned NUM_REF = 7,
    parameter int unsigned REF_M2 = 4,
    parameter int unsigned REF_M4 = 5,
    parameter int unsigned REF_M5 = 6
) (
    input logic clk,

    // field half-widths and scales of the candidate, the cycle after its load
    input logic                                  eng_fld_load,
    input logic [     LIM_W-1:0]                 eng_fld_m2_limit_x,
    input logic [     LIM_W-1:0]                 eng_fld_m4_limit_x,
    input logic [     LIM_W-1:0]                 eng_fld_m5_limit_x,
    input logic [     LIM_W-1:0]                 eng_fld_m1_limit_y,
    input logic [     LIM_W-1:0]                 eng_fld_m2_limit_y,
    input logic [     LIM_W-1:0]                 eng_fld_m4_limit_y,
    input logic [     LIM_W-1:0]                 eng_fld_m5_limit_y,
    input logic [NUM_COPIES-1:0][NUM_SCALES-1:0] eng_fld_m2_scale,
    input logic [NUM_SCALES-1:0]                 eng_fld_m4_scale,
    input logic [NUM_SCALES-1:0]                 eng_fld_m5_scale,
    input logic [NUM_M1_WIN-1:0][  REGION_W-1:0] eng_fld_m1_region,
    input logic [  REGION_W-1:0]                 eng_fld_m2_region,
    input logic [  REGION_W-1:0]                 eng_fld_m4_region,
    input logic [  REGION_W-1:0]                 eng_fld_m5_region,
    input logic [PADS_LARGE-1:0]                 eng_fld_m2_pads,
    input logic [PADS_SMALL-1:0]                 eng_fld_m4_pads,
    input logic [PADS_SMALL-1:0]                 eng_fld_m5_pads,

    // stage 2 seed bases, 2 o(sector) - P3 less the seed step
    input logic                         eng_fld_valid,
    input logic [NUM_REF-1:0][DX_W-1:0] eng_fld_base_x,
    input logic [NUM_REF-1:0][DX_W-1:0] eng_fld_base_y,

    // stage 3
    output logic                            fld_eng_outer_ok,
    output logic [PADS_SMALL-1:0]           fld_eng_m2_left,
    output logic [PADS_SMALL-1:0]           fld_eng_m2_right,
    output logic [      DX_W-1:0]           fld_eng_m2_scaled,
    output logic [NUM_M1_WIN-1:0][     1:0] fld_eng_m1_row_ok,
    output logic [NUM_M1_WIN-1:0][DX_W-1:0] fld_eng_m1_pre,
    output logic [      DX_W-1:0]           fld_eng_m2_pre7
);

  localparam int unsigned BOUND_W = LIM_W + 1;  // pad step less or plus a half-width
  localparam int unsigned COPY_COLS = PADS_SMALL / NUM_COPIES;

  typedef logic signed [DX_W-1:0] dx_t;
  typedef logic signed [BOUND_W-1:0] bound_t;

  // ==========================================================================
  // Functions
  // ==========================================================================
  function automatic logic in_field(input dx_t diff, input logic [LIM_W-1:0] limit);
    dx_t limit_s;
    limit_s = dx_t'(limit);
    return (diff <= limit_s) && (diff >= -limit_s);
  endfunction

  // base + step - limit - 1 < 0 and base + step + limit >= 0
  function automatic logic in_reach(input dx_t reach_high, input dx_t reach_low);
    return reach_high[DX_W-1] && !reach_low[DX_W-1];
  endfunction

  // (2c+1) * 2^r under a one-hot r
  function automatic bound_t step_at(input int unsigned column, input logic [NUM_SCALES-1:0] scale);
    bound_t value;
    value = '0;
    for (int region = 0; region < NUM_SCALES; region++) begin
      if (scale[region]) begin
        value = value | (bound_t'(2 * column + 1) <<< region);
      end
    end
    return value;
  endfunction

  // step_at - 1 with the decrement folded into the constants, since the scale
  // is one-hot
  function automatic bound_t step_less_at(input int unsigned column,
                                          input logic [NUM_SCALES-1:0] scale);
    bound_t value;
    value = '0;
    for (int region = 0; region < NUM_SCALES; region++) begin
      if (scale[region]) begin
        value = value | ((bound_t'(2 * column + 1) <<< region) - bound_t'(1));
      end
    end
    return value;
  endfunction

  // centre step (2c+1) * 2^shift
  function automatic dx_t pad_step(input int unsigned column, input logic [2:0] shift);
    return dx_t'(2 * column + 1) <<< shift;
  endfunction

  // ==========================================================================
  // Field edges
  // ==========================================================================
  // Field edges of the M2, M4 and M5 columns and of the M1 and M2 rows, as
  // step - limit - 1 (the step plus the inverted limit) and step + limit.
  // Stage 2 then tests each edge with the sign of one sum against the seed
  // base. The regions are copied here once more for the remaining shifters,
  // to keep the fanout of each copy low.
  bound_t [PADS_SMALL-1:0]      m2_bound_high;
  bound_t [PADS_SMALL-1:0]      m2_bound_low;
  bound_t [           1:0]      m2_row_high;
  bound_t [           1:0]      m2_row_low;
  bound_t [           7:0]      m4_bound_high;
  bound_t [           7:0]      m4_bound_low;
  bound_t [           7:0]      m5_bound_high;
  bound_t [           7:0]      m5_bound_low;
  bound_t [PADS_SMALL-1:0]      m2_step_less;
  bound_t [NUM_M1_WIN-1:0][1:0] m1_row_high;
  bound_t [NUM_M1_WIN-1:0][1:0] m1_row_low;
  logic   [  REGION_W-1:0]      m2_region;
  logic   [  REGION_W-1:0]      m4_region;
  logic   [  REGION_W-1:0]      m5_region;

  always_ff @(posedge clk) begin
    if (eng_fld_load) begin
      m2_region <= eng_fld_m2_region;
      m4_region <= eng_fld_m4_region;
      m5_region <= eng_fld_m5_region;
      for (int col = 0; col < PADS_SMALL; col++) begin
        m2_step_less[col] <= step_less_at(col, eng_fld_m2_scale[col/COPY_COLS]);
        m2_bound_high[col] <= step_at(
            col, eng_fld_m2_scale[col/COPY_COLS]
        ) + ~bound_t'(eng_fld_m2_limit_x);
        m2_bound_low[col] <= step_at(
            col, eng_fld_m2_scale[col/COPY_COLS]
        ) + bound_t'(eng_fld_m2_limit_x);
      end
      for (int row = 0; row < 2; row++) begin
        m2_row_high[row] <= bound_t'(pad_step(
            row, 3'(eng_fld_m2_region)
        )) + ~bound_t'(eng_fld_m2_limit_y);
        m2_row_low[row] <= bound_t'(pad_step(
            row, 3'(eng_fld_m2_region)
        )) + bound_t'(eng_fld_m2_limit_y);
      end
      for (int win = 0; win < NUM_M1_WIN; win++) begin
        for (int row = 0; row < 2; row++) begin
          m1_row_high[win][row] <= bound_t'(pad_step(
              row, 3'(eng_fld_m1_region[win])
          )) + ~bound_t'(eng_fld_m1_limit_y);
          m1_row_low[win][row] <= bound_t'(pad_step(
              row, 3'(eng_fld_m1_region[win])
          )) + bound_t'(eng_fld_m1_limit_y);
        end
      end
      for (int col = 0; col < 8; col++) begin
        m4_bound_high[col] <= (step_at(
            col, eng_fld_m4_scale
        ) <<< 1) + ~bound_t'(eng_fld_m4_limit_x);
        m4_bound_low[col] <= (step_at(col, eng_fld_m4_scale) <<< 1) + bound_t'(eng_fld_m4_limit_x);
        m5_bound_high[col] <= (step_at(
            col, eng_fld_m5_scale
        ) <<< 1) + ~bound_t'(eng_fld_m5_limit_x);
        m5_bound_low[col] <= (step_at(col, eng_fld_m5_scale) <<< 1) + bound_t'(eng_fld_m5_limit_x);
      end
    end
  end

  // ==========================================================================
  // Stage 2: M4, M5 and M2 fields, M1 rows
  // ==========================================================================
  dx_t  [   NUM_REF-1:0]      base_x_s2;
  dx_t  [   NUM_REF-1:0]      base_y_s2;
  logic [PADS_LARGE-1:0]      cand_m2_pads;
  logic [PADS_SMALL-1:0]      cand_m4_pads;
  logic [PADS_SMALL-1:0]      cand_m5_pads;
  logic [     LIM_W-1:0]      m4_limit_y;
  logic [     LIM_W-1:0]      m5_limit_y;

  logic [           1:0]      m4_row_ok;
  logic [           1:0]      m5_row_ok;
  logic [           1:0]      m2_row_ok;
  logic [           7:0]      m4_col_ok;
  logic [           7:0]      m5_col_ok;
  dx_t                        m2_scaled;
  logic [PADS_SMALL-1:0]      m2_left;
  logic [PADS_SMALL-1:0]      m2_right;
  logic [NUM_M1_WIN-1:0][1:0] m1_row_ok;
  logic                       m4_found;
  logic                       m5_found;

  assign base_x_s2    = eng_fld_base_x;
  assign base_y_s2    = eng_fld_base_y;
  assign cand_m2_pads = eng_fld_m2_pads;
  assign cand_m4_pads = eng_fld_m4_pads;
  assign cand_m5_pads = eng_fld_m5_pads;
  assign m4_limit_y   = eng_fld_m4_limit_y;
  assign m5_limit_y   = eng_fld_m5_limit_y;

  for (genvar row = 0; row < 2; row++) begin : g_row
    dx_t m2_reach_high;
    dx_t m2_reach_low;
    assign m4_row_ok[row] = in_field(base_y_s2[REF_M4] + pad_step(row, 3'(m4_region)), m4_limit_y);
    assign m5_row_ok[row] = in_field(base_y_s2[REF_M5] + pad_step(row, 3'(m5_region)), m5_limit_y);
    assign m2_reach_high  = base_y_s2[REF_M2] + dx_t'(m2_row_high[row]);
    assign m2_reach_low   = base_y_s2[REF_M2] + dx_t'(m2_row_low[row]);
    assign m2_row_ok[row] = in_reach(m2_reach_high, m2_reach_low);
    for (genvar win = 0; win < NUM_M1_WIN; win++) begin : g_m1
      dx_t m1_reach_high;
      dx_t m1_reach_low;
      assign m1_reach_high = base_y_s2[win] + dx_t'(m1_row_high[win][row]);
      assign m1_reach_low = base_y_s2[win] + dx_t'(m1_row_low[win][row]);
      assign m1_row_ok[win][row] = in_reach(m1_reach_high, m1_reach_low);
    end
  end

  for (genvar col = 0; col < 8; col++) begin : g_small_col
    dx_t m4_reach_high;
    dx_t m4_reach_low;
    dx_t m5_reach_high;
    dx_t m5_reach_low;
    assign m4_reach_high  = base_x_s2[REF_M4] + dx_t'(m4_bound_high[col]);
    assign m4_reach_low   = base_x_s2[REF_M4] + dx_t'(m4_bound_low[col]);
    assign m5_reach_high  = base_x_s2[REF_M5] + dx_t'(m5_bound_high[col]);
    assign m5_reach_low   = base_x_s2[REF_M5] + dx_t'(m5_bound_low[col]);
    assign m4_col_ok[col] = in_reach(m4_reach_high, m4_reach_low);
    assign m5_col_ok[col] = in_reach(m5_reach_high, m5_reach_low);
  end

  assign m4_found = |((cand_m4_pads[7:0] & m4_col_ok & {8{m4_row_ok[0]}})
                    | (cand_m4_pads[15:8] & m4_col_ok & {8{m4_row_ok[1]}}));
  assign m5_found = |((cand_m5_pads[7:0] & m5_col_ok & {8{m5_row_ok[0]}})
                    | (cand_m5_pads[15:8] & m5_col_ok & {8{m5_row_ok[1]}}));

  // M2 columns, left at or below the seed and right above it
  assign m2_scaled = base_x_s2[REF_M2] >>> m2_region;

  for (genvar col = 0; col < PADS_SMALL; col++) begin : g_m2_col
    dx_t  reach_high;
    dx_t  reach_low;
    dx_t  below;
    logic hit;
    assign reach_high = base_x_s2[REF_M2] + dx_t'(m2_bound_high[col]);
    assign reach_low = base_x_s2[REF_M2] + dx_t'(m2_bound_low[col]);
    assign below = base_x_s2[REF_M2] + dx_t'(m2_step_less[col]);
    assign hit = in_reach(
        reach_high, reach_low
    ) && ((cand_m2_pads[col] && m2_row_ok[0]) || (cand_m2_pads[16+col] && m2_row_ok[1]));
    assign m2_left[col] = hit && below[DX_W-1];
    assign m2_right[col] = hit && !below[DX_W-1];
  end


  always_ff @(posedge clk) begin
    if (eng_fld_valid) begin
      fld_eng_outer_ok  <= m4_found && m5_found;
      fld_eng_m2_left   <= m2_left;
      fld_eng_m2_right  <= m2_right;
      fld_eng_m2_scaled <= m2_scaled;
      fld_eng_m1_row_ok <= m1_row_ok;
      fld_eng_m2_pre7   <= (base_x_s2[REF_M2] <<< 3) - base_x_s2[REF_M2];
      for (int win = 0; win < NUM_M1_WIN; win++) begin
        fld_eng_m1_pre[win] <= (base_x_s2[win] <<< 1) - (base_x_s2[REF_M2] <<< 3) - base_x_s2[REF_M2];
      end
    end
  end

endmodule
