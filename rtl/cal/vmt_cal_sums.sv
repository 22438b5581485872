// ============================================================================
// vmt_cal_sums.sv
// Total ET, HT and missing energy sums
// ============================================================================

module vmt_cal_sums
  import vmt_cal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // core column sums, held until the next pulse
    input logic                                       grid_colsum_valid,
    input logic                                       grid_colsum_bank,
    input logic [CAL_CORE_SIZE-1:0][CAL_COLSUM_W-1:0] grid_colsum,

    // jet candidates of every phase
    input cal_step_t                          jet_step,
    // Position and saturation of a jet play no part in HT.
    /* verilator lint_off UNUSEDSIGNAL */
    input cal_jet_t  [CAL_JETS_PER_PHASE-1:0] jet_cand,
    // Only HT_THR and the coefficients are used here.
    input cal_cfg_t  [                   1:0] regs_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic      sums_valid,
    output cal_sums_t sums
);

  localparam int unsigned COLS_PER_STEP = 2;
  localparam int unsigned STEPS = CAL_CORE_SIZE / COLS_PER_STEP;
  localparam int unsigned STEP_W = $clog2(STEPS);
  localparam int unsigned AXES = 2;
  localparam int unsigned AXIS_X = 0;  // COS
  localparam int unsigned AXIS_Y = 1;  // SIN
  localparam int unsigned LOW_W = 6;
  localparam int unsigned SLICE_W = 3;  // LOW_W and HIGH_W - 1 are two slices
  localparam int unsigned HIGH_W = CAL_COLSUM_W - LOW_W;
  localparam int unsigned PART_W = HIGH_W + 1 + CAL_COEF_W;
  localparam int unsigned PART_ACC_W = PART_W + STEP_W;
  localparam int unsigned TOTAL_W = PART_ACC_W + 1;
  localparam int unsigned MISS_ACC_W = TOTAL_W + LOW_W;
  localparam int unsigned MISS_FLOOR_W = MISS_ACC_W - CAL_COEF_SHIFT;
  localparam int unsigned PAIR_W = CAL_COLSUM_W + 1;
  localparam int unsigned ET_ACC_W = CAL_COLSUM_W + $clog2(CAL_CORE_SIZE);
  localparam int unsigned HALF_W = CAL_JET_ET_W + $clog2(CAL_JETS_PER_PHASE / 2);
  localparam int unsigned PHASE_SUM_W = HALF_W + 1;
  localparam int unsigned HT_ACC_W = CAL_JET_ET_W + $clog2(CAL_PHASES * CAL_JETS_PER_PHASE);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(STEPS - 1);
  localparam logic [CAL_PHASE_W-1:0] LAST_PHASE = CAL_PHASE_W'(CAL_PHASES - 1);
  localparam logic [CAL_SUM_W-1:0] SUM_MAX = '1;
  localparam logic signed [CAL_SUM_W-1:0] MISS_MAX = {1'b0, {(CAL_SUM_W - 1) {1'b1}}};
  localparam logic signed [CAL_SUM_W-1:0] MISS_MIN = {1'b1, {(CAL_SUM_W - 1) {1'b0}}};

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [PART_ACC_W-1:0] part_acc_t;
  typedef logic signed [TOTAL_W-1:0] total_t;
  typedef logic signed [MISS_ACC_W-1:0] miss_acc_t;

  // ==========================================================================
  // Column step control
  // ==========================================================================
  // Two columns are read per cycle, starting in the pulse cycle, so the
  // column sums are used only in the first eight of the ten cycles in which
  // the grid holds them.
  logic              step_active_q;
  logic [STEP_W-1:0] step_q;
  logic              step_run;
  logic              step_last;
  logic              colsum_bank_q;
  logic              coef_bank;

  assign step_run  = grid_colsum_valid || step_active_q;
  assign step_last = step_run && (step_q == LAST_STEP);
  assign coef_bank = step_active_q ? colsum_bank_q : grid_colsum_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_active_q <= 1'b0;
      step_q        <= '0;
    end else if (step_run) begin
      step_active_q <= !step_last;
      step_q        <= step_last ? '0 : step_q + STEP_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      colsum_bank_q <= 1'b0;
    end else if (grid_colsum_valid) begin
      colsum_bank_q <= grid_colsum_bank;
    end
  end

  // ==========================================================================
  // Operand stage
  // ==========================================================================
  logic                                                        operand_valid_q;
  logic                                                        operand_first_q;
  logic                                                        operand_last_q;
  logic [COLS_PER_STEP-1:0][ CAL_COLSUM_W-1:0]                 column;
  logic [COLS_PER_STEP-1:0][ CAL_COLSUM_W-1:0]                 column_q;
  logic [         AXES-1:0][COLS_PER_STEP-1:0][CAL_COEF_W-1:0] coef;
  logic [         AXES-1:0][COLS_PER_STEP-1:0][CAL_COEF_W-1:0] coef_q;

  for (genvar m = 0; m < COLS_PER_STEP; m++) begin : g_operand
    logic [STEP_W:0] index;

    assign index           = {step_q, 1'(m)};
    assign column[m]       = grid_colsum[index];
    assign coef[AXIS_X][m] = regs_cfg[coef_bank].cos[index];
    assign coef[AXIS_Y][m] = regs_cfg[coef_bank].sin[index];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_valid_q <= 1'b0;
      operand_first_q <= 1'b0;
      operand_last_q  <= 1'b0;
    end else begin
      operand_valid_q <= step_run;
      operand_first_q <= grid_colsum_valid;
      operand_last_q  <= step_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_q <= '0;
      coef_q   <= '0;
    end else if (step_run) begin
      column_q <= column;
      coef_q   <= coef;
    end
  end

  // ==========================================================================
  // Product stage
  // ==========================================================================
  // Each column sum is split into a high and a low part, which are
  // multiplied and accumulated apart, because a whole 13 by 11-bit product
  // does not fit in one cycle. Each part is multiplied in 3-bit slices, and
  // the top bit of the high part is taken as a shifted coefficient. The
  // next stage adds the slices, because even a 6 by 11-bit product misses
  // the cycle.
  logic                                  product_valid_q;
  logic                                  product_first_q;
  logic                                  product_last_q;
  part_t [  AXES-1:0][COLS_PER_STEP-1:0] coef_wide;
  part_t [  AXES-1:0][COLS_PER_STEP-1:0] high_top;
  part_t [  AXES-1:0][COLS_PER_STEP-1:0] high_upper;
  part_t [  AXES-1:0][COLS_PER_STEP-1:0] high_lower;
  part_t [  AXES-1:0][COLS_PER_STEP-1:0] low_upper;
  part_t [  AXES-1:0][COLS_PER_STEP-1:0] low_lower;
  part_t [  AXES-1:0][COLS_PER_STEP-1:0] high_top_q;
  part_t [  AXES-1:0][COLS_PER_STEP-1:0] high_upper_q;
  part_t [  AXES-1:0][COLS_PER_STEP-1:0] high_lower_q;
  part_t [  AXES-1:0][COLS_PER_STEP-1:0] low_upper_q;
  part_t [  AXES-1:0][COLS_PER_STEP-1:0] low_lower_q;
  logic  [PAIR_W-1:0]                    column_pair_q;

  for (genvar axis = 0; axis < AXES; axis++) begin : g_axis
    for (genvar m = 0; m < COLS_PER_STEP; m++) begin : g_column
      logic signed [SLICE_W:0] high_upper_bits;
      logic signed [SLICE_W:0] high_lower_bits;
      logic signed [SLICE_W:0] low_upper_bits;
      logic signed [SLICE_W:0] low_lower_bits;

      assign high_upper_bits = {1'b0, column_q[m][LOW_W+2*SLICE_W-1:LOW_W+SLICE_W]};
      assign high_lower_bits = {1'b0, column_q[m][LOW_W+SLICE_W-1:LOW_W]};
      assign low_upper_bits = {1'b0, column_q[m][2*SLICE_W-1:SLICE_W]};
      assign low_lower_bits = {1'b0, column_q[m][SLICE_W-1:0]};

      assign coef_wide[axis][m] = PART_W'($signed(coef_q[axis][m]));
      assign high_top[axis][m]   = column_q[m][CAL_COLSUM_W-1] ? coef_wide[axis][m] <<< (HIGH_W - 1) :
          '0;
      assign high_upper[axis][m] = high_upper_bits * $signed(coef_q[axis][m]);
      assign high_lower[axis][m] = high_lower_bits * $signed(coef_q[axis][m]);
      assign low_upper[axis][m] = low_upper_bits * $signed(coef_q[axis][m]);
      assign low_lower[axis][m] = low_lower_bits * $signed(coef_q[axis][m]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid_q <= 1'b0;
      product_first_q <= 1'b0;
      product_last_q  <= 1'b0;
    end else begin
      product_valid_q <= operand_valid_q;
      product_first_q <= operand_first_q;
      product_last_q  <= operand_last_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_top_q    <= '0;
      high_upper_q  <= '0;
      high_lower_q  <= '0;
      low_upper_q   <= '0;
      low_lower_q   <= '0;
      column_pair_q <= '0;
    end else if (operand_valid_q) begin
      high_top_q    <= high_top;
      high_upper_q  <= high_upper;
      high_lower_q  <= high_lower;
      low_upper_q   <= low_upper;
      low_lower_q   <= low_lower;
      column_pair_q <= PAIR_W'(column_q[0]) + PAIR_W'(column_q[1]);
    end
  end

  // ==========================================================================
  // Part sum stage
  // ==========================================================================
  // The slices of each part are added in a stage of their own, so that the
  // accumulators take one operand per cycle. Each part product fits in
  // PART_W bits.
  logic                                  part_valid_q;
  logic                                  part_first_q;
  logic                                  part_last_q;
  part_t [  AXES-1:0][COLS_PER_STEP-1:0] high_part_q;
  part_t [  AXES-1:0][COLS_PER_STEP-1:0] low_part_q;
  logic  [PAIR_W-1:0]                    part_pair_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_valid_q <= 1'b0;
      part_first_q <= 1'b0;
      part_last_q  <= 1'b0;
    end else begin
      part_valid_q <= product_valid_q;
      part_first_q <= product_first_q;
      part_last_q  <= product_last_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_part_q <= '0;
      low_part_q  <= '0;
      part_pair_q <= '0;
    end else if (product_valid_q) begin
      for (int axis = 0; axis < AXES; axis++) begin
        for (int m = 0; m < COLS_PER_STEP; m++) begin
          high_part_q[axis][m] <= high_top_q[axis][m] + (high_upper_q[axis][m] <<< SLICE_W) +
              high_lower_q[axis][m];
          low_part_q[axis][m] <= (low_upper_q[axis][m] <<< SLICE_W) + low_lower_q[axis][m];
        end
      end
      part_pair_q <= column_pair_q;
    end
  end

  // ==========================================================================
  // Column accumulate stage
  // ==========================================================================
  part_acc_t [    AXES-1:0][COLS_PER_STEP-1:0] high_acc_q;
  part_acc_t [    AXES-1:0][COLS_PER_STEP-1:0] low_acc_q;
  logic      [ET_ACC_W-1:0]                    et_acc_q;
  logic                                        column_done_q;

  for (genvar axis = 0; axis < AXES; axis++) begin : g_acc_axis
    for (genvar m = 0; m < COLS_PER_STEP; m++) begin : g_acc_column
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          high_acc_q[axis][m] <= '0;
          low_acc_q[axis][m]  <= '0;
        end else if (part_valid_q) begin
          high_acc_q[axis][m] <= (part_first_q ? '0 : high_acc_q[axis][m]) +
              PART_ACC_W'(high_part_q[axis][m]);
          low_acc_q[axis][m] <= (part_first_q ? '0 : low_acc_q[axis][m]) +
              PART_ACC_W'(low_part_q[axis][m]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      et_acc_q <= '0;
    end else if (part_valid_q) begin
      et_acc_q <= (part_first_q ? '0 : et_acc_q) + ET_ACC_W'(part_pair_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_done_q <= 1'b0;
    end else begin
      column_done_q <= part_valid_q && part_last_q;
    end
  end

  // ==========================================================================
  // Column totals
  // ==========================================================================
  total_t [    AXES-1:0] high_total_q;
  total_t [    AXES-1:0] low_total_q;
  logic   [ET_ACC_W-1:0] et_total_q;
  logic                  total_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_valid_q <= 1'b0;
    end else begin
      total_valid_q <= column_done_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_total_q <= '0;
      low_total_q  <= '0;
      et_total_q   <= '0;
    end else if (column_done_q) begin
      for (int axis = 0; axis < AXES; axis++) begin
        high_total_q[axis] <= TOTAL_W'(high_acc_q[axis][0]) + TOTAL_W'(high_acc_q[axis][1]);
        low_total_q[axis]  <= TOTAL_W'(low_acc_q[axis][0]) + TOTAL_W'(low_acc_q[axis][1]);
      end
      et_total_q <= et_acc_q;
    end
  end

  // ==========================================================================
  // Column results
  // ==========================================================================
  // The arithmetic shift right of the exact sum is the floor of the quotient.
  miss_acc_t   [     AXES-1:0]                   exact;
  logic signed [     AXES-1:0][MISS_FLOOR_W-1:0] floor_sum;
  logic        [     AXES-1:0]                   above;
  logic        [     AXES-1:0]                   below;
  logic        [     AXES-1:0][   CAL_SUM_W-1:0] clipped;
  logic                                          et_high;
  logic                                          column_ready_q;
  logic        [CAL_SUM_W-1:0]                   et_q;
  logic        [CAL_SUM_W-1:0]                   ex_q;
  logic        [CAL_SUM_W-1:0]                   ey_q;
  logic                                          column_ovf_q;

  for (genvar axis = 0; axis < AXES; axis++) begin : g_result
    miss_acc_t high_wide;
    miss_acc_t low_wide;

    assign high_wide = {high_total_q[axis], LOW_W'(0)};
    assign low_wide = MISS_ACC_W'(low_total_q[axis]);
    assign exact[axis] = high_wide + low_wide;
    assign floor_sum[axis] = exact[axis][MISS_ACC_W-1:CAL_COEF_SHIFT];
    assign above[axis] = !floor_sum[axis][MISS_FLOOR_W-1] &&
        (floor_sum[axis][MISS_FLOOR_W-2:CAL_SUM_W-1] != '0);
    assign below[axis] = floor_sum[axis][MISS_FLOOR_W-1] &&
        (floor_sum[axis][MISS_FLOOR_W-2:CAL_SUM_W-1] != '1);
    assign clipped[axis] = above[axis] ? MISS_MAX : below[axis] ? MISS_MIN :
                                                                  floor_sum[axis][CAL_SUM_W-1:0];
  end

  assign et_high = (et_total_q[ET_ACC_W-1:CAL_SUM_W] != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      et_q         <= '0;
      ex_q         <= '0;
      ey_q         <= '0;
      column_ovf_q <= 1'b0;
    end else if (total_valid_q) begin
      et_q         <= et_high ? SUM_MAX : et_total_q[CAL_SUM_W-1:0];
      ex_q         <= clipped[AXIS_X];
      ey_q         <= clipped[AXIS_Y];
      column_ovf_q <= et_high || (above != '0) || (below != '0);
    end
  end

  // ==========================================================================
  // HT terms
  // ==========================================================================
  logic [      CAL_HT_THR_W-1:0]                   ht_thr;
  logic                                            term_valid_q;
  logic                                            term_first_q;
  logic                                            term_last_q;
  logic [CAL_JETS_PER_PHASE-1:0][CAL_JET_ET_W-1:0] term;
  logic [CAL_JETS_PER_PHASE-1:0][CAL_JET_ET_W-1:0] term_q;

  assign ht_thr = regs_cfg[jet_step.bank].ht_thr;

  for (genvar k = 0; k < CAL_JETS_PER_PHASE; k++) begin : g_term
    assign term[k] = (jet_cand[k].valid && jet_cand[k].et >= ht_thr) ? jet_cand[k].et : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid_q <= 1'b0;
      term_first_q <= 1'b0;
      term_last_q  <= 1'b0;
    end else begin
      term_valid_q <= jet_step.valid;
      term_first_q <= jet_step.valid && (jet_step.phase == '0);
      term_last_q  <= jet_step.valid && (jet_step.phase == LAST_PHASE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_q <= '0;
    end else if (jet_step.valid) begin
      term_q <= term;
    end
  end

  // ==========================================================================
  // HT half sums
  // ==========================================================================
  logic [  HALF_W-1:0] half_low_q;
  logic [  HALF_W-1:0] half_high_q;
  logic                half_valid_q;
  logic                half_first_q;
  logic                half_last_q;
  logic [HT_ACC_W-1:0] ht_acc_q;
  logic                ht_acc_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid_q <= 1'b0;
      half_first_q <= 1'b0;
      half_last_q  <= 1'b0;
    end else begin
      half_valid_q <= term_valid_q;
      half_first_q <= term_first_q;
      half_last_q  <= term_last_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_low_q  <= '0;
      half_high_q <= '0;
    end else if (term_valid_q) begin
      half_low_q <= HALF_W'(term_q[0]) + HALF_W'(term_q[1]) + HALF_W'(term_q[2]) +
          HALF_W'(term_q[3]);
      half_high_q <= HALF_W'(term_q[4]) + HALF_W'(term_q[5]) + HALF_W'(term_q[6]) +
          HALF_W'(term_q[7]);
    end
  end

  // ==========================================================================
  // HT phase sum and accumulate
  // ==========================================================================
  logic [PHASE_SUM_W-1:0] phase_sum_q;
  logic                   phase_valid_q;
  logic                   phase_first_q;
  logic                   phase_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_valid_q <= 1'b0;
      phase_first_q <= 1'b0;
      phase_last_q  <= 1'b0;
    end else begin
      phase_valid_q <= half_valid_q;
      phase_first_q <= half_first_q;
      phase_last_q  <= half_last_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_sum_q <= '0;
    end else if (half_valid_q) begin
      phase_sum_q <= PHASE_SUM_W'(half_low_q) + PHASE_SUM_W'(half_high_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ht_acc_q <= '0;
    end else if (phase_valid_q) begin
      ht_acc_q <= (phase_first_q ? '0 : ht_acc_q) + HT_ACC_W'(phase_sum_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ht_acc_done_q <= 1'b0;
    end else begin
      ht_acc_done_q <= phase_valid_q && phase_last_q;
    end
  end

  // ==========================================================================
  // HT result
  // ==========================================================================
  logic                 ht_high;
  logic                 ht_ready_q;
  logic [CAL_SUM_W-1:0] ht_q;
  logic                 ht_ovf_q;

  assign ht_high = (ht_acc_q[HT_ACC_W-1:CAL_SUM_W] != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ht_q     <= '0;
      ht_ovf_q <= 1'b0;
    end else if (ht_acc_done_q) begin
      ht_q     <= ht_high ? SUM_MAX : ht_acc_q[CAL_SUM_W-1:0];
      ht_ovf_q <= ht_high;
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================
  // The column and HT parts of one crossing finish in either order, and each
  // waits in its result register for the other.
  logic emit;

  assign emit = column_ready_q && ht_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_ready_q <= 1'b0;
      ht_ready_q     <= 1'b0;
    end else begin
      column_ready_q <= total_valid_q || (column_ready_q && !emit);
      ht_ready_q     <= ht_acc_done_q || (ht_ready_q && !emit);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sums_valid <= 1'b0;
    end else begin
      sums_valid <= emit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sums <= '0;
    end else if (emit) begin
      sums <= '{ovf: column_ovf_q || ht_ovf_q, ey: ey_q, ex: ex_q, ht: ht_q, et: et_q};
    end
  end

endmodule
