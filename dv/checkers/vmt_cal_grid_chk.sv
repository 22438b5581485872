// ============================================================================
// vmt_cal_grid_chk.sv
// Load, window and column sum assertions of the tower grid
// ============================================================================

module vmt_cal_grid_chk
  import vmt_cal_pkg::*;
#(
    parameter int unsigned COLSUM_AGE = 9  // cycles from the load cycle to the pulse
) (
    input logic clk,
    // The assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Only the towers, the bank and the injected bit are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                            align_grid_valid,
    input cal_xing_t                       align_grid_xing,
    input cal_lane_word_t [ CAL_LANES-1:0] align_grid_lanes,
    input cal_lane_word_t [ CAL_LANES-1:0] spy_grid_lanes,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [ CAL_LANES-1:0] regs_grid_lane_en,
    input logic           [CAL_TOWERS-1:0] regs_grid_tower_mask,

    input cal_step_t                                         grid_step,
    input cal_window_t                                       grid_window,
    input logic                                              grid_colsum_valid,
    input logic                                              grid_colsum_bank,
    input logic        [CAL_CORE_SIZE-1:0][CAL_COLSUM_W-1:0] grid_colsum,
    input logic                                              grid_core_sat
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

  localparam int unsigned AGE_W = 4;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // ==========================================================================
  // Reference grid
  // ==========================================================================
  cal_tower_t [CAL_ROWS-1:0][CAL_COLS-1:0] model_tower;
  cal_tower_t [CAL_ROWS-1:0][CAL_COLS-1:0] load_tower;
  cal_cell_t  [CAL_ROWS-1:0][CAL_COLS-1:0] model_cell;
  logic                                    model_bank;
  logic       [   AGE_W-1:0]               age;

  always_comb begin
    for (int lane = 0; lane < CAL_LANES; lane++) begin
      for (int k = 0; k < CAL_LANE_TOWERS; k++) begin
        int i;
        int j;
        i = CAL_PATCH * (lane / CAL_PATCHES) + k / CAL_PATCH;
        j = CAL_PATCH * (lane % CAL_PATCHES) + k % CAL_PATCH;
        if (!regs_grid_lane_en[lane] || regs_grid_tower_mask[CAL_COLS*i+j]) begin
          load_tower[i][j] = '0;
        end else if (align_grid_xing.injected) begin
          load_tower[i][j] = spy_grid_lanes[lane].towers[k];
        end else begin
          load_tower[i][j] = align_grid_lanes[lane].towers[k];
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < CAL_ROWS; i++) begin
      for (int j = 0; j < CAL_COLS; j++) begin
        model_cell[i][j].tower = model_tower[i][j];
        model_cell[i][j].tsum = CAL_TSUM_W'(model_tower[i][j].ecal) +
            CAL_TSUM_W'(model_tower[i][j].hcal);
        model_cell[i][j].sat = &model_tower[i][j].ecal || &model_tower[i][j].hcal;
      end
    end
  end

  // The reference towers are read only after a load, so they need no reset.
  always_ff @(posedge clk) begin
    if (align_grid_valid) begin
      model_tower <= load_tower;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_bank <= 1'b0;
      age        <= AGE_MAX;
    end else if (align_grid_valid) begin
      model_bank <= align_grid_xing.bank;
      age        <= AGE_W'(1);
    end else if (age != AGE_MAX) begin
      age <= age + AGE_W'(1);
    end
  end

  // ==========================================================================
  // Loads and steps
  // ==========================================================================
  logic                   step_due;
  logic [CAL_PHASE_W-1:0] step_phase;

  assign step_due   = (age >= AGE_W'(1)) && (age <= AGE_W'(CAL_PHASES));
  assign step_phase = CAL_PHASE_W'(age - AGE_W'(1));

  ast_load_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      align_grid_valid |-> age >= AGE_W'(CAL_XING_CYCLES))
  else $error("grid load %0d cycles after the previous one", age);

  ast_step_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) grid_step.valid == step_due)
  else $error("grid_step.valid %0d at age %0d", grid_step.valid, age);

  ast_step_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      step_due |-> grid_step.phase == step_phase && grid_step.bank == model_bank)
  else $error("grid_step phase %0d bank %0d at age %0d", grid_step.phase, grid_step.bank, age);

  for (genvar w = 0; w < CAL_WINDOW_ROWS; w++) begin : g_window
    ast_window_row :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        step_due |-> grid_window[w] == model_cell[CAL_ROWS_PER_PHASE*step_phase+w])
    else $error("window row %0d differs from grid row %0d", w, CAL_ROWS_PER_PHASE * step_phase + w);
  end

  // ==========================================================================
  // Column sums
  // ==========================================================================
  logic [CAL_CORE_SIZE-1:0][CAL_COLSUM_W-1:0] model_colsum;
  logic                                       model_core_sat;

  always_comb begin
    model_colsum   = '0;
    model_core_sat = 1'b0;
    for (int k = 0; k < CAL_CORE_SIZE; k++) begin
      for (int i = CAL_CORE_FIRST; i <= CAL_CORE_LAST; i++) begin
        model_colsum[k] = model_colsum[k] + CAL_COLSUM_W'(model_cell[i][CAL_CORE_FIRST+k].tsum);
        model_core_sat  = model_core_sat || model_cell[i][CAL_CORE_FIRST+k].sat;
      end
    end
  end

  ast_colsum_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_colsum_valid == (age == AGE_W'(COLSUM_AGE)))
  else $error("grid_colsum_valid %0d at age %0d", grid_colsum_valid, age);

  ast_colsum_value :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_colsum_valid |-> grid_colsum == model_colsum && grid_colsum_bank == model_bank &&
          grid_core_sat == model_core_sat)
  else $error("column sums, bank or core saturation differ from the loaded grid");

  ast_colsum_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !grid_colsum_valid |-> $stable(
      grid_colsum
  ) && $stable(
      grid_colsum_bank
  ) && $stable(
      grid_core_sat
  ))
  else $error("column sum outputs changed between pulses");

endmodule
