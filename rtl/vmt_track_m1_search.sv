// ============================================================================
// vmt_track_m1_search.sv
// Nearest M1 hit over four windows, two stages
// ============================================================================

module vmt_track_m1_search
  import vmt_pkg::*;
#(
    parameter int unsigned NUM_SCALES = 4,
    parameter int unsigned DX_W = 16,
    parameter int unsigned LIM_W = 10
) (
    input logic clk,

    // seed in stage 4, per window 2X - E less the pad step (2c+1) * 2^(r+1)
    input logic                                  eng_m1_valid,
    input logic [NUM_M1_WIN-1:0][      DX_W-1:0] eng_m1_base,
    input logic [NUM_M1_WIN-1:0][NUM_SCALES-1:0] eng_m1_scale,   // one-hot region
    input logic [NUM_M1_WIN-1:0][PADS_LARGE-1:0] eng_m1_pads,
    input logic [NUM_M1_WIN-1:0][           1:0] eng_m1_row_ok,
    input logic [     LIM_W-1:0]                 eng_m1_limit,

    // nearest hit in stage 5
    output logic                         m1_eng_found,
    output logic        [NUM_M1_WIN-1:0] m1_eng_window,
    output logic        [           3:0] m1_eng_column,
    output logic signed [      DX_W-1:0] m1_eng_diff
);

  localparam int unsigned MAG_W = LIM_W;
  localparam int unsigned NEAR_W = LIM_W + 1;  // 2X - E of a window within reach
  localparam int unsigned COL_W = 4;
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

  function automatic logic [COLS-1:0] highest(input logic [COLS-1:0] bits);
    logic [COLS-1:0] one_hot;
    logic            seen;
    one_hot = '0;
    seen    = 1'b0;
    for (int i = COLS - 1; i >= 0; i--) begin
      one_hot[i] = bits[i] && !seen;
      seen       = seen || bits[i];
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

  // doubled pad step (2c+1) * 2^(r+1), an OR of constants under a one-hot r
  function automatic near_t scaled_step(input logic [4:0] step, input logic [NUM_SCALES-1:0] scale);
    near_t value;
    value = '0;
    for (int region = 0; region < NUM_SCALES; region++) begin
      if (scale[region]) begin
        value = value | (near_t'(step) <<< (region + 1));
      end
    end
    return value;
  endfunction

  // ==========================================================================
  // Stage 4: nearest hit per window and side
  // ==========================================================================
  // Left pads have 2X < E and right pads 2X >= E. A left pad keeps ~(2X - E),
  // which is its distance minus one, and gets a low key bit of one. Its key is
  // then twice the distance minus one against twice the distance on the right,
  // so a tie goes to the smaller X without a subtractor.
  //
  // A pad step lies between 2 and 496 and a field half-width below 512, so
  // only a window base from -1024 to 511 can reach the field. The sums are
  // then taken on NEAR_W bits to keep the carry chain short.
  logic  [NUM_M1_WIN-1:0]            near;
  near_t [NUM_M1_WIN-1:0][ COLS-1:0] diff;
  logic  [NUM_M1_WIN-1:0][ COLS-1:0] left;
  logic  [NUM_M1_WIN-1:0][ COLS-1:0] right;
  logic  [NUM_M1_WIN-1:0][ COLS-1:0] upper;
  logic  [NUM_M1_WIN-1:0][ COLS-1:0] pick_left;
  logic  [NUM_M1_WIN-1:0][ COLS-1:0] pick_right;

  logic  [  NUM_CAND-1:0]            has_s5;
  logic  [  NUM_CAND-1:0][MAG_W-1:0] mag_s5;
  logic  [  NUM_CAND-1:0][COL_W-1:0] column_s5;
  logic  [  NUM_CAND-1:0]            upper_s5;

  for (genvar win = 0; win < NUM_M1_WIN; win++) begin : g_win
    assign near[win] = (eng_m1_base[win][DX_W-1:NEAR_W-1] == '1)
                     || (eng_m1_base[win][DX_W-1:NEAR_W-2] == '0);
    for (genvar col = 0; col < COLS; col++) begin : g_col
      localparam logic [4:0] STEP = 5'(2 * col + 1);
      near_t limit;
      logic  lower_hit;
      logic  upper_hit;
      logic  hit;

      assign diff[win][col] = near_t'(eng_m1_base[win][NEAR_W-1:0]) + scaled_step(
          STEP, eng_m1_scale[win]
      );
      assign limit = near_t'(eng_m1_limit);
      assign lower_hit = eng_m1_pads[win][col] && eng_m1_row_ok[win][0];
      assign upper_hit = eng_m1_pads[win][COLS+col] && eng_m1_row_ok[win][1];
      assign hit = near[win] && (diff[win][col] <= limit) && (diff[win][col] >= -limit)
                 && (lower_hit || upper_hit);
      assign upper[win][col] = !lower_hit;
      assign left[win][col] = hit && diff[win][col][NEAR_W-1];
      assign right[win][col] = hit && !diff[win][col][NEAR_W-1];
    end
    assign pick_left[win]  = highest(left[win]);
    assign pick_right[win] = lowest(right[win]);
  end

  always_ff @(posedge clk) begin
    if (eng_m1_valid) begin
      for (int win = 0; win < NUM_M1_WIN; win++) begin
        has_s5[2*win]      <= |left[win];
        mag_s5[2*win]      <= ~select(pick_left[win], diff[win]);
        column_s5[2*win]   <= encode(pick_left[win]);
        upper_s5[2*win]    <= |(pick_left[win] & upper[win]);
        has_s5[2*win+1]    <= |right[win];
        mag_s5[2*win+1]    <= select(pick_right[win], diff[win]);
        column_s5[2*win+1] <= encode(pick_right[win]);
        upper_s5[2*win+1]  <= |(pick_right[win] & upper[win]);
      end
    end
  end

  // ==========================================================================
  // Stage 5: nearest of the eight
  // ==========================================================================
  // key = distance, side, row, window position; the keys are distinct
  logic [NUM_CAND-1:0][KEY_W-1:0] key;
  logic [NUM_CAND-1:0]            winner;
  logic [   MAG_W-1:0]            winner_mag;
  logic                           winner_left;

  for (genvar cand = 0; cand < NUM_CAND; cand++) begin : g_key
    localparam logic IS_LEFT = (cand % 2) == 0;
    localparam logic [1:0] WINDOW = 2'(cand / 2);
    assign key[cand] = {mag_s5[cand], IS_LEFT, upper_s5[cand], WINDOW};
  end

  always_comb begin
    for (int cand = 0; cand < NUM_CAND; cand++) begin
      winner[cand] = has_s5[cand];
      for (int other = 0; other < NUM_CAND; other++) begin
        if ((other != cand) && has_s5[other] && (key[other] < key[cand])) begin
          winner[cand] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    winner_mag    = '0;
    winner_left   = 1'b0;
    m1_eng_column = '0;
    m1_eng_window = '0;
    for (int cand = 0; cand < NUM_CAND; cand++) begin
      if (winner[cand]) begin
        winner_mag            = winner_mag | mag_s5[cand];
        winner_left           = winner_left | ((cand % 2) == 0);
        m1_eng_column         = m1_eng_column | column_s5[cand];
        m1_eng_window[cand/2] = 1'b1;
      end
    end
  end

  assign m1_eng_found = has_s5 != '0;
  assign m1_eng_diff  = winner_left ? ~dx_t'(winner_mag) : dx_t'(winner_mag);

endmodule
