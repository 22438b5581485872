// ============================================================================
// vmt_cal_jet.sv
// Jet finder over the moving tower window
// ============================================================================

module vmt_cal_jet
  import vmt_cal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // window of the grid, one phase per cycle
    input cal_step_t grid_step,
    // The jet finder reads the tower sum and saturation bit of each cell.
    /* verilator lint_off UNUSEDSIGNAL */
    input cal_window_t grid_window,
    // Only JET_SEED of each bank is used here.
    input cal_cfg_t [1:0] regs_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // jets of block row phase + 2
    output cal_step_t                          jet_step,
    output cal_jet_t  [CAL_JETS_PER_PHASE-1:0] jet_cand
);

  localparam int unsigned BLOCK_ROWS = CAL_WINDOW_ROWS / CAL_ROWS_PER_PHASE;  // 5
  localparam int unsigned JET_ROWS = 3;  // window block rows 1 to 3
  localparam int unsigned JET_COLS = CAL_BLOCKS - 2;  // block columns 1 to 10
  localparam int unsigned CENTER_ROW = 1;  // of the three jet rows
  localparam logic [CAL_JET_ET_W-1:0] JET_ET_SAT = CAL_JET_ET_SAT;

  // grid_step to jet_step, read by the bound checker
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned LATENCY = 3;
  /* verilator lint_on UNUSEDPARAM */

  typedef logic [CAL_BLOCK_W-1:0] block_sum_t;
  typedef logic [CAL_JET_ET_W-1:0] jet_value_t;

  // ==========================================================================
  // Stage 1: tower blocks
  // ==========================================================================
  cal_step_t                                    step_s1;
  logic       [CAL_BLOCK_W-1:0]                 seed_s1;
  block_sum_t [ BLOCK_ROWS-1:0][CAL_BLOCKS-1:0] block_sum_s1;
  logic       [ BLOCK_ROWS-1:0][CAL_BLOCKS-1:0] block_sat_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_s1 <= '0;
    end else begin
      step_s1 <= grid_step;
    end
  end

  always_ff @(posedge clk) begin
    if (grid_step.valid) begin
      seed_s1 <= regs_cfg[grid_step.bank].jet_seed;
      for (int row = 0; row < BLOCK_ROWS; row++) begin
        for (int col = 0; col < CAL_BLOCKS; col++) begin
          block_sum_s1[row][col] <=
              CAL_BLOCK_W'(grid_window[2*row][2*col].tsum) +
              CAL_BLOCK_W'(grid_window[2*row][2*col+1].tsum) +
              CAL_BLOCK_W'(grid_window[2*row+1][2*col].tsum) +
              CAL_BLOCK_W'(grid_window[2*row+1][2*col+1].tsum);
          block_sat_s1[row][col] <=
              grid_window[2*row][2*col].sat || grid_window[2*row][2*col+1].sat ||
              grid_window[2*row+1][2*col].sat || grid_window[2*row+1][2*col+1].sat;
        end
      end
    end
  end

  // ==========================================================================
  // Stage 2: jet sums and compare values
  // ==========================================================================
  jet_value_t [JET_ROWS-1:0][JET_COLS-1:0] jet_sum;
  logic       [JET_ROWS-1:0][JET_COLS-1:0] jet_sat;

  always_comb begin
    for (int row = 0; row < JET_ROWS; row++) begin
      for (int col = 0; col < JET_COLS; col++) begin
        jet_sum[row][col] = '0;
        jet_sat[row][col] = 1'b0;
        for (int dr = 0; dr < 3; dr++) begin
          for (int dc = 0; dc < 3; dc++) begin
            jet_sum[row][col] = jet_sum[row][col] + CAL_JET_ET_W'(block_sum_s1[row+dr][col+dc]);
            jet_sat[row][col] = jet_sat[row][col] || block_sat_s1[row+dr][col+dc];
          end
        end
      end
    end
  end

  cal_step_t                                         step_s2;
  jet_value_t [          JET_ROWS-1:0][JET_COLS-1:0] value_s2;
  logic       [CAL_JETS_PER_PHASE-1:0]               center_sat_s2;
  logic       [CAL_JETS_PER_PHASE-1:0]               seed_pass_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_s2 <= '0;
    end else begin
      step_s2 <= step_s1;
    end
  end

  // A saturated jet takes the largest compare value, so it also wins the local
  // maximum against a larger unsaturated neighbour and passes the seed.
  always_ff @(posedge clk) begin
    if (step_s1.valid) begin
      for (int row = 0; row < JET_ROWS; row++) begin
        for (int col = 0; col < JET_COLS; col++) begin
          value_s2[row][col] <= jet_sat[row][col] ? JET_ET_SAT : jet_sum[row][col];
        end
      end
      for (int k = 0; k < CAL_JETS_PER_PHASE; k++) begin
        center_sat_s2[k] <= jet_sat[CENTER_ROW][k+1];
        seed_pass_s2[k]  <= jet_sat[CENTER_ROW][k+1] ||
            (block_sum_s1[CENTER_ROW+1][k+CAL_JET_FIRST] >= seed_s1);
      end
    end
  end

  // ==========================================================================
  // Stage 3: local maximum and candidates
  // ==========================================================================
  logic [CAL_JETS_PER_PHASE-1:0] local_max;

  // Neighbours before the jet in raster order must be strictly smaller and
  // those after it no larger, so a tie goes to the earlier position.
  always_comb begin
    for (int k = 0; k < CAL_JETS_PER_PHASE; k++) begin
      local_max[k] =
          (value_s2[CENTER_ROW][k+1] >  value_s2[CENTER_ROW-1][k]) &&
          (value_s2[CENTER_ROW][k+1] >  value_s2[CENTER_ROW-1][k+1]) &&
          (value_s2[CENTER_ROW][k+1] >  value_s2[CENTER_ROW-1][k+2]) &&
          (value_s2[CENTER_ROW][k+1] >  value_s2[CENTER_ROW][k]) &&
          (value_s2[CENTER_ROW][k+1] >= value_s2[CENTER_ROW][k+2]) &&
          (value_s2[CENTER_ROW][k+1] >= value_s2[CENTER_ROW+1][k]) &&
          (value_s2[CENTER_ROW][k+1] >= value_s2[CENTER_ROW+1][k+1]) &&
          (value_s2[CENTER_ROW][k+1] >= value_s2[CENTER_ROW+1][k+2]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jet_step <= '0;
    end else begin
      jet_step <= step_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (step_s2.valid) begin
      for (int k = 0; k < CAL_JETS_PER_PHASE; k++) begin
        if (local_max[k] && seed_pass_s2[k]) begin
          jet_cand[k].valid <= 1'b1;
          jet_cand[k].sat   <= center_sat_s2[k];
          jet_cand[k].eta   <= step_s2.phase;
          jet_cand[k].phi   <= CAL_JET_POS_W'(k);
          jet_cand[k].et    <= value_s2[CENTER_ROW][k+1];
        end else begin
          jet_cand[k] <= '0;
        end
      end
    end
  end

endmodule
