// ============================================================================
// vmt_cal_jet_chk.sv
// Step timing, peak and candidate assertions of the jet finder
// ============================================================================

module vmt_cal_jet_chk
  import vmt_cal_pkg::*;
#(
    parameter int unsigned LATENCY = 3
) (
    input logic clk,
    // The assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input cal_step_t                            grid_step,
    // Only JET_SEED of each bank and the tower sums and saturation bits of
    // window rows 2 to 7 are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input cal_window_t                          grid_window,
    input cal_cfg_t    [                   1:0] regs_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input cal_step_t                            jet_step,
    input cal_jet_t    [CAL_JETS_PER_PHASE-1:0] jet_cand
);

  // ==========================================================================
  // Reset gate
  // ==========================================================================
  // Reset loads a key rather than a single bit, so that no random start state
  // passes for a reset and nothing is checked before the first one.
  localparam logic [31:0] RESET_KEY = 32'h6a09_e667;

  logic [31:0] reset_key_q;
  logic        reset_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_key_q <= RESET_KEY;
    end
  end

  assign reset_seen = reset_key_q == RESET_KEY;

  localparam int unsigned LAST_PHASE = CAL_PHASES - 1;

  // ==========================================================================
  // Step timing
  // ==========================================================================
  cal_step_t [LATENCY-1:0] step_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_line <= '0;
    end else begin
      step_line <= {step_line[LATENCY-2:0], grid_step};
    end
  end

  ast_step_on_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) jet_step.valid == step_line[LATENCY-1].valid)
  else $error("jet step valid differs from the grid step %0d cycles before", LATENCY);

  ast_step_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      jet_step.valid |-> jet_step == step_line[LATENCY-1])
  else $error("jet step phase or bank differs from the grid step");

  ast_grid_phase_next :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_step.valid && grid_step.phase != CAL_PHASE_W'(LAST_PHASE) |=>
          grid_step.valid && grid_step.phase == $past(
      grid_step.phase
  ) + 1'b1)
  else $error("grid phases not on consecutive cycles");

  // ==========================================================================
  // Candidates of one phase
  // ==========================================================================
  logic [CAL_BLOCK_W-1:0] seed;

  assign seed = regs_cfg[jet_step.bank].jet_seed;

  for (genvar k = 0; k < CAL_JETS_PER_PHASE; k++) begin : g_cand
    ast_empty_zero :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        jet_step.valid && !jet_cand[k].valid |-> jet_cand[k] == '0)
    else $error("jet %0d of phase %0d not a candidate but has fields", k, jet_step.phase);

    ast_position :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        jet_step.valid && jet_cand[k].valid |->
            jet_cand[k].eta == jet_step.phase && jet_cand[k].phi == CAL_JET_POS_W'(k))
    else $error("jet %0d of phase %0d at the wrong position", k, jet_step.phase);

    // An unsaturated jet sum is at most 36 x 510, below the saturation value.
    ast_sat_et :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        jet_step.valid && jet_cand[k].valid |-> jet_cand[k].sat == (jet_cand[k].et == CAL_JET_ET_SAT))
    else $error("jet %0d of phase %0d: sat and ET disagree", k, jet_step.phase);

    ast_seed :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        jet_step.valid && jet_cand[k].valid |-> jet_cand[k].et >= CAL_JET_ET_W'(seed))
    else $error("jet %0d of phase %0d below JET_SEED", k, jet_step.phase);
  end

  // Of two neighbours at most one can be a local maximum.
  for (genvar k = 0; k + 1 < CAL_JETS_PER_PHASE; k++) begin : g_row_pair
    ast_row_neighbours :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        jet_step.valid |-> !(jet_cand[k].valid && jet_cand[k+1].valid))
    else $error("jets %0d and %0d of phase %0d both candidates", k, k + 1, jet_step.phase);
  end

  // ==========================================================================
  // Reference candidates
  // ==========================================================================
  // The jets of a phase sit on window block row 2, and their neighbours and
  // towers lie in window block rows 1 to 3.
  localparam int unsigned CENTER_BLOCK = 2;
  localparam int unsigned BLOCK_SAT_VALUE = 2047;

  int unsigned                                                  block_value    [3][CAL_BLOCKS];
  int unsigned                                                  own;
  logic                                                         peak;
  int unsigned                                                  jet_total;
  logic                                                         jet_sat;
  cal_jet_t    [CAL_JETS_PER_PHASE-1:0]                         reference;
  cal_jet_t    [           LATENCY-1:0][CAL_JETS_PER_PHASE-1:0] reference_line;

  always_comb begin
    for (int unsigned a = 0; a < 3; a++) begin
      for (int unsigned b = 0; b < CAL_BLOCKS; b++) begin
        block_value[a][b] = 0;
        for (int unsigned i = 2 * (a + CENTER_BLOCK - 1); i < 2 * (a + CENTER_BLOCK); i++) begin
          for (int unsigned j = 2 * b; j < 2 * b + 2; j++) begin
            block_value[a][b] += int'(grid_window[i][j].tsum);
          end
        end
        for (int unsigned i = 2 * (a + CENTER_BLOCK - 1); i < 2 * (a + CENTER_BLOCK); i++) begin
          for (int unsigned j = 2 * b; j < 2 * b + 2; j++) begin
            if (grid_window[i][j].sat) begin
              block_value[a][b] = BLOCK_SAT_VALUE;
            end
          end
        end
      end
    end

    for (int unsigned k = 0; k < CAL_JETS_PER_PHASE; k++) begin
      own  = block_value[1][k+CAL_JET_FIRST];
      peak = own >= int'(regs_cfg[grid_step.bank].jet_seed);
      for (int unsigned a = 0; a < 3; a++) begin
        for (int unsigned b = k + CAL_JET_FIRST - 1; b <= k + CAL_JET_FIRST + 1; b++) begin
          if (a == 0 || (a == 1 && b < k + CAL_JET_FIRST)) begin
            peak = peak && own > block_value[a][b];
          end else if (a == 2 || b > k + CAL_JET_FIRST) begin
            peak = peak && own >= block_value[a][b];
          end
        end
      end

      jet_total = 0;
      jet_sat   = 1'b0;
      for (int unsigned i = 2 * CENTER_BLOCK - 2; i < 2 * CENTER_BLOCK + 4; i++) begin
        for (int unsigned j = 2 * k + 2; j < 2 * k + 8; j++) begin
          jet_total += int'(grid_window[i][j].tsum);
          jet_sat = jet_sat || grid_window[i][j].sat;
        end
      end

      reference[k] = '0;
      if (peak) begin
        reference[k].valid = 1'b1;
        reference[k].sat   = jet_sat;
        reference[k].eta   = grid_step.phase;
        reference[k].phi   = CAL_JET_POS_W'(k);
        reference[k].et    = jet_sat ? CAL_JET_ET_SAT : CAL_JET_ET_W'(jet_total);
      end
    end
  end

  always_ff @(posedge clk) begin
    reference_line <= {reference_line[LATENCY-2:0], reference};
  end

  for (genvar k = 0; k < CAL_JETS_PER_PHASE; k++) begin : g_reference
    ast_block_peak :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        jet_step.valid |-> jet_cand[k] == reference_line[LATENCY-1][k])
    else
      $error(
          "jet %0d of phase %0d differs from the block peak rule: %h, expected %h",
          k,
          jet_step.phase,
          jet_cand[k],
          reference_line[LATENCY-1][k]
      );
  end

  // ==========================================================================
  // Candidates of consecutive phases
  // ==========================================================================
  logic                          prev_valid;
  logic [CAL_JETS_PER_PHASE-1:0] prev_cand;
  logic [CAL_JETS_PER_PHASE-1:0] above_cand;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid <= 1'b0;
      prev_cand  <= '0;
    end else begin
      prev_valid <= jet_step.valid && jet_step.phase != CAL_PHASE_W'(LAST_PHASE);
      for (int k = 0; k < CAL_JETS_PER_PHASE; k++) begin
        prev_cand[k] <= jet_cand[k].valid;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < CAL_JETS_PER_PHASE; k++) begin
      above_cand[k] = prev_cand[k];
      if (k > 0) begin
        above_cand[k] = above_cand[k] || prev_cand[k-1];
      end
      if (k + 1 < CAL_JETS_PER_PHASE) begin
        above_cand[k] = above_cand[k] || prev_cand[k+1];
      end
    end
  end

  for (genvar k = 0; k < CAL_JETS_PER_PHASE; k++) begin : g_column
    ast_column_neighbours :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        jet_step.valid && prev_valid && jet_cand[k].valid |-> !above_cand[k])
    else $error("jet %0d of phase %0d next to a candidate of the phase before", k, jet_step.phase);
  end

endmodule
