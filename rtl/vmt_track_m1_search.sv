// ============================================================================
// vmt_track_m1_search.sv
// Nearest M1 hit over four windows, two stages
// ============================================================================

module vmt_track_m1_search
  import vmt_pkg::*;
#(
    parameter int unsigned NUM_SCALES = 4,
    parameter int unsigned DX_W = 16,
    parameter int unsigned LIM_W = 10,
    parameter int unsigned COL_W = 4,
    parameter int unsigned FINE_W = 4,
    parameter int unsigned UPPER_W = 6
) (
    input logic clk,

    // Per window, 2X - E less the pad step (2c+1) * 2^(r+1) is split into a
    // coarse part, floored by 2^(r+1) and given plus one, and the fine bits
    // below it. The coarse bits above the column field come again plus one
    // for a carry select. The side and the two field edges come as masks of
    // the columns left of E, below the upper edge and below the lower edge.
    input logic                                    eng_m1_valid,
    input logic [NUM_M1_WIN-1:0][        DX_W-1:0] eng_m1_base,
    input logic [NUM_M1_WIN-1:0][     UPPER_W-1:0] eng_m1_upper_next,
    input logic [NUM_M1_WIN-1:0][      FINE_W-1:0] eng_m1_fine,
    input logic [NUM_M1_WIN-1:0][PADS_LARGE/2-1:0] eng_m1_side,
    input logic [NUM_M1_WIN-1:0][PADS_LARGE/2-1:0] eng_m1_high,
    input logic [NUM_M1_WIN-1:0][PADS_LARGE/2-1:0] eng_m1_low,
    input logic [NUM_M1_WIN-1:0][  NUM_SCALES-1:0] eng_m1_scale,       // one-hot region
    input logic [NUM_M1_WIN-1:0][  PADS_LARGE-1:0] eng_m1_pads,
    input logic [NUM_M1_WIN-1:0][             1:0] eng_m1_row_ok,

    // nearest hit per window and side one cycle later, and the winner
    output logic                                      m1_eng_found,
    output logic        [2*NUM_M1_WIN-1:0]            m1_eng_winner,
    output logic        [2*NUM_M1_WIN-1:0][COL_W-1:0] m1_eng_column,
    output logic signed [2*NUM_M1_WIN-1:0][ DX_W-1:0] m1_eng_diff
);

  localparam int unsigned MAG_W = LIM_W;
  localparam int unsigned NEAR_W = LIM_W + 1;  // 2X - E of a window within reach
  localparam int unsigned COLS = PADS_LARGE / 2;
  localparam int unsigned NUM_CAND = 2 * NUM_M1_WIN;  // left and right per window
  localparam int unsigned KEY_W = MAG_W + 4;

  typedef logic signed [DX_W-1:0] dx_t;
  typedef logic signed [NEAR_W-1:0] near_t;

  // ==========================================================================
  // Functions
  // ==========================================================================
  function automatic logic [COLS-1:0] lowest(input logic [COLS-1:0] bits);
    logic [COLS-1:0] one_hot;
    logic            seen;
    one_hot = '0;
    seen    = 1'b0;
    for (int i = 0; i < COLS; i++) begin
      one_hot[i] = bits[i] && !seen;
      seen       = seen || bits[i];
    end
    return one_hot;
  endfunction

  // Each bit is masked by an OR reduction of the bits above it, to keep the
  // pick to a tree instead of a ripple chain.
  function automatic logic [COLS-1:0] highest(input logic [COLS-1:0] bits);
    logic [COLS-1:0] one_hot;
    for (int i = 0; i < COLS; i++) begin
      one_hot[i] = bits[i] && !(|(bits & ~((COLS'(2) << i) - COLS'(1))));
    end
    return one_hot;
  endfunction

  function automatic logic [COL_W-1:0] encode(input logic [COLS-1:0] one_hot);
    logic [COL_W-1:0] index;
    index = '0;
    for (int i = 0; i < COLS; i++) begin
      if (one_hot[i]) begin
        index = index | COL_W'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [MAG_W-1:0] select(input logic [COLS-1:0] one_hot,
                                              input near_t [COLS-1:0] values);
    logic [MAG_W-1:0] value;
    value = '0;
    for (int i = 0; i < COLS; i++) begin
      if (one_hot[i]) begin
        value = value | MAG_W'(values[i]);
      end
    end
    return value;
  endfunction

  // value * 2^(r+1) under a one-hot r
  function automatic logic [MAG_W-1:0] scale_up(input logic [MAG_W-1:0] value,
                                                input logic [NUM_SCALES-1:0] scale);
    logic [MAG_W-1:0] result;
    result = '0;
    for (int region = 0; region < NUM_SCALES; region++) begin
      if (scale[region]) begin
        result = result | (value << (region + 1));
      end
    end
    return result;
  endfunction

  // ==========================================================================
  // Stage 5: nearest hit per window and side
  // ==========================================================================
  // Left pads have 2X < E and right pads 2X >= E. A left pad keeps ~(2X - E),
  // which is its distance minus one, and gets a low key bit of one. Its key is
  // then twice the distance minus one against twice the distance on the right,
  // so a tie goes to the smaller X without a subtractor.
  //
  // The distance is scaled up from the coarse sum (2c+1) plus the window
  // base after the pick. An in-field coarse sum fits NEAR_W bits.
  near_t [NUM_M1_WIN-1:0][ COLS-1:0] coarse;
  logic  [NUM_M1_WIN-1:0][ COLS-1:0] left;
  logic  [NUM_M1_WIN-1:0][ COLS-1:0] right;
  logic  [NUM_M1_WIN-1:0][ COLS-1:0] upper;
  logic  [NUM_M1_WIN-1:0][ COLS-1:0] pick_left;
  logic  [NUM_M1_WIN-1:0][ COLS-1:0] pick_right;
  logic  [NUM_M1_WIN-1:0][MAG_W-1:0] dist_left;
  logic  [NUM_M1_WIN-1:0][MAG_W-1:0] dist_right;

  logic  [  NUM_CAND-1:0]            has_s6;
  logic  [  NUM_CAND-1:0][MAG_W-1:0] mag_s6;
  logic  [  NUM_CAND-1:0][COL_W-1:0] column_s6;
  logic  [  NUM_CAND-1:0]            upper_s6;

  for (genvar win = 0; win < NUM_M1_WIN; win++) begin : g_win
    for (genvar col = 0; col < COLS; col++) begin : g_col
      logic lower_hit;
      logic upper_hit;
      logic hit;
      logic [COL_W:0] column_sum;

      assign column_sum = {1'b0, eng_m1_base[win][COL_W:1]} + (COL_W + 1)'(col);
      assign coarse[win][col] = {
        column_sum[COL_W] ? eng_m1_upper_next[win] : eng_m1_base[win][NEAR_W-1:COL_W+1],
        column_sum[COL_W-1:0],
        eng_m1_base[win][0]
      };
      assign lower_hit = eng_m1_pads[win][col] && eng_m1_row_ok[win][0];
      assign upper_hit = eng_m1_pads[win][COLS+col] && eng_m1_row_ok[win][1];
      assign hit = eng_m1_high[win][col] && !eng_m1_low[win][col] && (lower_hit || upper_hit);
      assign upper[win][col] = !lower_hit;
      assign left[win][col] = hit && eng_m1_side[win][col];
      assign right[win][col] = hit && !eng_m1_side[win][col];
    end
    assign pick_left[win] = highest(left[win]);
    assign pick_right[win] = lowest(right[win]);
    assign dist_left[win] = ~(scale_up(
        select(pick_left[win], coarse[win]), eng_m1_scale[win]
    ) | MAG_W'(eng_m1_fine[win]));
    assign dist_right[win] = scale_up(
        select(pick_right[win], coarse[win]), eng_m1_scale[win]
    ) | MAG_W'(eng_m1_fine[win]);
  end

  always_ff @(posedge clk) begin
    if (eng_m1_valid) begin
      for (int win = 0; win < NUM_M1_WIN; win++) begin
        has_s6[2*win]      <= |left[win];
        mag_s6[2*win]      <= dist_left[win];
        column_s6[2*win]   <= encode(pick_left[win]);
        upper_s6[2*win]    <= |(pick_left[win] & upper[win]);
        has_s6[2*win+1]    <= |right[win];
        mag_s6[2*win+1]    <= dist_right[win];
        column_s6[2*win+1] <= encode(pick_right[win]);
        upper_s6[2*win+1]  <= |(pick_right[win] & upper[win]);
      end
    end
  end

  // ==========================================================================
  // Stage 6: nearest of the eight
  // ==========================================================================
  // key = distance, side, row, window position; the keys are distinct
  logic [NUM_CAND-1:0][KEY_W-1:0] key;

  for (genvar cand = 0; cand < NUM_CAND; cand++) begin : g_key
    localparam logic IS_LEFT = (cand % 2) == 0;
    localparam logic [1:0] WINDOW = 2'(cand / 2);
    assign key[cand] = {mag_s6[cand], IS_LEFT, upper_s6[cand], WINDOW};
    assign m1_eng_column[cand] = column_s6[cand];
    assign m1_eng_diff[cand] = IS_LEFT ? ~dx_t'(mag_s6[cand]) : dx_t'(mag_s6[cand]);
  end

  always_comb begin
    for (int cand = 0; cand < NUM_CAND; cand++) begin
      m1_eng_winner[cand] = has_s6[cand];
      for (int other = 0; other < NUM_CAND; other++) begin
        if ((other != cand) && has_s6[other] && (key[other] < key[cand])) begin
          m1_eng_winner[cand] = 1'b0;
        end
      end
    end
  end

  assign m1_eng_found = has_s6 != '0;

endmodule
