// ============================================================================
// vmt_cal_grid.sv
// Tower grid, moving window and core column sums
// ============================================================================

module vmt_cal_grid
  import vmt_cal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // crossing load
    input logic                           align_grid_valid,
    // Only the bank and the injected bit of the crossing are used here, and
    // the sync flags of the lane words are checked by the alignment unit.
    /* verilator lint_off UNUSEDSIGNAL */
    input cal_xing_t                      align_grid_xing,
    input cal_lane_word_t [CAL_LANES-1:0] align_grid_lanes,
    input cal_lane_word_t [CAL_LANES-1:0] spy_grid_lanes,
    /* verilator lint_on UNUSEDSIGNAL */

    // static masks
    input logic [ CAL_LANES-1:0] regs_grid_lane_en,
    input logic [CAL_TOWERS-1:0] regs_grid_tower_mask,

    // window
    output cal_step_t   grid_step,
    output cal_window_t grid_window,

    // core column sums
    output logic                                       grid_colsum_valid,
    output logic                                       grid_colsum_bank,
    output logic [CAL_CORE_SIZE-1:0][CAL_COLSUM_W-1:0] grid_colsum,
    output logic                                       grid_core_sat
);

  localparam logic [CAL_PHASE_W-1:0] LAST_PHASE = CAL_PHASE_W'(CAL_PHASES - 1);
  localparam int unsigned CORE_ROW = CAL_CORE_FIRST;  // window row of the rows summed
  localparam int unsigned PAIR_W = CAL_TSUM_W + 1;

  typedef cal_cell_t [CAL_ROWS-1:0][CAL_COLS-1:0] grid_t;

  // ==========================================================================
  // Load
  // ==========================================================================
  // Both sources are summed before the injected select, because that select
  // reaches every grid bit late in the pop cycle and must not wait for an adder.
  function automatic cal_cell_t cell_of(input cal_tower_t tower);
    cal_cell_t formed;
    formed.tower = tower;
    formed.tsum  = CAL_TSUM_W'(tower.ecal) + CAL_TSUM_W'(tower.hcal);
    formed.sat   = (tower.ecal == CAL_ENERGY_SAT) || (tower.hcal == CAL_ENERGY_SAT);
    return formed;
  endfunction

  grid_t load_cells;

  for (genvar i = 0; i < CAL_ROWS; i++) begin : g_load_row
    for (genvar j = 0; j < CAL_COLS; j++) begin : g_load_col
      localparam int unsigned LANE = (i / CAL_PATCH) * CAL_PATCHES + j / CAL_PATCH;
      localparam int unsigned SLOT = (i % CAL_PATCH) * CAL_PATCH + j % CAL_PATCH;

      cal_cell_t link_cell;
      cal_cell_t spy_cell;
      logic      tower_on;

      assign link_cell = cell_of(align_grid_lanes[LANE].towers[SLOT]);
      assign spy_cell = cell_of(spy_grid_lanes[LANE].towers[SLOT]);
      assign tower_on = regs_grid_lane_en[LANE] && !regs_grid_tower_mask[i*CAL_COLS+j];
      assign load_cells[i][j] = !tower_on ? '0 : align_grid_xing.injected ? spy_cell : link_cell;
    end
  end

  // ==========================================================================
  // Phase counter
  // ==========================================================================
  cal_step_t step_q;
  logic      shift;
  logic      last_phase;

  assign last_phase = step_q.valid && (step_q.phase == LAST_PHASE);
  assign shift      = step_q.valid && (step_q.phase != LAST_PHASE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (align_grid_valid) begin
      step_q <= '{valid: 1'b1, phase: '0, bank: align_grid_xing.bank};
    end else if (step_q.valid) begin
      step_q.valid <= !last_phase;
      step_q.phase <= step_q.phase + CAL_PHASE_W'(1);
    end
  end

  assign grid_step = step_q;

  // ==========================================================================
  // Grid rows
  // ==========================================================================
  // The rows shift up by two per phase, so window row w always holds grid
  // row 2p + w. They carry no reset because they are read only while
  // grid_step.valid is high, which follows a load.
  //
  // The rows load in every cycle without a shift, not only on a pop, which
  // keeps the late pop decision off the select of all grid flops. Pops are at
  // least ten cycles apart, so a pop never falls in a shift cycle.
  grid_t rows_q;

  always_ff @(posedge clk) begin
    if (!shift) begin
      rows_q <= load_cells;
    end else begin
      rows_q[CAL_ROWS-CAL_ROWS_PER_PHASE-1:0] <= rows_q[CAL_ROWS-1:CAL_ROWS_PER_PHASE];
    end
  end

  assign grid_window = rows_q[CAL_WINDOW_ROWS-1:0];

  // ==========================================================================
  // Column sums
  // ==========================================================================
  logic [CAL_CORE_SIZE-1:0][      PAIR_W-1:0] pair_sum;
  logic [CAL_CORE_SIZE-1:0][CAL_COLSUM_W-1:0] colsum_next;
  logic [CAL_CORE_SIZE-1:0][CAL_COLSUM_W-1:0] colsum_acc_q;
  logic [CAL_CORE_SIZE-1:0]                   pair_sat;
  logic                                       core_sat_next;
  logic                                       core_sat_acc_q;

  for (genvar k = 0; k < CAL_CORE_SIZE; k++) begin : g_colsum
    localparam int unsigned COL = CAL_CORE_FIRST + k;

    assign pair_sum[k] = PAIR_W'(rows_q[CORE_ROW][COL].tsum) +
        PAIR_W'(rows_q[CORE_ROW+1][COL].tsum);
    assign pair_sat[k] = rows_q[CORE_ROW][COL].sat || rows_q[CORE_ROW+1][COL].sat;
    assign colsum_next[k] = ((step_q.phase == '0) ? '0 : colsum_acc_q[k]) +
        CAL_COLSUM_W'(pair_sum[k]);
  end

  assign core_sat_next = ((step_q.phase != '0) && core_sat_acc_q) || (|pair_sat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      colsum_acc_q   <= '0;
      core_sat_acc_q <= 1'b0;
    end else if (step_q.valid) begin
      colsum_acc_q   <= colsum_next;
      core_sat_acc_q <= core_sat_next;
    end
  end

  // holding copy for the sums unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_colsum      <= '0;
      grid_colsum_bank <= 1'b0;
      grid_core_sat    <= 1'b0;
    end else if (last_phase) begin
      grid_colsum      <= colsum_next;
      grid_colsum_bank <= step_q.bank;
      grid_core_sat    <= core_sat_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_colsum_valid <= 1'b0;
    end else begin
      grid_colsum_valid <= last_phase;
    end
  end

endmodule
