// ============================================================================
// vmt_eval_cover.sv
// Coincidence cover points of one seed evaluator
// ============================================================================

module vmt_eval_cover
  import vmt_pkg::*;
(
    input logic clk,
    // The cover points sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // stage 3 windows
    input logic                  valid_s3,
    input logic [     WIN_W-1:0] m4_masked_s3,
    input logic [     WIN_W-1:0] m5_masked_s3,
    input logic [NUM_M2_NBR-1:0] m2_hit_s3,

    // stage 4 decision
    input logic         valid_s4,
    input logic         hit_s4,
    input logic   [3:0] central_s4,
    input logic         m4_one_s4,
    input logic         m5_one_s4,
    input logic         m2_any_s4,
    input logic         m2_one_s4,
    input coinc_e       coinc_s4,
    /* verilator lint_off UNUSEDSIGNAL */
    // the M2 side alone is read
    input cand_t        cand_s4
    /* verilator lint_on UNUSEDSIGNAL */
);

  // station order of the evaluator's maps
  localparam int unsigned STA_M2 = 0;
  localparam int unsigned STA_M3 = 1;
  localparam int unsigned STA_M4 = 2;
  localparam int unsigned STA_M5 = 3;
  localparam int unsigned PAIR = 2;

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
  // Exactly two hits, carried to stage 4
  // ==========================================================================
  logic m4_two_s4;
  logic m5_two_s4;
  logic m2_two_s4;

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      m4_two_s4 <= $countones(m4_masked_s3) == PAIR;
      m5_two_s4 <= $countones(m5_masked_s3) == PAIR;
      m2_two_s4 <= $countones(m2_hit_s3) == PAIR;
    end
  end

  logic seed_s4;
  logic three_s4;

  assign seed_s4  = valid_s4 && central_s4[STA_M3];
  assign three_s4 = valid_s4 && hit_s4 && coinc_s4 == COINC_THREE && !central_s4[STA_M2];

  // ==========================================================================
  // Cover points: coincidence
  // ==========================================================================
  c_coinc_fourfold :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      valid_s4 && hit_s4 && coinc_s4 == COINC_FOUR);

  c_coinc_three_m2_central :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      valid_s4 && hit_s4 && coinc_s4 == COINC_THREE && central_s4[STA_M2]);

  c_coinc_three_one_neighbour :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) three_s4 && m2_one_s4);

  c_coinc_three_first_of_two :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      three_s4 && m2_any_s4 && !m2_one_s4 && m2_two_s4);

  c_coinc_three_fallback :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) three_s4 && !m2_any_s4);

  // ==========================================================================
  // Cover points: M4 and M5 match of a seed
  // ==========================================================================
  c_m4_central :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) seed_s4 && central_s4[STA_M4]);

  c_m4_one_neighbour :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seed_s4 && !central_s4[STA_M4] && m4_one_s4);

  c_m4_two_neighbours :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seed_s4 && !central_s4[STA_M4] && m4_two_s4);

  c_m5_central :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) seed_s4 && central_s4[STA_M5]);

  c_m5_one_neighbour :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seed_s4 && !central_s4[STA_M5] && m5_one_s4);

  c_m5_two_neighbours :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seed_s4 && !central_s4[STA_M5] && m5_two_s4);

  // ==========================================================================
  // Cover points: M2 side of a candidate
  // ==========================================================================
  c_m2_side_central :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      valid_s4 && hit_s4 && cand_s4.side == SIDE_CENTRAL);

  c_m2_side_left :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      valid_s4 && hit_s4 && cand_s4.side == SIDE_LEFT);

  c_m2_side_right :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      valid_s4 && hit_s4 && cand_s4.side == SIDE_RIGHT);

endmodule
