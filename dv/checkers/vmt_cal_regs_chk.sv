// ============================================================================
// vmt_cal_regs_chk.sv
// APB4, commit and counter assertions of the register file
// ============================================================================

module vmt_cal_regs_chk
  import vmt_cal_pkg::*;
#(
    parameter int unsigned INFLIGHT_W   = 7,
    parameter int unsigned NUM_COUNTERS = 7
) (
    input logic clk,
    // The assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,

    input logic [CAL_APB_ADDR_W-1:0] paddr,
    input logic                      pwrite,
    input logic [CAL_APB_DATA_W-1:0] prdata,
    input logic [      CAL_ID_W-1:0] last_id,

    input cal_cfg_t         [ 1:0] regs_cfg,
    input logic                    regs_active_bank,
    input logic                    regs_commit_ready,
    input logic                    regs_enable,
    // Only some fields of each record are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input cal_spy_req_t            regs_spy_req,
    input cal_spy_resp_t           spy_regs_resp,
    input cal_align_event_t        align_event,
    input cal_done_t               frame_done,
    input logic             [31:0] apb_wdata_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    frame_done_valid,
    input logic                    irq,

    input logic                                              commit_pending_q,
    input logic                                              block_idle,
    input logic                                              wr_err,
    input logic     [ CAL_NUM_FLAGS-1:0]                     err_q,
    input logic     [ CAL_NUM_FLAGS-1:0]                     irq_en_q,
    input logic     [     CAL_LANES-1:0]                     lane_en_q,
    input logic     [CAL_MASK_WORDS-1:0][CAL_APB_DATA_W-1:0] mask_q,
    input cal_cfg_t                                          shadow_q,
    input logic     [               1:0][    INFLIGHT_W-1:0] inflight_q,
    input logic     [  NUM_COUNTERS-1:0][     CAL_CNT_W-1:0] cnt_value,
    input logic     [  NUM_COUNTERS-1:0]                     cnt_clear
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

  localparam logic [INFLIGHT_W-1:0] INFLIGHT_MAX = INFLIGHT_W'(CAL_QUEUE_DEPTH);

  // ==========================================================================
  // APB4
  // ==========================================================================
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pready |-> psel && penable);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pslverr |-> pready);

  // Checked through reset on purpose, because no transfer may complete in it.
  a_no_ready_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !pready);

  // Register accesses complete without wait states, and a spy window access
  // takes exactly one, so that its reply is loaded into flops. A spy write
  // refused for its strobes is answered as a register access.
  logic spy_window;
  logic setup_q;
  logic access_first;

  always_ff @(posedge clk) begin
    setup_q <= rst_n && psel && !penable;
  end

  assign spy_window = (paddr[15:7] == 9'h100) && (paddr[1:0] == 2'b00) &&
      ((paddr[6:2] < 5'd12) || (paddr[6:2] == 5'd16));
  assign access_first = setup_q && psel && penable;

  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      access_first && !spy_window |-> pready);

  a_spy_not_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      access_first && spy_window |-> !pready || pslverr);

  a_spy_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      access_first && spy_window && !pready |=> pready);

  // The spy sees an access in its access cycle only, after the wait state.
  a_spy_request_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_spy_req.valid |-> psel && penable && pready && $past(
      psel && penable && !pready
  ));

  // The reply flops were loaded with the forecast of the cycle before, which
  // must match the decision of the spy in the access cycle, and the read data
  // must not have changed in between.
  a_spy_answer_completes :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_spy_req.valid && spy_regs_resp.ready |-> pready && (pslverr == spy_regs_resp.err));

  a_spy_read_current :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_spy_req.valid && !regs_spy_req.write |-> prdata == spy_regs_resp.data);

  // Reads return the value of their access cycle.
  a_read_status_now :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pready && !pwrite && (paddr == 16'h0008) |-> prdata[14:8] == last_id);

  a_read_err_now :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pready && !pwrite && (paddr == 16'h000C) |-> prdata == 32'(err_q));

  a_spy_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_spy_req.valid && !spy_regs_resp.ready |=> regs_spy_req.valid && $stable(
      regs_spy_req
  ));

  a_spy_request_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_spy_req.valid && spy_regs_resp.ready |=> !regs_spy_req.valid);

  // ==========================================================================
  // Commit and banks
  // ==========================================================================
  a_flip_needs_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $changed(
      regs_active_bank
  ) |-> $past(
      commit_pending_q
  ));

  a_pending_clears_on_flip :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $fell(
      commit_pending_q
  ) |-> $changed(
      regs_active_bank
  ));

  a_ready_needs_empty_standby :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_commit_ready |-> commit_pending_q && $past(
      commit_pending_q
  ) && (inflight_q[!regs_active_bank] == '0));

  a_standby_holds_shadow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_commit_ready |-> regs_cfg[!regs_active_bank] == shadow_q);

  // While ENABLE reads clear no pop can happen, so a pending commit applies
  // in the first cycle in which the standby bank is empty.
  a_commit_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      commit_pending_q && !regs_enable && (inflight_q[!regs_active_bank] == '0) |=>
      !commit_pending_q && $changed(
      regs_active_bank
  ));

  a_commit_event_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) align_event.commit |-> regs_commit_ready);

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    a_cfg_held_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $changed(
        regs_cfg[bank]
    ) |-> inflight_q[bank] == '0);

    a_inflight_bounded :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) inflight_q[bank] <= INFLIGHT_MAX);
  end

  a_done_was_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_done_valid |-> inflight_q[frame_done.bank] != '0);

  // ==========================================================================
  // Errors, interrupt and static registers
  // ==========================================================================
  a_irq_follows_err :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) irq == |(err_q & irq_en_q));

  for (genvar flag = 0; flag < CAL_NUM_FLAGS; flag++) begin : g_flag
    a_err_sticky :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $fell(
        err_q[flag]
    ) |-> $past(
        wr_err && apb_wdata_q[flag] && !(frame_done_valid && frame_done.flags[flag])
    ));
  end

  // IDLE only when both banks are drained by the end of its cycle.
  a_idle_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      block_idle |=> (inflight_q[0] == '0) && (inflight_q[1] == '0));

  a_static_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $changed(
      lane_en_q
  ) || $changed(
      mask_q
  ) |-> $past(
      block_idle
  ));

  // ==========================================================================
  // Counters
  // ==========================================================================
  for (genvar counter = 0; counter < NUM_COUNTERS; counter++) begin : g_counter
    a_counter_steps :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
        rst_n
    ) && !$past(
        cnt_clear[counter]
    ) |-> (cnt_value[counter] == $past(
        cnt_value[counter]
    )) || (cnt_value[counter] == $past(
        cnt_value[counter]
    ) + 1));

    a_counter_clear :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        cnt_clear[counter] |=> cnt_value[counter] == '0);
  end

  // CNT_FRAMES counts in the cycle of frame_done, the cycle after the last beat.
  a_frame_counted_at_done :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_done_valid && !cnt_clear[0] && (cnt_value[0] != '1) |=> cnt_value[0] == $past(
      cnt_value[0]
  ) + 1);

endmodule
