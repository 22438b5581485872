// ============================================================================
// vmt_cal_spy_chk.sv
// Spy RAM port, injection and recording assertions
// ============================================================================

module vmt_cal_spy_chk
  import vmt_cal_pkg::*;
#(
    parameter int unsigned ADMIT_DEPTH = CAL_QUEUE_DEPTH,
    parameter int unsigned LEVEL_W     = $clog2(ADMIT_DEPTH + 1)
) (
    input logic clk,
    // The assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Only some fields of each record are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input cal_spy_req_t  regs_spy_req,
    input cal_spy_resp_t spy_regs_resp,
    input cal_xing_t     align_xing,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          spy_regs_frozen,
    input cal_opmode_e   active_opmode,
    input logic          regs_spy_freeze,

    input logic                           align_xing_valid,
    input logic                           align_spy_fetch_valid,
    input cal_lane_word_t [CAL_LANES-1:0] spy_grid_lanes,
    input logic                           frm_valid,
    input logic                           frm_first,

    input logic                      in_record,
    input logic                      row_write_q,
    input logic                      fetch_q,
    input logic                      fetch_read,
    input logic                      fetch_data_q,
    input logic                      cmd_in_go,
    input logic                      cmd_out_go,
    input logic                      beat_write,
    input logic                      admit_head,
    input logic                      out_record_q,
    input logic [CAL_BEAT_IDX_W-1:0] out_beat_q,
    input logic [       LEVEL_W-1:0] admitted_q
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

  localparam int unsigned SINCE_W = 4;

  // ==========================================================================
  // Reference state
  // ==========================================================================
  logic [LEVEL_W-1:0] level_q;
  logic [SINCE_W-1:0] since_fetch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else begin
      level_q <= level_q + LEVEL_W'(align_xing_valid) - LEVEL_W'(frm_first);
    end
  end

  // cycles since the last fetch request, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_fetch_q <= '0;
    end else if (align_spy_fetch_valid) begin
      since_fetch_q <= SINCE_W'(1);
    end else if ((since_fetch_q != '0) && (since_fetch_q != '1)) begin
      since_fetch_q <= since_fetch_q + SINCE_W'(1);
    end
  end

  // ==========================================================================
  // RAM ports
  // ==========================================================================
  a_input_port_single :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      {row_write_q, fetch_read, cmd_in_go}
  ));

  a_output_port_single :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(beat_write && cmd_out_go));

  a_record_not_overrun :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      in_record |-> !row_write_q && !fetch_q && !fetch_data_q);

  a_fetch_not_overrun :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      align_spy_fetch_valid |-> !fetch_q && !fetch_data_q);

  // ==========================================================================
  // Injection
  // ==========================================================================
  a_fetch_complete :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      since_fetch_q >= SINCE_W'(9) |-> !fetch_q && !fetch_data_q);

  a_lanes_held_at_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) since_fetch_q == SINCE_W'(10) |-> $stable(
      spy_grid_lanes
  ));

  a_injected_pop_on_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      align_xing_valid && align_xing.injected |-> since_fetch_q == SINCE_W'(10));

  // ==========================================================================
  // Recording
  // ==========================================================================
  a_admit_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      align_xing_valid && !frm_first |-> level_q < LEVEL_W'(ADMIT_DEPTH));

  a_admit_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) frm_first |-> level_q != '0);

  // An admitted frame writes all six beats of its row, one per cycle.
  a_row_written_whole :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frm_first && admit_head |-> beat_write [* CAL_BEATS]);

  a_beat_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) beat_write && !frm_first |-> $past(
      beat_write
  ));

  a_beat_on_port :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) beat_write |-> frm_valid);

  a_beat_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_beat_q <= CAL_BEAT_IDX_W'(CAL_BEATS));

  a_frozen_writes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      spy_regs_frozen |-> !row_write_q && !beat_write && !out_record_q);

  // ==========================================================================
  // Register window
  // ==========================================================================
  logic cmd_write;
  logic in_running;
  logic out_running;

  assign cmd_write = regs_spy_req.valid && regs_spy_req.write &&
      (regs_spy_req.addr == CAL_SPY_ADDR_W'(16));
  assign in_running = ((active_opmode == CAL_OP_SPY) && !regs_spy_freeze) ||
      (active_opmode == CAL_OP_INJECT) || row_write_q || fetch_q || fetch_data_q;
  assign out_running = ((active_opmode == CAL_OP_SPY) || (active_opmode == CAL_OP_INJECT)) &&
      !regs_spy_freeze;

  a_input_command_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cmd_write && !regs_spy_req.data[16] && in_running |-> spy_regs_resp.err);

  a_output_command_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cmd_write && regs_spy_req.data[16] && (out_running || (admitted_q != '0) || out_record_q)
      |-> spy_regs_resp.err);

  a_refused_moves_nothing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      spy_regs_resp.err |-> !cmd_in_go && !cmd_out_go);

  // In the cycle before a command is taken its error is the forecast of this
  // unit's own busy terms, which must match them in the access cycle.
  logic cmd_in_range;

  assign cmd_in_range = regs_spy_req.data[16] ? (regs_spy_req.data[13:8] == '0) :
      ((regs_spy_req.data[6:0] < 7'(CAL_IN_SPY_ROWS)) && (regs_spy_req.data[13:8] < 6'(CAL_LANES)));

  a_input_forecast :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cmd_write && !regs_spy_req.data[16] && cmd_in_range |-> $past(
      spy_regs_resp.err
  ) == (row_write_q || fetch_q || fetch_data_q));

  a_output_forecast :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cmd_write && regs_spy_req.data[16] && cmd_in_range |-> $past(
      spy_regs_resp.err
  ) == ((admitted_q != '0) || out_record_q));

endmodule
