// ============================================================================
// vmt_align.sv
// Lane alignment and sync supervisor
// ============================================================================

module vmt_align
  import vmt_pkg::*;
#(
    localparam int unsigned NUM_BANKS = 2
) (
    input logic            clk,
    input logic            rst_n,
    input logic [TS_W-1:0] now,

    // section lanes
    input logic       [NUM_LANES-1:0] sec_valid,
    input lane_word_t [NUM_LANES-1:0] sec_data,

    // configuration
    input cfg_bank_t [NUM_BANKS-1:0] regs_align_cfg_bank,
    input logic                      regs_align_active_bank,
    input logic                      regs_align_active_lut_bank,
    input logic                      regs_align_enable,

    // decision ring
    input logic [NUM_IDS-1:0] dec_align_open,

    // aligned crossing
    output logic               align_all_xing_valid,
    output xing_t              align_all_xing,
    output logic  [HITS_W-1:0] align_all_hits,

    // injection
    output logic              align_spy_inj_req,
    output logic [  ID_W-1:0] align_spy_inj_id,
    input  logic [HITS_W-1:0] spy_align_inj_hits,

    // register file
    output logic          align_regs_commit_ok,
    output align_status_t align_regs_status,
    output logic          align_regs_ev_lost,
    output logic          align_regs_ev_recovery
);

  localparam int unsigned FIFO_COUNT_W = $clog2(LANE_FIFO_DEPTH) + 1;
  localparam int unsigned PHASE_W = $clog2(CYCLES_PER_XING);
  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(CYCLES_PER_XING - 1);
  localparam int unsigned WAIT_W = $clog2(START_WAIT - 1);
  localparam logic [WAIT_W-1:0] WAIT_LAST = WAIT_W'(START_WAIT - 2);
  localparam logic [NUM_IDS-1:0] WINDOW_BASE = {
    {(NUM_IDS - RESTART_WINDOW) {1'b0}}, {RESTART_WINDOW{1'b1}}
  };

  localparam int unsigned STATE_W = 3;

  typedef enum logic [STATE_W-1:0] {
    ST_IDLE   = STATE_W'(0),
    ST_HUNT   = STATE_W'(1),
    ST_WAIT   = STATE_W'(2),
    ST_READ   = STATE_W'(3),
    ST_INJECT = STATE_W'(4)
  } align_state_e;

  // ==========================================================================
  // Active bank
  // ==========================================================================
  logic [ ID_W-1:0] restart_id;
  logic [LAT_W-1:0] latency;
  logic             inject_mode;
  logic             enable;

  assign restart_id  = regs_align_cfg_bank[regs_align_active_bank].restart_id;
  assign latency     = regs_align_cfg_bank[regs_align_active_bank].latency;
  assign inject_mode = (regs_align_cfg_bank[regs_align_active_bank].opmode == OP_INJECT);
  assign enable      = regs_align_enable;

  // ==========================================================================
  // State
  // ==========================================================================
  align_state_e                 state_q;
  align_state_e                 state_d;
  logic         [  PHASE_W-1:0] phase_q;
  logic         [  PHASE_W-1:0] phase_d;
  logic         [   WAIT_W-1:0] wait_q;
  logic         [   WAIT_W-1:0] wait_d;
  logic         [     ID_W-1:0] id_q;
  logic         [     ID_W-1:0] id_d;
  logic                         resync_q;
  logic                         resync_d;
  logic                         recovery_q;
  logic                         recovery_d;
  logic         [  PHASE_W-1:0] lost_phase_q;
  logic         [  PHASE_W-1:0] lost_phase_d;
  logic         [     TS_W-1:0] release_q;
  logic                         release_valid_q;
  logic         [NUM_LANES-1:0] overflow_q;
  logic         [  NUM_IDS-1:0] window_q;
  logic                         window_open_q;

  logic                         in_idle;
  logic                         in_hunt;
  logic                         in_wait;
  logic                         in_read;
  logic                         in_inject;
  logic                         stopped;

  assign in_idle   = (state_q == ST_IDLE);
  assign in_hunt   = (state_q == ST_HUNT);
  assign in_wait   = (state_q == ST_WAIT);
  assign in_read   = (state_q == ST_READ);
  assign in_inject = (state_q == ST_INJECT);
  assign stopped   = in_idle || in_hunt || in_wait;

  // ==========================================================================
  // Lane FIFOs
  // ==========================================================================
  lane_word_t [NUM_LANES-1:0]                   fifo_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // counts are watched by the bound checker only
  logic       [NUM_LANES-1:0][FIFO_COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [NUM_LANES-1:0]                   fifo_empty;
  logic       [NUM_LANES-1:0]                   fifo_full;
  logic       [NUM_LANES-1:0]                   fifo_overflow;
  logic       [NUM_LANES-1:0]                   fifo_write;
  logic       [NUM_LANES-1:0]                   fifo_pop;
  logic                                         fifo_flush;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    vmt_lane_fifo u_fifo (
        .clk     (clk),
        .rst_n   (rst_n),
        .flush   (fifo_flush),
        .wr_valid(fifo_write[lane]),
        .wr_word (sec_data[lane]),
        .pop     (fifo_pop[lane]),
        .head    (fifo_head[lane]),
        .count   (fifo_count[lane]),
        .empty   (fifo_empty[lane]),
        .full    (fifo_full[lane]),
        .overflow(fifo_overflow[lane])
    );
  end

  // ==========================================================================
  // Head summaries
  // ==========================================================================
  // The 56-lane trees see the registered heads alone. The counter and
  // RESTART_ID only pick among their results, which keeps both off the trees
  // that feed every lane's pop.
  logic [NUM_LANES-1:0] head_flag0;
  logic [NUM_LANES-1:0] head_flag1;
  logic                 any_empty;
  logic                 any_overflow;
  logic                 any_flag0_set;
  logic                 any_flag0_clear;
  logic                 any_flag1_set;
  logic                 any_flag1_clear;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      head_flag0[lane] = fifo_head[lane].flag0;
      head_flag1[lane] = fifo_head[lane].flag1;
    end
  end

  assign any_empty       = |fifo_empty;
  assign any_overflow    = |overflow_q;
  assign any_flag0_set   = |head_flag0;
  assign any_flag0_clear = !(&head_flag0);
  assign any_flag1_set   = |head_flag1;
  assign any_flag1_clear = !(&head_flag1);

  // ==========================================================================
  // Markers
  // ==========================================================================
  logic [NUM_LANES-1:0] head_marker;
  logic [NUM_LANES-1:0] incoming_marker;
  logic                 all_marker;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      head_marker[lane] = !fifo_empty[lane] && fifo_head[lane].flag1 &&
          (fifo_head[lane].flag0 == restart_id[0]);
      incoming_marker[lane] = sec_data[lane].flag1 && (sec_data[lane].flag0 == restart_id[0]);
    end
  end

  assign all_marker = !any_empty && !any_flag1_clear &&
      (restart_id[0] ? !any_flag0_clear : !any_flag0_set);

  // ==========================================================================
  // Pop schedule
  // ==========================================================================

  // A restart pop waits until ten cycles have passed since the previous pop,
  // because identification takes one crossing per ten cycles.
  logic [PHASE_W-1:0] since_pop_q;
  logic               spaced_q;
  logic               xing_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_pop_q <= '0;
      spaced_q    <= 1'b1;
    end else if (xing_pop) begin
      since_pop_q <= '0;
      spaced_q    <= 1'b0;
    end else if (!spaced_q) begin
      since_pop_q <= since_pop_q + PHASE_W'(1);
      spaced_q    <= (since_pop_q == PHASE_LAST - PHASE_W'(1));
    end
  end

  logic read_pop;
  logic inject_pop;
  logic restart_try;
  logic restart_pop;
  logic restart_fail;
  logic link_pop;
  logic next_pop;
  logic inject_entry;
  logic hunt_start;
  logic hunting;

  assign read_pop = in_read && (phase_q == PHASE_LAST);
  assign inject_pop = in_inject && (phase_q == PHASE_LAST);
  assign restart_try = in_wait && enable && !inject_mode && (wait_q == WAIT_LAST) && spaced_q;
  assign restart_pop = restart_try && !window_open_q;
  assign restart_fail = restart_try && window_open_q;
  assign link_pop = read_pop || restart_pop;
  assign xing_pop = link_pop || inject_pop;
  assign next_pop = (in_read || in_inject) && (phase_q == PHASE_LAST - PHASE_W'(1));

  // Injection from a stop loads RESTART_ID, as ENABLE set from idle does.
  assign inject_entry = (in_idle || in_hunt || in_wait) && enable && inject_mode;

  // Lanes hunt already in the first cycle that sees ENABLE, with the FIFOs
  // still empty from idle.
  assign hunt_start = in_idle && enable && !inject_mode;
  assign hunting = in_hunt || hunt_start;

  // ==========================================================================
  // Sync check
  // ==========================================================================
  logic [     ID_W-1:0] xing_id;
  logic [NUM_BANKS-1:0] bank_at_id;
  logic [NUM_BANKS-1:0] bank_after_id;
  logic                 restart_parity_q;
  logic                 expect_flag0;
  logic                 xing_is_restart;
  logic                 xing_near_restart;
  logic [NUM_LANES-1:0] lane_error;
  logic                 sync_error;

  assign xing_id = restart_pop ? restart_id : id_q;

  // Both banks are compared with the counter and the active bank is picked
  // after, so the comparison does not wait for the bank select.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_at_id[bank]    = (id_q == regs_align_cfg_bank[bank].restart_id);
      bank_after_id[bank] = (id_q + ID_W'(1) == regs_align_cfg_bank[bank].restart_id);
    end
  end

  // No commit lands in the wait, so the parity registered in the cycle before
  // a restart pop is that of the pop itself.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_parity_q <= 1'b0;
    end else begin
      restart_parity_q <= restart_id[0];
    end
  end

  assign expect_flag0 = restart_pop ? restart_parity_q : id_q[0];
  assign xing_is_restart = restart_pop || bank_at_id[regs_align_active_bank];
  assign xing_near_restart = xing_is_restart || bank_after_id[regs_align_active_bank];

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_error[lane] = fifo_empty[lane] || overflow_q[lane] ||
          (fifo_head[lane].flag0 != expect_flag0) || (fifo_head[lane].flag1 != xing_is_restart);
    end
  end

  // an empty lane is an error, so the flags of empty heads never decide
  assign sync_error = link_pop && (any_empty || any_overflow ||
      (expect_flag0 ? any_flag0_clear : any_flag0_set) ||
      (xing_is_restart ? any_flag1_clear : any_flag1_set));

  // ==========================================================================
  // Release order
  // ==========================================================================
  logic [TS_W-1:0] release_new;
  logic [TS_W-1:0] release_diff;
  logic            discard;
  logic            broadcast;

  assign release_new = now + TS_W'(latency);
  assign release_diff = release_new - release_q;
  assign discard = xing_pop && release_valid_q && (release_diff[TS_W-1] || (release_diff == '0));
  assign broadcast = xing_pop && !discard;

  // ==========================================================================
  // Lane control
  // ==========================================================================
  always_comb begin
    fifo_flush = (in_idle && !hunt_start) || in_inject;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      fifo_write[lane] = 1'b0;
      fifo_pop[lane]   = 1'b0;
      unique case (state_q)
        ST_IDLE, ST_HUNT: begin
          fifo_write[lane] = hunting && sec_valid[lane] &&
              !(fifo_empty[lane] && !incoming_marker[lane]);
          fifo_pop[lane] = hunting && !fifo_empty[lane] &&
              (!head_marker[lane] || (fifo_full[lane] && sec_valid[lane] && !all_marker));
        end
        ST_WAIT: begin
          fifo_write[lane] = sec_valid[lane];
          fifo_pop[lane] = !fifo_empty[lane] && (restart_fail ||
              (restart_pop && !(sync_error && fifo_head[lane].flag1 && xing_near_restart)));
        end
        ST_READ: begin
          fifo_write[lane] = sec_valid[lane];
          fifo_pop[lane] = read_pop && !fifo_empty[lane] &&
              !(sync_error && fifo_head[lane].flag1 && xing_near_restart);
        end
        default: begin
          fifo_write[lane] = 1'b0;
          fifo_pop[lane]   = 1'b0;
        end
      endcase
    end
  end

  // A lane that drops its head while hunting restarts on a later marker, taken
  // after any word it lost, so its overflow is cleared with that pop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= '0;
    end else if (fifo_flush) begin
      overflow_q <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (fifo_overflow[lane]) begin
          overflow_q[lane] <= 1'b1;
        end else if (xing_pop || restart_fail || (hunting && fifo_pop[lane])) begin
          overflow_q[lane] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  logic error_recovery;
  logic inject_next;

  // An error at a pop that leaves reading for idle or injection starts no recovery.
  assign error_recovery = sync_error && enable && !inject_mode;
  assign inject_next = xing_pop && enable && inject_mode;

  always_comb begin
    state_d    = state_q;
    phase_d    = phase_q;
    wait_d     = wait_q;
    id_d       = id_q;
    recovery_d = recovery_q;
    resync_d   = resync_q;

    // cadence
    if (phase_q == PHASE_LAST) begin
      phase_d = '0;
    end else begin
      phase_d = phase_q + PHASE_W'(1);
    end

    // states
    unique case (state_q)
      ST_IDLE: begin
        if (enable && !inject_mode) begin
          state_d    = ST_HUNT;
          recovery_d = 1'b0;
        end
      end
      ST_HUNT: begin
        if (!enable) begin
          state_d = ST_IDLE;
        end else if (all_marker && !inject_mode) begin
          state_d = ST_WAIT;
          wait_d  = '0;
        end
      end
      ST_WAIT: begin
        if (!enable) begin
          state_d = ST_IDLE;
        end else if (restart_fail) begin
          state_d = ST_HUNT;
        end else if (wait_q != WAIT_LAST) begin
          wait_d = wait_q + WAIT_W'(1);
        end
      end
      default: begin
      end
    endcase

    // injection from a stop
    if (inject_entry) begin
      state_d    = ST_INJECT;
      phase_d    = '0;
      id_d       = restart_id;
      recovery_d = 1'b0;
      resync_d   = 1'b1;
    end

    // decision after a crossing pop
    if (xing_pop) begin
      id_d    = xing_id + ID_W'(1);
      phase_d = '0;
      if (!enable) begin
        state_d = ST_IDLE;
      end else if (inject_mode) begin
        state_d = ST_INJECT;
      end else if (sync_error) begin
        state_d    = ST_HUNT;
        recovery_d = 1'b1;
      end else if (in_inject) begin
        state_d    = ST_HUNT;
        recovery_d = 1'b0;
      end else begin
        state_d = ST_READ;
      end
    end

    // resync of the next word
    if (broadcast) begin
      resync_d = 1'b0;
    end else if (discard) begin
      resync_d = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= ST_IDLE;
      phase_q    <= '0;
      wait_q     <= '0;
      id_q       <= '0;
      recovery_q <= 1'b0;
      resync_q   <= 1'b0;
    end else begin
      state_q    <= state_d;
      phase_q    <= phase_d;
      wait_q     <= wait_d;
      id_q       <= id_d;
      recovery_q <= recovery_d;
      resync_q   <= resync_d;
    end
  end

  // ==========================================================================
  // Release time of the last word
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q       <= '0;
      release_valid_q <= 1'b0;
    end else if (broadcast) begin
      release_q       <= release_new;
      release_valid_q <= 1'b1;
    end else if (now == release_q) begin
      release_valid_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Restart window
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  // the low half only feeds the rotation
  logic [2*NUM_IDS-1:0] window_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  // The window rotates with RESTART_ID alone, so it is registered ahead of
  // the 128-bit open test to keep the restart check within one cycle.
  assign window_wide = {WINDOW_BASE, WINDOW_BASE} << restart_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q      <= '0;
      window_open_q <= 1'b0;
    end else begin
      window_q      <= window_wide[2*NUM_IDS-1:NUM_IDS];
      window_open_q <= |(dec_align_open & window_q);
    end
  end

  // ==========================================================================
  // Lost crossings
  // ==========================================================================
  logic lost_tick;
  logic lost_event;

  always_comb begin
    if (xing_pop) begin
      lost_phase_d = PHASE_W'(1);
    end else if (lost_phase_q == PHASE_LAST) begin
      lost_phase_d = '0;
    end else begin
      lost_phase_d = lost_phase_q + PHASE_W'(1);
    end
  end

  assign lost_tick  = recovery_q && (in_hunt || in_wait) && (lost_phase_q == '0) && !restart_pop;
  assign lost_event = discard || lost_tick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_phase_q <= '0;
    end else begin
      lost_phase_q <= lost_phase_d;
    end
  end

  // ==========================================================================
  // Crossing broadcast
  // ==========================================================================
  logic  [HITS_W-1:0] link_hits;
  xing_t              xing_d;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      link_hits[lane*LANE_HITS_W+:LANE_HITS_W] = fifo_empty[lane] ? '0 : fifo_head[lane].hits;
    end
  end

  always_comb begin
    xing_d.ts       = now;
    xing_d.id       = xing_id;
    xing_d.bank     = regs_align_active_bank;
    xing_d.lut_bank = regs_align_active_lut_bank;
    xing_d.sync_err = sync_error;
    xing_d.resync   = resync_q || restart_pop;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_all_xing_valid   <= 1'b0;
      align_all_xing         <= '0;
      align_regs_ev_lost     <= 1'b0;
      align_regs_ev_recovery <= 1'b0;
    end else begin
      align_all_xing_valid   <= broadcast;
      align_regs_ev_lost     <= lost_event;
      align_regs_ev_recovery <= xing_pop && error_recovery;
      if (broadcast) begin
        align_all_xing <= xing_d;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (broadcast) begin
      align_all_hits <= in_inject ? spy_align_inj_hits : link_hits;
    end
  end

  // ==========================================================================
  // Injection request
  // ==========================================================================
  assign align_spy_inj_req = inject_entry || inject_next;
  assign align_spy_inj_id = inject_entry ? restart_id : xing_id + ID_W'(1);

  // ==========================================================================
  // Commit window and status
  // ==========================================================================
  // No commit lands in the wait before a restart pop, because the restart
  // window was built from the RESTART_ID in force when the wait began.
  // Injection counts as reading from the cycle after its entry, so that no
  // bank flips after a pop's own cycle, before the decision unit counts that
  // crossing in flight.
  assign align_regs_commit_ok = (stopped && !in_wait) || next_pop;

  logic                 status_reading_q;
  logic                 status_hunting_q;
  logic [NUM_LANES-1:0] status_not_ready_q;
  logic [NUM_LANES-1:0] status_lane_err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_reading_q   <= 1'b0;
      status_hunting_q   <= 1'b0;
      status_not_ready_q <= '0;
      status_lane_err_q  <= '0;
    end else begin
      status_reading_q   <= (state_d == ST_READ) || (state_d == ST_INJECT);
      status_hunting_q   <= (state_d == ST_HUNT) || (state_d == ST_WAIT);
      status_not_ready_q <= fifo_empty | ({NUM_LANES{in_hunt || in_wait}} & ~head_marker);
      if (sync_error) begin
        status_lane_err_q <= lane_error;
      end
    end
  end

  // The last identifier is that of the last broadcast word, so it is read
  // from the crossing register rather than held twice.
  always_comb begin
    align_regs_status.reading        = status_reading_q;
    align_regs_status.hunting        = status_hunting_q;
    align_regs_status.lane_not_ready = status_not_ready_q;
    align_regs_status.lane_err       = status_lane_err_q;
    align_regs_status.last_id        = align_all_xing.id;
  end

endmodule
