// ============================================================================
// vmt_cal_egamma.sv
// e/gamma cluster finder, 32 anchors per phase
// ============================================================================

module vmt_cal_egamma
  import vmt_cal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // window
    input cal_step_t   grid_step,
    // Only window rows 3 to 7 and columns 3 to 21 are read, and the tower
    // sums are not used, nor are the other fields of the configuration.
    /* verilator lint_off UNUSEDSIGNAL */
    input cal_window_t grid_window,

    input cal_cfg_t [1:0] regs_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // candidates
    output cal_step_t                      eg_step,
    output cal_eg_t   [CAL_EG_ANCHORS-1:0] eg_cand
);

  localparam int unsigned FIRST_ROW = CAL_CORE_FIRST - 1;  // window row of anchor row 0
  localparam int unsigned FIRST_COL = CAL_CORE_FIRST - 1;
  localparam int unsigned ANCHOR_ROWS = CAL_ROWS_PER_PHASE + 2;
  localparam int unsigned ANCHOR_COLS = CAL_CORE_SIZE + 2;
  localparam int unsigned SQUARE_W = CAL_EG_ISO_W;
  localparam int unsigned LIMIT_W = CAL_EG_ET_W + CAL_EG_HOE_W;
  localparam int unsigned HOE_LOW_W = 2;  // EG_HOE bits of the low partial limit
  localparam int unsigned HOE_HIGH_W = CAL_EG_HOE_W - HOE_LOW_W;
  localparam int unsigned LIMIT_LOW_W = CAL_EG_ET_W + HOE_LOW_W;
  localparam int unsigned LIMIT_HIGH_W = CAL_EG_ET_W + HOE_HIGH_W;
  localparam int unsigned HOE_SHIFT = 4;  // EG_HOE in 1/16

  typedef logic [CAL_EG_ET_W-1:0] cluster_t;

  // ==========================================================================
  // Stage 1: 2 x 2 sums
  // ==========================================================================
  // Anchor (r, q) is at window row FIRST_ROW + r and column FIRST_COL + q.
  // Rows 0 and 3 and columns 0 and 17 are neighbours only.
  cal_step_t                                       step_s1;
  cluster_t  [   ANCHOR_ROWS-1:0][ANCHOR_COLS-1:0] ecal_sum;
  logic      [   ANCHOR_ROWS-1:0][ANCHOR_COLS-1:0] ecal_sat;
  cluster_t  [   ANCHOR_ROWS-1:0][ANCHOR_COLS-1:0] ecal_s1;
  logic      [   ANCHOR_ROWS-1:0][ANCHOR_COLS-1:0] ecal_sat_s1;
  cluster_t  [CAL_EG_ANCHORS-1:0]                  hcal_sum;
  logic      [CAL_EG_ANCHORS-1:0]                  tower_sat;
  cluster_t  [CAL_EG_ANCHORS-1:0]                  hcal_s1;
  logic      [CAL_EG_ANCHORS-1:0]                  tower_sat_s1;
  logic      [   CAL_EG_ET_W-1:0]                  seed_thr_s1;
  logic      [  CAL_EG_HOE_W-1:0]                  hoe_thr_s1;
  logic      [  CAL_EG_ISO_W-1:0]                  iso_thr_s1;

  for (genvar r = 0; r < ANCHOR_ROWS; r++) begin : g_sum_row
    for (genvar q = 0; q < ANCHOR_COLS; q++) begin : g_sum_col
      cal_cell_t [1:0][1:0] cells;

      assign cells[0][0] = grid_window[FIRST_ROW+r][FIRST_COL+q];
      assign cells[0][1] = grid_window[FIRST_ROW+r][FIRST_COL+q+1];
      assign cells[1][0] = grid_window[FIRST_ROW+r+1][FIRST_COL+q];
      assign cells[1][1] = grid_window[FIRST_ROW+r+1][FIRST_COL+q+1];

      assign ecal_sum[r][q] = cluster_t'(cells[0][0].tower.ecal) +
          cluster_t'(cells[0][1].tower.ecal) + cluster_t'(cells[1][0].tower.ecal) +
          cluster_t'(cells[1][1].tower.ecal);
      assign ecal_sat[r][q] = (cells[0][0].tower.ecal == CAL_ENERGY_SAT) ||
          (cells[0][1].tower.ecal == CAL_ENERGY_SAT) ||
          (cells[1][0].tower.ecal == CAL_ENERGY_SAT) ||
          (cells[1][1].tower.ecal == CAL_ENERGY_SAT);

      // reported anchors only
      if (r >= 1 && r <= CAL_ROWS_PER_PHASE && q >= 1 && q <= CAL_CORE_SIZE) begin : g_core
        localparam int unsigned K = (r - 1) * CAL_CORE_SIZE + (q - 1);

        assign hcal_sum[K] = cluster_t'(cells[0][0].tower.hcal) +
            cluster_t'(cells[0][1].tower.hcal) + cluster_t'(cells[1][0].tower.hcal) +
            cluster_t'(cells[1][1].tower.hcal);
        assign tower_sat[K] = cells[0][0].sat || cells[0][1].sat || cells[1][0].sat ||
            cells[1][1].sat;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_s1 <= '0;
    end else begin
      step_s1 <= grid_step;
    end
  end

  // thresholds of the crossing's bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_thr_s1 <= '0;
      hoe_thr_s1  <= '0;
      iso_thr_s1  <= '0;
    end else if (grid_step.valid) begin
      seed_thr_s1 <= regs_cfg[grid_step.bank].eg_seed;
      hoe_thr_s1  <= regs_cfg[grid_step.bank].eg_hoe;
      iso_thr_s1  <= regs_cfg[grid_step.bank].eg_iso;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecal_s1      <= '0;
      ecal_sat_s1  <= '0;
      hcal_s1      <= '0;
      tower_sat_s1 <= '0;
    end else if (grid_step.valid) begin
      ecal_s1      <= ecal_sum;
      ecal_sat_s1  <= ecal_sat;
      hcal_s1      <= hcal_sum;
      tower_sat_s1 <= tower_sat;
    end
  end

  // ==========================================================================
  // Stage 2: 4 x 4 sums and compares
  // ==========================================================================
  cluster_t  [   ANCHOR_ROWS-1:0][ ANCHOR_COLS-1:0] value;
  cal_step_t                                        step_s2;
  logic      [CAL_EG_ANCHORS-1:0]                   peak;
  logic      [CAL_EG_ANCHORS-1:0]                   seed;
  logic      [CAL_EG_ANCHORS-1:0][    SQUARE_W-1:0] square;
  logic      [CAL_EG_ANCHORS-1:0][ LIMIT_LOW_W-1:0] limit_low;
  logic      [CAL_EG_ANCHORS-1:0][LIMIT_HIGH_W-1:0] limit_high;
  logic      [CAL_EG_ANCHORS-1:0]                   peak_s2;
  logic      [CAL_EG_ANCHORS-1:0]                   seed_s2;
  logic      [CAL_EG_ANCHORS-1:0][    SQUARE_W-1:0] square_s2;
  logic      [CAL_EG_ANCHORS-1:0][ LIMIT_LOW_W-1:0] limit_low_s2;
  logic      [CAL_EG_ANCHORS-1:0][LIMIT_HIGH_W-1:0] limit_high_s2;
  cluster_t  [CAL_EG_ANCHORS-1:0]                   ecal_s2;
  logic      [CAL_EG_ANCHORS-1:0]                   ecal_sat_s2;
  cluster_t  [CAL_EG_ANCHORS-1:0]                   hcal_s2;
  logic      [CAL_EG_ANCHORS-1:0]                   tower_sat_s2;
  logic      [  CAL_EG_ISO_W-1:0]                   iso_thr_s2;

  for (genvar r = 0; r < ANCHOR_ROWS; r++) begin : g_value_row
    for (genvar q = 0; q < ANCHOR_COLS; q++) begin : g_value_col
      assign value[r][q] = ecal_sat_s1[r][q] ? CAL_EG_ET_SAT : ecal_s1[r][q];
    end
  end

  for (genvar k = 0; k < CAL_EG_ANCHORS; k++) begin : g_anchor
    localparam int unsigned R = 1 + k / CAL_CORE_SIZE;
    localparam int unsigned Q = 1 + k % CAL_CORE_SIZE;

    // Neighbours before the anchor in raster order must be strictly lower,
    // those after it lower or equal, so a tie keeps the first anchor only.
    assign peak[k] = (value[R][Q] > value[R-1][Q-1]) && (value[R][Q] > value[R-1][Q]) &&
        (value[R][Q] > value[R-1][Q+1]) && (value[R][Q] > value[R][Q-1]) &&
        (value[R][Q] >= value[R][Q+1]) && (value[R][Q] >= value[R+1][Q-1]) &&
        (value[R][Q] >= value[R+1][Q]) && (value[R][Q] >= value[R+1][Q+1]);
    assign seed[k] = value[R][Q] >= seed_thr_s1;

    assign square[k] = SQUARE_W'(ecal_s1[R-1][Q-1]) + SQUARE_W'(ecal_s1[R-1][Q+1]) +
        SQUARE_W'(ecal_s1[R+1][Q-1]) + SQUARE_W'(ecal_s1[R+1][Q+1]);

    // The limit EG_HOE * C is registered as two partial products and added
    // in stage 3, because the whole product misses the cycle after layout.
    assign limit_low[k] = LIMIT_LOW_W'(hoe_thr_s1[HOE_LOW_W-1:0]) * LIMIT_LOW_W'(ecal_s1[R][Q]);
    assign limit_high[k] = LIMIT_HIGH_W'(hoe_thr_s1[CAL_EG_HOE_W-1:HOE_LOW_W]) *
        LIMIT_HIGH_W'(ecal_s1[R][Q]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        peak_s2[k]       <= 1'b0;
        seed_s2[k]       <= 1'b0;
        square_s2[k]     <= '0;
        limit_low_s2[k]  <= '0;
        limit_high_s2[k] <= '0;
        ecal_s2[k]       <= '0;
        ecal_sat_s2[k]   <= 1'b0;
        hcal_s2[k]       <= '0;
        tower_sat_s2[k]  <= 1'b0;
      end else if (step_s1.valid) begin
        peak_s2[k]       <= peak[k];
        seed_s2[k]       <= seed[k];
        square_s2[k]     <= square[k];
        limit_low_s2[k]  <= limit_low[k];
        limit_high_s2[k] <= limit_high[k];
        ecal_s2[k]       <= ecal_s1[R][Q];
        ecal_sat_s2[k]   <= ecal_sat_s1[R][Q];
        hcal_s2[k]       <= hcal_s1[k];
        tower_sat_s2[k]  <= tower_sat_s1[k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_s2 <= '0;
    end else begin
      step_s2 <= step_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iso_thr_s2 <= '0;
    end else if (step_s1.valid) begin
      iso_thr_s2 <= iso_thr_s1;
    end
  end

  // ==========================================================================
  // Stage 3: candidates
  // ==========================================================================
  cal_eg_t   [CAL_EG_ANCHORS-1:0] cand;
  cal_step_t                      step_s3;
  cal_eg_t   [CAL_EG_ANCHORS-1:0] cand_s3;

  for (genvar k = 0; k < CAL_EG_ANCHORS; k++) begin : g_cand
    logic [LIMIT_W-1:0] limit;
    logic hoe_pass;
    logic iso_pass;
    logic valid;

    assign limit = (LIMIT_W'(limit_high_s2[k]) << HOE_LOW_W) + LIMIT_W'(limit_low_s2[k]);
    assign hoe_pass = ecal_sat_s2[k] || (LIMIT_W'({hcal_s2[k], HOE_SHIFT'(0)}) <= limit);
    assign iso_pass = (square_s2[k] - SQUARE_W'(ecal_s2[k])) <= iso_thr_s2;
    assign valid = step_s2.valid && peak_s2[k] && seed_s2[k] && hoe_pass;

    always_comb begin
      cand[k] = '0;
      if (valid) begin
        cand[k].valid   = 1'b1;
        cand[k].sat_any = tower_sat_s2[k];
        cand[k].iso     = iso_pass;
        cand[k].eta     = CAL_EG_POS_W'({step_s2.phase, 1'(k / CAL_CORE_SIZE)});
        cand[k].phi     = CAL_EG_POS_W'(k % CAL_CORE_SIZE);
        cand[k].et      = ecal_sat_s2[k] ? CAL_EG_ET_SAT : ecal_s2[k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_s3 <= '0;
      cand_s3 <= '0;
    end else begin
      step_s3 <= step_s2;
      cand_s3 <= cand;
    end
  end

  assign eg_step = step_s3;
  assign eg_cand = cand_s3;

endmodule
