// ============================================================================
// vmt_cal_align_formal.sv
// Release rule proof of the alignment supervisor
// ============================================================================

module vmt_cal_align_formal
  import vmt_cal_pkg::*;
#(
    parameter  bit          LANES_OFF = 1'b0,
    localparam int unsigned NUM_BANKS = 2,
    localparam int unsigned GAP_W     = CAL_LAT_W + 1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic           [CAL_LANES-1:0] lane_valid,
    input cal_lane_word_t [CAL_LANES-1:0] lane_data,
    input logic           [ CAL_TS_W-1:0] stamp,
    input logic                           regs_align_enable,
    input logic           [CAL_LANES-1:0] regs_align_lane_en,
    input cal_cfg_t       [NUM_BANKS-1:0] regs_align_cfg,
    input logic                           regs_align_active_bank,
    input logic                           regs_align_commit_ready
);

  localparam logic [GAP_W-1:0] GAP_STEP = GAP_W'(CAL_FRAME_GAP - 1);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  // The lane words and the injection fetch have no part in the rule, so their
  // outputs are left open and their storage drops out of the model.
  logic             align_xing_valid;
  cal_xing_t        align_xing;
  cal_align_event_t align_regs_event;

  /* verilator lint_off PINCONNECTEMPTY */
  vmt_cal_align u_align (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .lane_valid             (lane_valid),
      .lane_data              (lane_data),
      .stamp                  (stamp),
      .regs_align_enable      (regs_align_enable),
      .regs_align_lane_en     (regs_align_lane_en),
      .regs_align_cfg         (regs_align_cfg),
      .regs_align_active_bank (regs_align_active_bank),
      .regs_align_commit_ready(regs_align_commit_ready),
      .align_xing_valid       (align_xing_valid),
      .align_xing             (align_xing),
      .align_lanes            (),
      .align_spy_fetch_valid  (),
      .align_spy_fetch_row    (),
      .align_regs_status      (),
      .align_regs_event       (align_regs_event)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The proof needs one reset cycle at the start, which only an initial value
  // can give. Every other input is free in every cycle, so both banks, the
  // commit, ENABLE, the lane enables and the lane words take any sequence,
  // a superset of what the register file and the links can give.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // The reachability run disables every lane to stay short. The proof keeps
  // them free.
  always_comb begin
    assume (rst_n == started);
    assume (!LANES_OFF || regs_align_lane_en == '0);
  end

  // ==========================================================================
  // Release spacing
  // ==========================================================================
  // gap_q is the smallest latency that puts a release six cycles past the
  // last kept one. It counts down in real cycles and rests at zero, so it has
  // no modulo stamp and no lower bound of its own.
  logic                 pop_bank;
  logic [CAL_LAT_W-1:0] pop_latency;
  logic [    GAP_W-1:0] gap_q;
  logic                 spaced;

  assign pop_bank    = regs_align_commit_ready ? !regs_align_active_bank : regs_align_active_bank;
  assign pop_latency = regs_align_cfg[pop_bank].latency;
  assign spaced      = (GAP_W'(pop_latency) >= gap_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
    end else if (align_xing_valid) begin
      gap_q <= GAP_W'(pop_latency) + GAP_STEP;
    end else if (gap_q != '0) begin
      gap_q <= gap_q - GAP_W'(1);
    end
  end

  ast_release_spaced :
  assert property (@(posedge clk) !rst_n || !align_xing_valid || spaced);

  // The unit's floor follows gap_q and rests at six, so that the proof closes
  // by induction.
  localparam logic [GAP_W-1:0] GAP_REST = GAP_W'(CAL_FRAME_GAP);

  ast_floor :
  assert property (@(posedge clk) !rst_n ||
      u_align.floor_q == ((gap_q > GAP_REST) ? gap_q : GAP_REST));

  // ==========================================================================
  // Reachability
  // ==========================================================================
  logic kept_q;
  logic inject_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_q   <= 1'b0;
      inject_q <= 1'b0;
    end else if (align_xing_valid) begin
      kept_q   <= 1'b1;
      inject_q <= align_xing.injected;
    end
  end

  // a kept pop at the closest legal spacing
  cov_tight :
  cover property (@(posedge clk) rst_n && align_xing_valid && kept_q && gap_q != '0 &&
      GAP_W'(pop_latency) == gap_q);

  cov_discard :
  cover property (@(posedge clk) rst_n && align_regs_event.discard && kept_q);

  cov_commit_kept :
  cover property (@(posedge clk) rst_n && align_xing_valid && align_regs_event.commit && kept_q);

  cov_inject_switch :
  cover property (@(posedge clk) rst_n && align_xing_valid && kept_q &&
      align_xing.injected != inject_q);

endmodule
