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
    // The jet finder reads the tower sum and saturation bit of window rows 2
    // to 7 and columns 2 to 21.
    /* verilator lint_off UNUSEDSIGNAL */
    input cal_window_t grid_window,
    // Only JET_SEED of each bank is used here.
    input cal_cfg_t [1:0] regs_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // jets of block row phase + 2
    output cal_step_t                          jet_step,
    output cal_jet_t  [CAL_JETS_PER_PHASE-1:0] jet_cand
);

  localparam int unsigned FIRST_BLOCK_ROW = 1;  // window block row above the jets
  localparam int unsigned BLOCK_ROWS = 3;
  localparam int unsigned BLOCK_COLS = CAL_BLOCKS - 2;  // block columns 1 to 10
  localparam int unsigned CENTER_ROW = 1;  // of the three block rows
  localparam int unsigned COLUMN_W = CAL_BLOCK_W + 2;  // three blocks
  localparam logic [CAL_JET_ET_W-1:0] JET_ET_SAT = CAL_JET_ET_SAT;

  // grid_step to jet_step, read by the bound checker
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned LATENCY = 3;
  /* verilator lint_on UNUSEDPARAM */

  typedef logic [CAL_BLOCK_W-1:0] block_sum_t;
  typedef logic [COLUMN_W-1:0] column_sum_t;
  typedef logic [CAL_JET_ET_W-1:0] jet_sum_t;

  // ==========================================================================
  // Stage 1: tower blocks
  // ==========================================================================
  cal_step_t                                   step_s1;
  block_sum_t                                  seed_s1;
  block_sum_t [BLOCK_ROWS-1:0][BLOCK_COLS-1:0] block_sum_s1;
  logic       [BLOCK_ROWS-1:0][BLOCK_COLS-1:0] block_sat_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_s1 <= '0;
    end else begin
      step_s1 <= grid_step;
    end
  end

  // Block (row, col) holds grid block row phase + row + 1 and column col + 1.
  always_ff @(posedge clk) begin
    if (grid_step.valid) begin
      seed_s1 <= regs_cfg[grid_step.bank].jet_seed;
      for (int row = 0; row < BLOCK_ROWS; row++) begin
        for (int col = 0; col < BLOCK_COLS; col++) begin
          block_sum_s1[row][col] <=
              CAL_BLOCK_W'(grid_window[2*(row+FIRST_BLOCK_ROW)][2*col+2].tsum) +
              CAL_BLOCK_W'(grid_window[2*(row+FIRST_BLOCK_ROW)][2*col+3].tsum) +
              CAL_BLOCK_W'(grid_window[2*(row+FIRST_BLOCK_ROW)+1][2*col+2].tsum) +
              CAL_BLOCK_W'(grid_window[2*(row+FIRST_BLOCK_ROW)+1][2*col+3].tsum);
          block_sat_s1[row][col] <=
              grid_window[2*(row+FIRST_BLOCK_ROW)][2*col+2].sat ||
              grid_window[2*(row+FIRST_BLOCK_ROW)][2*col+3].sat ||
              grid_window[2*(row+FIRST_BLOCK_ROW)+1][2*col+2].sat ||
              grid_window[2*(row+FIRST_BLOCK_ROW)+1][2*col+3].sat;
        end
      end
    end
  end

  // ==========================================================================
  // Stage 2: block peaks and column sums
  // ==========================================================================
  block_sum_t  [        BLOCK_ROWS-1:0][BLOCK_COLS-1:0] block_value;
  logic        [CAL_JETS_PER_PHASE-1:0]                 local_max;
  logic        [CAL_JETS_PER_PHASE-1:0]                 seed_pass;
  column_sum_t [        BLOCK_COLS-1:0]                 column_sum;
  logic        [        BLOCK_COLS-1:0]                 column_sat;

  // A saturated block compares as 2047, above any sum of four unsaturated
  // towers, so it wins against every unsaturated neighbour and passes the seed.
  always_comb begin
    for (int row = 0; row < BLOCK_ROWS; row++) begin
      for (int col = 0; col < BLOCK_COLS; col++) begin
        block_value[row][col] = block_sum_s1[row][col] | {CAL_BLOCK_W{block_sat_s1[row][col]}};
      end
    end
  end

  // Neighbours before the block in raster order must be strictly smaller and
  // those after it no larger, so a tie goes to the earlier position.
  always_comb begin
    for (int k = 0; k < CAL_JETS_PER_PHASE; k++) begin
      local_max[k] =
          (block_value[CENTER_ROW][k+1] >  block_value[CENTER_ROW-1][k]) &&
          (block_value[CENTER_ROW][k+1] >  block_value[CENTER_ROW-1][k+1]) &&
          (block_value[CENTER_ROW][k+1] >  block_value[CENTER_ROW-1][k+2]) &&
          (block_value[CENTER_ROW][k+1] >  block_value[CENTER_ROW][k]) &&
          (block_value[CENTER_ROW][k+1] >= block_value[CENTER_ROW][k+2]) &&
          (block_value[CENTER_ROW][k+1] >= block_value[CENTER_ROW+1][k]) &&
          (block_value[CENTER_ROW][k+1] >= block_value[CENTER_ROW+1][k+1]) &&
          (block_value[CENTER_ROW][k+1] >= block_value[CENTER_ROW+1][k+2]);
      seed_pass[k] = block_value[CENTER_ROW][k+1] >= seed_s1;
    end
  end

  always_comb begin
    for (int col = 0; col < BLOCK_COLS; col++) begin
      column_sum[col] = '0;
      column_sat[col] = 1'b0;
      for (int row = 0; row < BLOCK_ROWS; row++) begin
        column_sum[col] = column_sum[col] + COLUMN_W'(block_sum_s1[row][col]);
        column_sat[col] = column_sat[col] || block_sat_s1[row][col];
      end
    end
  end

  cal_step_t                            step_s2;
  logic        [CAL_JETS_PER_PHASE-1:0] peak_s2;
  column_sum_t [        BLOCK_COLS-1:0] column_sum_s2;
  logic        [        BLOCK_COLS-1:0] column_sat_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_s2 <= '0;
    end else begin
      step_s2 <= step_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (step_s1.valid) begin
      peak_s2       <= local_max & seed_pass;
      column_sum_s2 <= column_sum;
      column_sat_s2 <= column_sat;
    end
  end

  // ==========================================================================
  // Stage 3: jet sums and candidates
  // ==========================================================================
  jet_sum_t [CAL_JETS_PER_PHASE-1:0] jet_sum;
  logic     [CAL_JETS_PER_PHASE-1:0] jet_sat;

  always_comb begin
    for (int k = 0; k < CAL_JETS_PER_PHASE; k++) begin
      jet_sum[k] = '0;
      jet_sat[k] = 1'b0;
      for (int col = k; col < k + 3; col++) begin
        jet_sum[k] = jet_sum[k] + CAL_JET_ET_W'(column_sum_s2[col]);
        jet_sat[k] = jet_sat[k] || column_sat_s2[col];
      end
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
        if (peak_s2[k]) begin
          jet_cand[k].valid <= 1'b1;
          jet_cand[k].sat   <= jet_sat[k];
          jet_cand[k].eta   <= step_s2.phase;
          jet_cand[k].phi   <= CAL_JET_POS_W'(k);
          jet_cand[k].et    <= jet_sat[k] ? JET_ET_SAT : jet_sum[k];
        end else begin
          jet_cand[k] <= '0;
        end
      end
    end
  end

endmodule
