// ============================================================================
// vmt_cal_align_chk.sv
// Calorimeter alignment supervisor assertions
// ============================================================================

module vmt_cal_align_chk
  import vmt_cal_pkg::*;
#(
    localparam int unsigned FIFO_COUNT_W = $clog2(CAL_FIFO_DEPTH) + 1,
    localparam int unsigned STATE_W      = 3,
    localparam int unsigned SINCE_W      = $clog2(CAL_XING_CYCLES + 1),
    localparam int unsigned WAIT_W       = $clog2(CAL_START_WAIT),
    localparam int unsigned FLOOR_W      = CAL_LAT_W + 1
) (
    input logic clk,
    // The assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // inputs of the unit
    input logic                     regs_align_enable,
    input logic     [CAL_LANES-1:0] regs_align_lane_en,
    /* verilator lint_off UNUSEDSIGNAL */
    // the finder thresholds and sum coefficients have no rule here
    input cal_cfg_t [          1:0] regs_align_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     regs_align_active_bank,
    input logic                     regs_align_commit_ready,
    input logic     [ CAL_TS_W-1:0] stamp,

    // lane FIFOs
    input logic           [CAL_LANES-1:0] fifo_write,
    input logic           [CAL_LANES-1:0] fifo_pop,
    input logic           [CAL_LANES-1:0] fifo_flush,
    input logic           [CAL_LANES-1:0] fifo_full,
    input logic           [CAL_LANES-1:0] fifo_empty,
    input logic           [CAL_LANES-1:0] fifo_overflow,
    input cal_lane_word_t [CAL_LANES-1:0] fifo_head,
    input logic           [CAL_LANES-1:0] overflow_q,
    input logic           [CAL_LANES-1:0] head_marker,
    input logic                           all_marker,

    // sequencer
    input logic [STATE_W-1:0] state_q,
    input logic [SINCE_W-1:0] since_q,
    input logic [ WAIT_W-1:0] wait_q,
    input logic [FLOOR_W-1:0] floor_q,
    input logic               hunting,
    input logic               in_wait,
    input logic               in_read,
    input logic               in_inject,
    input logic               link_pop,
    input logic               inject_pop,
    input logic               xing_pop,
    input logic               keep,
    input logic               sync_error,

    // outputs
    input logic                                 align_xing_valid,
    input cal_xing_t                            align_xing,
    input logic                                 align_spy_fetch_valid,
    input logic              [CAL_IN_ROW_W-1:0] align_spy_fetch_row,
    input cal_align_status_t                    align_regs_status,
    input cal_align_event_t                     align_regs_event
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

  localparam logic [STATE_W-1:0] STATE_LAST = STATE_W'(4);
  localparam logic [FLOOR_W-1:0] FLOOR_MIN = FLOOR_W'(CAL_FRAME_GAP);
  localparam logic [FLOOR_W-1:0] FLOOR_MAX = FLOOR_W'(CAL_LAT_MAX + CAL_FRAME_GAP - 1);

  // ==========================================================================
  // Lane FIFOs
  // ==========================================================================
  // The fill of each lane is counted from the FIFO controls, and the empty
  // and full flags are checked against that count rather than the FIFO's.
  logic [CAL_LANES-1:0][FIFO_COUNT_W-1:0] fill_q;
  logic [CAL_LANES-1:0][FIFO_COUNT_W-1:0] fill_next;

  always_comb begin
    for (int lane = 0; lane < CAL_LANES; lane++) begin
      if (fifo_flush[lane]) begin
        fill_next[lane] = '0;
      end else begin
        fill_next[lane] = fill_q[lane] + FIFO_COUNT_W'(fifo_write[lane] && !fifo_overflow[lane]) -
            FIFO_COUNT_W'(fifo_pop[lane]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else begin
      fill_q <= fill_next;
    end
  end

  for (genvar lane = 0; lane < CAL_LANES; lane++) begin : g_lane
    a_fifo_fill_max :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        fill_q[lane] <= FIFO_COUNT_W'(CAL_FIFO_DEPTH));

    a_fifo_full_write_flagged :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (fifo_write[lane] && fifo_full[lane] && !fifo_pop[lane]) |->
        fifo_overflow[lane] ##1 (overflow_q[lane] && fifo_full[lane]));

    a_fifo_overflow_cause :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        fifo_overflow[lane] |-> (fifo_write[lane] && fifo_full[lane] && !fifo_pop[lane]));

    a_fifo_pop_not_empty :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fifo_pop[lane] |-> !fifo_empty[lane]);

    a_fifo_flush_quiet :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        fifo_flush[lane] |-> (!fifo_write[lane] && !fifo_pop[lane]));

    a_fifo_flush_empties :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fifo_flush[lane] |=> fifo_empty[lane]);

    a_fifo_disabled_flushed :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !regs_align_lane_en[lane] |-> fifo_flush[lane]);

    a_fifo_empty_fill :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        fifo_empty[lane] == (fill_q[lane] == '0));

    a_fifo_full_fill :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        fifo_full[lane] == (fill_q[lane] == FIFO_COUNT_W'(CAL_FIFO_DEPTH)));

    a_fifo_empty_head_zero :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (fifo_empty[lane] && $past(
        fifo_empty[lane]
    )) |-> (fifo_head[lane] == '0));

    // a hunting lane keeps its marker unless a word would be lost
    a_marker_kept :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (hunting && head_marker[lane] && !(fifo_full[lane] && fifo_write[lane] && !all_marker)) |->
        !fifo_pop[lane]);

    a_marker_given_up :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (hunting && head_marker[lane] && fifo_full[lane] && fifo_write[lane] && !all_marker) |->
        (fifo_pop[lane] && !fifo_overflow[lane]));

    a_hunt_pops_other_heads :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (hunting && regs_align_lane_en[lane] && !fifo_empty[lane] && !head_marker[lane]) |->
        fifo_pop[lane]);

    a_hunt_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (hunting && !all_marker) |-> !fifo_overflow[lane]);
  end

  a_all_marker :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      all_marker == (&(head_marker | ~regs_align_lane_en)));

  // ==========================================================================
  // Sequencer bounds
  // ==========================================================================
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) state_q <= STATE_LAST);

  a_since_max :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) since_q <= SINCE_W'(CAL_XING_CYCLES));

  a_wait_max :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) wait_q <= WAIT_W'(CAL_START_WAIT - 1));

  a_floor_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (floor_q >= FLOOR_MIN) && (floor_q <= FLOOR_MAX));

  a_status_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot(
      {
        align_regs_status.idle,
        align_regs_status.hunting,
        align_regs_status.reading,
        align_regs_status.injecting
      }
  ));

  a_status_disabled_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $stable(
      regs_align_lane_en
  ) |-> ((align_regs_status.lane_not_ready & ~regs_align_lane_en) == '0));

  // NOT_READY follows the FIFOs of the same cycle, as a register read sees it.
  a_status_empty_now :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (regs_align_lane_en & fifo_empty & ~align_regs_status.lane_not_ready) == '0);


  // ==========================================================================
  // Pop cadence
  // ==========================================================================
  logic pop_bank;

  assign pop_bank = regs_align_commit_ready ? !regs_align_active_bank : regs_align_active_bank;

  a_pop_enabled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) xing_pop |-> regs_align_enable);

  a_pop_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      xing_pop |=> !xing_pop [* CAL_XING_CYCLES - 1]);

  a_pop_cadence :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (xing_pop ##1 ((in_read || in_inject) [* CAL_XING_CYCLES])) |->
      (xing_pop || !regs_align_enable));

  a_restart_after_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (link_pop && in_wait) |-> $past(
      in_wait, CAL_START_WAIT - 2
  ));

  a_restart_on_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ((hunting && all_marker) ##1 (in_wait && regs_align_enable) [* CAL_START_WAIT - 1]) |->
      (link_pop || (since_q != SINCE_W'(CAL_XING_CYCLES)) ||
       (regs_align_cfg[regs_align_active_bank].opmode == CAL_OP_INJECT)));

  // a restart pop in error keeps no marker and hunts again
  a_restart_error_pops_all :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (link_pop && in_wait && sync_error) |-> (fifo_pop == (regs_align_lane_en & ~fifo_empty)));

  a_restart_error_hunts :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (link_pop && in_wait && sync_error && (regs_align_cfg[pop_bank].opmode != CAL_OP_INJECT)) |=>
      (hunting || !regs_align_enable ||
       (regs_align_cfg[regs_align_active_bank].opmode == CAL_OP_INJECT)));

  a_inject_pop_clean :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      inject_pop |-> (!sync_error && (fifo_pop == '0)));

  // ==========================================================================
  // Broadcast and events
  // ==========================================================================
  a_valid_is_kept_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) align_xing_valid == (xing_pop && keep));

  a_discard_event :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      align_regs_event.discard == (xing_pop && !keep));

  a_commit_event :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      align_regs_event.commit == (xing_pop && regs_align_commit_ready));

  a_lane_err_enabled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sync_error |=> ((align_regs_status.lane_err & ~regs_align_lane_en) == '0));

  a_recovery_event :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      align_regs_event.recovery |-> (link_pop && sync_error));

  a_bank :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      align_xing_valid |-> (align_xing.bank == pop_bank));

  a_release_ts :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      align_xing_valid |->
      (align_xing.release_ts == stamp + CAL_TS_W'(regs_align_cfg[pop_bank].latency)));

  logic [CAL_LANES-1:0] core_lanes;

  always_comb begin
    core_lanes = '0;
    for (int row = 1; row < CAL_PATCHES - 1; row++) begin
      for (int col = 1; col < CAL_PATCHES - 1; col++) begin
        core_lanes[row*CAL_PATCHES+col] = 1'b1;
      end
    end
  end

  a_lane_off :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      align_xing_valid |-> (align_xing.lane_off == |(core_lanes & ~regs_align_lane_en)));

  a_injected_no_sync :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (align_xing_valid && align_xing.injected) |-> (!align_xing.sync && !align_xing.record));

  // ==========================================================================
  // Release rule and identifiers
  // ==========================================================================
  // The checker keeps its own cycle count, so the rule is checked without
  // the modulo stamp or the unit's down-counter.
  logic [        31:0] cycle_q;
  logic [        31:0] release_q;
  logic                release_valid_q;
  logic [        31:0] pop_release;
  logic [CAL_ID_W-1:0] last_id_q;
  logic                last_id_valid_q;

  assign pop_release = cycle_q + 32'(regs_align_cfg[pop_bank].latency);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q         <= '0;
      release_q       <= '0;
      release_valid_q <= 1'b0;
      last_id_q       <= '0;
      last_id_valid_q <= 1'b0;
    end else begin
      cycle_q <= cycle_q + 32'd1;
      if (align_xing_valid) begin
        release_q       <= pop_release;
        release_valid_q <= 1'b1;
        last_id_q       <= align_xing.id;
        last_id_valid_q <= 1'b1;
      end
    end
  end

  a_release_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      xing_pop |->
      (keep == (!release_valid_q || (pop_release >= release_q + 32'(CAL_FRAME_GAP)))));

  a_release_spaced :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (align_xing_valid && release_valid_q) |-> (pop_release >= release_q + 32'(CAL_FRAME_GAP)));

  a_id_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (align_xing_valid && last_id_valid_q && !align_xing.resync) |->
      (align_xing.id == last_id_q + CAL_ID_W'(1)));

  a_last_id :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      align_xing_valid |=> (align_regs_status.last_id == $past(
      align_xing.id
  )));

  // ==========================================================================
  // Injection fetch
  // ==========================================================================
  logic [CAL_IN_ROW_W-1:0] fetch_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_row_q <= '0;
    end else if (align_spy_fetch_valid) begin
      fetch_row_q <= align_spy_fetch_row + CAL_IN_ROW_W'(1);
    end
  end

  a_inject_fetched :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) inject_pop |-> $past(
      align_spy_fetch_valid, CAL_XING_CYCLES
  ));

  a_fetch_popped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (align_spy_fetch_valid ##1 regs_align_enable [* CAL_XING_CYCLES]) |-> inject_pop);

  a_fetch_row_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      align_spy_fetch_valid |->
      ((align_spy_fetch_row == '0) || (align_spy_fetch_row == fetch_row_q)));

  a_fetch_row_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (align_spy_fetch_valid && !inject_pop) |-> (align_spy_fetch_row == '0));

endmodule
