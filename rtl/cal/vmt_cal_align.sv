// ============================================================================
// vmt_cal_align.sv
// Tower lane alignment and sync supervisor
// ============================================================================

module vmt_cal_align
  import vmt_cal_pkg::*;
#(
    localparam int unsigned NUM_BANKS = 2
) (
    input logic clk,
    input logic rst_n,

    // tower lanes
    input logic           [CAL_LANES-1:0] lane_valid,
    input cal_lane_word_t [CAL_LANES-1:0] lane_data,
    input logic           [ CAL_TS_W-1:0] stamp,

    // configuration
    input logic                     regs_align_enable,
    input logic     [CAL_LANES-1:0] regs_align_lane_en,
    // Only the latency, restart identifier and mode of each bank are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input cal_cfg_t [NUM_BANKS-1:0] regs_align_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     regs_align_active_bank,
    input logic                     regs_align_commit_ready,

    // aligned crossing
    output logic                           align_xing_valid,
    output cal_xing_t                      align_xing,
    output cal_lane_word_t [CAL_LANES-1:0] align_lanes,

    // injection
    output logic                    align_spy_fetch_valid,
    output logic [CAL_IN_ROW_W-1:0] align_spy_fetch_row,

    // register file
    output cal_align_status_t align_regs_status,
    output cal_align_event_t  align_regs_event
);

  localparam int unsigned SINCE_W = $clog2(CAL_XING_CYCLES + 1);
  localparam logic [SINCE_W-1:0] SINCE_FULL = SINCE_W'(CAL_XING_CYCLES);
  localparam int unsigned WAIT_W = $clog2(CAL_START_WAIT);
  localparam logic [WAIT_W-1:0] WAIT_DONE = WAIT_W'(CAL_START_WAIT - 1);
  localparam int unsigned FLOOR_W = CAL_LAT_W + 1;
  localparam logic [FLOOR_W-1:0] FLOOR_MIN = FLOOR_W'(CAL_FRAME_GAP);

  localparam int unsigned STATE_W = 3;

  typedef enum logic [STATE_W-1:0] {
    ST_IDLE   = STATE_W'(0),
    ST_HUNT   = STATE_W'(1),
    ST_WAIT   = STATE_W'(2),
    ST_READ   = STATE_W'(3),
    ST_INJECT = STATE_W'(4)
  } align_state_e;

  function automatic logic [CAL_LANES-1:0] core_lane_mask();
    logic [CAL_LANES-1:0] mask;
    mask = '0;
    for (int row = 1; row < CAL_PATCHES - 1; row++) begin
      for (int col = 1; col < CAL_PATCHES - 1; col++) begin
        mask[row*CAL_PATCHES+col] = 1'b1;
      end
    end
    return mask;
  endfunction

  localparam logic [CAL_LANES-1:0] CORE_LANES = core_lane_mask();

  // ==========================================================================
  // Banks
  // ==========================================================================
  // A pop with COMMIT ready takes the standby bank. Hunting and the entry
  // into injection follow the active bank.
  logic                 active_bank;
  logic                 pop_bank;
  logic [ CAL_ID_W-1:0] active_restart_id;
  logic                 active_inject;
  logic [ CAL_ID_W-1:0] pop_restart_id;
  logic [CAL_LAT_W-1:0] pop_latency;
  logic                 pop_inject;
  logic                 pop_spy;
  logic                 enable;

  assign enable            = regs_align_enable;
  assign active_bank       = regs_align_active_bank;
  assign pop_bank          = regs_align_commit_ready ? !active_bank : active_bank;
  assign active_restart_id = regs_align_cfg[active_bank].restart_id;
  assign active_inject     = (regs_align_cfg[active_bank].opmode == CAL_OP_INJECT);
  assign pop_restart_id    = regs_align_cfg[pop_bank].restart_id;
  assign pop_latency       = regs_align_cfg[pop_bank].latency;
  assign pop_inject        = (regs_align_cfg[pop_bank].opmode == CAL_OP_INJECT);
  assign pop_spy           = (regs_align_cfg[pop_bank].opmode == CAL_OP_SPY);

  // ==========================================================================
  // State
  // ==========================================================================
  align_state_e                    state_q;
  align_state_e                    state_d;
  logic         [     SINCE_W-1:0] since_q;
  logic         [     SINCE_W-1:0] phase_q;
  logic         [      WAIT_W-1:0] wait_q;
  logic         [    CAL_ID_W-1:0] id_q;
  logic         [     FLOOR_W-1:0] floor_q;
  logic                            resync_q;
  logic         [CAL_IN_ROW_W-1:0] row_q;

  logic                            in_idle;
  logic                            in_hunt;
  logic                            in_wait;
  logic                            in_read;
  logic                            in_inject;

  assign in_idle   = (state_q == ST_IDLE);
  assign in_hunt   = (state_q == ST_HUNT);
  assign in_wait   = (state_q == ST_WAIT);
  assign in_read   = (state_q == ST_READ);
  assign in_inject = (state_q == ST_INJECT);

  // ==========================================================================
  // Lane FIFOs
  // ==========================================================================
  cal_lane_word_t [CAL_LANES-1:0] fifo_head;
  logic           [CAL_LANES-1:0] fifo_empty;
  logic           [CAL_LANES-1:0] fifo_full;
  logic           [CAL_LANES-1:0] fifo_overflow;
  logic           [CAL_LANES-1:0] fifo_write;
  logic           [CAL_LANES-1:0] fifo_pop;
  logic           [CAL_LANES-1:0] fifo_flush;

  for (genvar lane = 0; lane < CAL_LANES; lane++) begin : g_lane
    vmt_cal_lane_fifo u_fifo (
        .clk     (clk),
        .rst_n   (rst_n),
        .flush   (fifo_flush[lane]),
        .wr_valid(fifo_write[lane]),
        .wr_word (lane_data[lane]),
        .pop     (fifo_pop[lane]),
        .head    (fifo_head[lane]),
        .empty   (fifo_empty[lane]),
        .full    (fifo_full[lane]),
        .overflow(fifo_overflow[lane])
    );
  end

  assign align_lanes = fifo_head;

  // ==========================================================================
  // Head summaries
  // ==========================================================================
  // The lane trees see registered heads and the static enable alone, and the
  // counter and bank only pick among their results.
  logic [CAL_LANES-1:0] head_flag0;
  logic [CAL_LANES-1:0] head_flag1;
  logic [CAL_LANES-1:0] overflow_q;
  logic                 any_missing;
  logic                 any_flag0_set;
  logic                 any_flag0_clear;
  logic                 any_flag1_set;
  logic                 any_flag1_clear;

  always_comb begin
    for (int lane = 0; lane < CAL_LANES; lane++) begin
      head_flag0[lane] = fifo_head[lane].flag0;
      head_flag1[lane] = fifo_head[lane].flag1;
    end
  end

  assign any_missing     = |(regs_align_lane_en & (fifo_empty | overflow_q));
  assign any_flag0_set   = |(regs_align_lane_en & head_flag0);
  assign any_flag0_clear = |(regs_align_lane_en & ~head_flag0);
  assign any_flag1_set   = |(regs_align_lane_en & head_flag1);
  assign any_flag1_clear = |(regs_align_lane_en & ~head_flag1);

  // ==========================================================================
  // Markers
  // ==========================================================================
  logic [CAL_LANES-1:0] head_marker;
  logic [CAL_LANES-1:0] incoming_marker;
  logic                 all_marker;

  always_comb begin
    for (int lane = 0; lane < CAL_LANES; lane++) begin
      head_marker[lane] = !fifo_empty[lane] && fifo_head[lane].flag1 &&
          (fifo_head[lane].flag0 == active_restart_id[0]);
      incoming_marker[lane] = lane_data[lane].flag1 &&
          (lane_data[lane].flag0 == active_restart_id[0]);
    end
  end

  assign all_marker = &(head_marker | ~regs_align_lane_en);

  // ==========================================================================
  // Pop schedule
  // ==========================================================================
  logic spaced;
  logic phase_due;
  logic read_pop;
  logic restart_pop;
  logic link_pop;
  logic inject_pop;
  logic xing_pop;
  logic inject_entry;
  logic hunting;

  assign spaced       = (since_q == SINCE_FULL);
  assign phase_due    = (phase_q == SINCE_FULL);
  assign read_pop     = enable && in_read && phase_due;
  assign restart_pop  = enable && in_wait && !active_inject && (wait_q == WAIT_DONE) && spaced;
  assign link_pop     = read_pop || restart_pop;
  assign inject_pop   = enable && in_inject && phase_due;
  assign xing_pop     = link_pop || inject_pop;

  // Hunting already runs in the first cycle that sees ENABLE, with the FIFOs
  // still empty from idle.
  assign inject_entry = enable && active_inject && (in_idle || in_hunt || in_wait);
  assign hunting      = enable && !active_inject && (in_idle || in_hunt);

  // ==========================================================================
  // Sync check
  // ==========================================================================
  // The checks of both banks are formed from flops, and the pop bank only
  // picks among them, to keep its fanout off the identifier compare and the
  // lane FIFO pops.
  logic [NUM_BANKS-1:0] bank_at_id;
  logic [NUM_BANKS-1:0] bank_after_id;
  logic [NUM_BANKS-1:0] bank_flag0;
  logic [NUM_BANKS-1:0] bank_flag1;
  logic [NUM_BANKS-1:0] bank_error;
  logic [NUM_BANKS-1:0] bank_hold;
  logic [ CAL_ID_W-1:0] xing_id;
  logic                 expect_flag0;
  logic                 expect_flag1;
  logic                 hold_flag1;
  logic [CAL_LANES-1:0] lane_error;
  logic                 sync_error;

  // An error pop keeps the flag1 heads at RESTART_ID - 1 and RESTART_ID. A
  // restart pop in error keeps none and hunts afresh, because with its markers
  // kept a full lane could overflow again before the next restart pop. An
  // empty lane is an error, so the flags of empty heads never decide.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_at_id[bank] = (id_q == regs_align_cfg[bank].restart_id);
      bank_after_id[bank] = (id_q + CAL_ID_W'(1) == regs_align_cfg[bank].restart_id);
      bank_flag0[bank] = restart_pop ? regs_align_cfg[bank].restart_id[0] : id_q[0];
      bank_flag1[bank] = restart_pop || bank_at_id[bank];
      bank_error[bank] = link_pop && (any_missing ||
          (bank_flag0[bank] ? any_flag0_clear : any_flag0_set) ||
          (bank_flag1[bank] ? any_flag1_clear : any_flag1_set));
      bank_hold[bank] = bank_error[bank] && !restart_pop &&
          (bank_at_id[bank] || bank_after_id[bank]);
    end
  end

  assign xing_id      = restart_pop ? pop_restart_id : id_q;
  assign expect_flag0 = bank_flag0[pop_bank];
  assign expect_flag1 = bank_flag1[pop_bank];
  assign sync_error   = bank_error[pop_bank];
  assign hold_flag1   = bank_hold[pop_bank];

  always_comb begin
    for (int lane = 0; lane < CAL_LANES; lane++) begin
      lane_error[lane] = regs_align_lane_en[lane] && (fifo_empty[lane] || overflow_q[lane] ||
          (head_flag0[lane] != expect_flag0) || (head_flag1[lane] != expect_flag1));
    end
  end

  // ==========================================================================
  // Release rule
  // ==========================================================================
  // floor_q is the smallest latency that keeps a pop in this cycle, six cycles
  // past the release of the last kept crossing. It rests at six once that
  // release has passed.
  logic [NUM_BANKS-1:0] bank_keeps;
  logic                 keep;
  logic                 broadcast;
  logic                 discard;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_keeps[bank] = (FLOOR_W'(regs_align_cfg[bank].latency) >= floor_q);
    end
  end

  assign keep      = bank_keeps[pop_bank];
  assign broadcast = xing_pop && keep;
  assign discard   = xing_pop && !keep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_q <= FLOOR_MIN;
    end else if (broadcast) begin
      floor_q <= FLOOR_W'(pop_latency) + FLOOR_MIN - FLOOR_W'(1);
    end else if (floor_q != FLOOR_MIN) begin
      floor_q <= floor_q - FLOOR_W'(1);
    end
  end

  // ==========================================================================
  // Lane control
  // ==========================================================================
  logic flush_all;

  assign flush_all = !enable || in_inject || inject_entry;

  always_comb begin
    for (int lane = 0; lane < CAL_LANES; lane++) begin
      fifo_flush[lane] = flush_all || !regs_align_lane_en[lane];
      fifo_write[lane] = !fifo_flush[lane] && lane_valid[lane] &&
          !(hunting && fifo_empty[lane] && !incoming_marker[lane]);
      if (hunting) begin
        fifo_pop[lane] = !fifo_flush[lane] && !fifo_empty[lane] && (!head_marker[lane] ||
            (fifo_full[lane] && lane_valid[lane] && !all_marker));
      end else begin
        fifo_pop[lane] = link_pop && !fifo_flush[lane] && !fifo_empty[lane] &&
            !(hold_flag1 && head_flag1[lane]);
      end
    end
  end

  // A lane that drops its head while hunting restarts on a later marker,
  // taken after any word it lost, so its overflow is cleared with that pop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= '0;
    end else begin
      for (int lane = 0; lane < CAL_LANES; lane++) begin
        if (fifo_flush[lane]) begin
          overflow_q[lane] <= 1'b0;
        end else if (fifo_overflow[lane]) begin
          overflow_q[lane] <= 1'b1;
        end else if (link_pop || fifo_pop[lane]) begin
          overflow_q[lane] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  align_state_e after_pop;

  always_comb begin
    if (pop_inject) begin
      after_pop = ST_INJECT;
    end else if (inject_pop || sync_error) begin
      after_pop = ST_HUNT;
    end else begin
      after_pop = ST_READ;
    end
  end

  always_comb begin
    state_d = state_q;
    if (!enable) begin
      state_d = ST_IDLE;
    end else if (inject_entry) begin
      state_d = ST_INJECT;
    end else if (xing_pop) begin
      state_d = after_pop;
    end else if (hunting) begin
      state_d = all_marker ? ST_WAIT : ST_HUNT;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // cycles since the last pop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q <= SINCE_FULL;
    end else if (xing_pop) begin
      since_q <= SINCE_W'(1);
    end else if (!spaced) begin
      since_q <= since_q + SINCE_W'(1);
    end
  end

  // cycles since the last pop or the entry into injection
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= SINCE_FULL;
    end else if (xing_pop || inject_entry) begin
      phase_q <= SINCE_W'(1);
    end else if (!phase_due) begin
      phase_q <= phase_q + SINCE_W'(1);
    end
  end

  // cycles since every enabled head held a marker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (hunting) begin
      wait_q <= WAIT_W'(1);
    end else if (in_wait && (wait_q != WAIT_DONE)) begin
      wait_q <= wait_q + WAIT_W'(1);
    end
  end

  // crossing identifier
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_q <= '0;
    end else if (inject_entry) begin
      id_q <= active_restart_id;
    end else if (xing_pop) begin
      id_q <= xing_id + CAL_ID_W'(1);
    end
  end

  // ==========================================================================
  // Declared gaps
  // ==========================================================================
  logic gap;

  assign gap = hunting || inject_entry || discard || (link_pop && pop_inject);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resync_q <= 1'b0;
    end else if (gap) begin
      resync_q <= 1'b1;
    end else if (broadcast) begin
      resync_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Crossing broadcast
  // ==========================================================================
  assign align_xing_valid = broadcast;

  always_comb begin
    align_xing.release_ts = stamp + CAL_TS_W'(pop_latency);
    align_xing.id         = xing_id;
    align_xing.bank       = pop_bank;
    align_xing.record     = pop_spy && !inject_pop;
    align_xing.sync       = sync_error;
    align_xing.resync     = resync_q;
    align_xing.injected   = inject_pop;
    align_xing.lane_off   = |(CORE_LANES & ~regs_align_lane_en);
  end

  // ==========================================================================
  // Injection fetch
  // ==========================================================================
  // The row of an injected pop is fetched ten cycles ahead of it, at the pop
  // or entry that schedules it.
  logic inject_first;

  assign inject_first          = inject_entry || (link_pop && pop_inject);
  assign align_spy_fetch_valid = inject_first || (inject_pop && pop_inject);
  assign align_spy_fetch_row   = inject_first ? '0 : row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q <= '0;
    end else if (align_spy_fetch_valid) begin
      row_q <= align_spy_fetch_row + CAL_IN_ROW_W'(1);
    end
  end

  // ==========================================================================
  // Events and status
  // ==========================================================================
  assign align_regs_event.commit   = xing_pop && regs_align_commit_ready;
  assign align_regs_event.discard  = discard;
  assign align_regs_event.recovery = sync_error && !pop_inject;

  cal_align_status_t status_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q      <= '0;
      status_q.idle <= 1'b1;
    end else begin
      status_q.reading <= (state_d == ST_READ);
      status_q.hunting <= (state_d == ST_HUNT) || (state_d == ST_WAIT);
      status_q.idle <= (state_d == ST_IDLE);
      status_q.injecting <= (state_d == ST_INJECT);
      if (sync_error) begin
        status_q.lane_err <= lane_error;
      end
      if (broadcast) begin
        status_q.last_id <= xing_id;
      end
    end
  end

  // NOT_READY shows the lane heads of the current cycle, so it bypasses the
  // status flops.
  always_comb begin
    align_regs_status = status_q;
    align_regs_status.lane_not_ready = regs_align_lane_en &
        (fifo_empty | ({CAL_LANES{in_hunt || in_wait}} & ~head_marker));
  end

endmodule
