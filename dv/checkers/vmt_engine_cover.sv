// ============================================================================
// vmt_engine_cover.sv
// Tie cover points of one tracking engine
// ============================================================================

module vmt_engine_cover
  import vmt_pkg::*;
#(
    parameter int unsigned SUM_W = 6,
    parameter int unsigned MAG_W = 10,
    parameter int unsigned DX_W = 14,
    parameter int unsigned NUM_SCALES = 4
) (
    input logic clk,
    // The cover points sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // closest M2 column, stage 3
    input logic                         valid_s3,
    input logic                         m2_has_left,
    input logic                         m2_has_right,
    input logic        [     SUM_W-1:0] m2_column_sum,
    input logic signed [      DX_W-1:0] m2_pre7,
    input logic        [NUM_SCALES-1:0] m2_scale,

    // nearest M1 hit per window and side, stage 6, left before right
    input logic                               valid_s6,
    input logic [2*NUM_M1_WIN-1:0]            m1_has,
    input logic [2*NUM_M1_WIN-1:0][MAG_W-1:0] m1_mag
);

  localparam int unsigned NUM_CAND = 2 * NUM_M1_WIN;
  localparam int unsigned DIST_W = MAG_W + 1;
  localparam int unsigned WIDE_W = DX_W + 4;
  localparam int unsigned PRE_FACTOR = 7;

  // ==========================================================================
  // Reset gate
  // ==========================================================================
  // Reset loads a key rather than a single bit, so that no random start state
  // passes for a reset and nothing is counted before the first one.
  localparam logic [31:0] RESET_KEY = 32'h6a09_e667;

  logic [31:0] reset_key_q;
  logic        reset_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_key_q <= RESET_KEY;
    end
  end

  assign reset_seen = reset_key_q == RESET_KEY;

  // ==========================================================================
  // Nearest M1 distance and how many hits share it
  // ==========================================================================
  // A left hit keeps its distance less one, so one is added back.
  logic [NUM_CAND-1:0][DIST_W-1:0] m1_distance;
  logic [  DIST_W-1:0]             m1_nearest;
  logic [NUM_CAND-1:0]             m1_at_nearest;

  always_comb begin
    m1_nearest = '1;
    for (int cand = 0; cand < NUM_CAND; cand++) begin
      m1_distance[cand] = DIST_W'(m1_mag[cand]) + DIST_W'(cand % 2 == 0);
      if (m1_has[cand] && m1_distance[cand] < m1_nearest) begin
        m1_nearest = m1_distance[cand];
      end
    end
    for (int cand = 0; cand < NUM_CAND; cand++) begin
      m1_at_nearest[cand] = m1_has[cand] && m1_distance[cand] == m1_nearest;
    end
  end

  // ==========================================================================
  // M2 columns at equal distance
  // ==========================================================================
  // The columns cl and cr are as near when (cl + cr + 1) 2^r equals -base
  // exactly. The field stage gives 7 base, so both sides are taken times 7.
  logic signed [WIDE_W-1:0] m2_step;
  logic                     m2_equal;

  always_comb begin
    m2_step = '0;
    for (int region = 0; region < NUM_SCALES; region++) begin
      if (m2_scale[region]) begin
        m2_step = m2_step | (WIDE_W'(m2_column_sum) << region);
      end
    end
    m2_equal = -WIDE_W'(m2_pre7) == WIDE_W'(PRE_FACTOR) * m2_step;
  end

  // ==========================================================================
  // Cover points: ties
  // ==========================================================================
  c_m1_tie :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) valid_s6 && $countones(
      m1_at_nearest
  ) > 1);

  c_m2_tie :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      valid_s3 && m2_has_left && m2_has_right && m2_equal);

endmodule
