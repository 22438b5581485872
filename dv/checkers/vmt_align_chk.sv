// ============================================================================
// vmt_align_chk.sv
// Alignment supervisor assertions
// ============================================================================

module vmt_align_chk
  import vmt_pkg::*;
#(
    localparam int unsigned FIFO_COUNT_W = $clog2(LANE_FIFO_DEPTH) + 1
) (
    input logic            clk,
    // The assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic            rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [TS_W-1:0] now,

    // configuration
    input cfg_bank_t [1:0] regs_align_cfg_bank,
    input logic            regs_align_active_bank,
    input logic            regs_align_active_lut_bank,

    // lane FIFOs
    input logic [NUM_LANES-1:0]                   fifo_write,
    input logic [NUM_LANES-1:0]                   fifo_pop,
    input logic [NUM_LANES-1:0]                   fifo_full,
    input logic [NUM_LANES-1:0]                   fifo_empty,
    input logic [NUM_LANES-1:0]                   fifo_overflow,
    input logic [NUM_LANES-1:0][FIFO_COUNT_W-1:0] fifo_count,
    input logic                                   fifo_flush,
    input logic [NUM_LANES-1:0]                   overflow_q,
    input logic [NUM_LANES-1:0]                   head_marker,
    input logic                                   all_marker,

    // sequencer
    input logic hunting,
    input logic in_read,
    input logic in_inject,
    input logic stopped,
    input logic in_wait,
    input logic xing_pop,
    input logic discard,
    input logic sync_error,

    // outputs
    input logic             align_all_xing_valid,
    input xing_t            align_all_xing,
    input logic             align_spy_inj_req,
    input logic  [ID_W-1:0] align_spy_inj_id,
    input logic             align_regs_commit_ok,
    input logic             align_regs_ev_recovery
);

  // ==========================================================================
  // Lane FIFOs
  // ==========================================================================
  logic [NUM_LANES-1:0][FIFO_COUNT_W-1:0] count_expect;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      count_expect[lane] = fifo_count[lane] +
          FIFO_COUNT_W'(fifo_write[lane] && !fifo_overflow[lane]) - FIFO_COUNT_W'(fifo_pop[lane]);
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    a_fifo_count_max :
    assert property (@(posedge clk) disable iff (!rst_n)
        fifo_count[lane] <= FIFO_COUNT_W'(LANE_FIFO_DEPTH));

    a_fifo_full_write_flagged :
    assert property (@(posedge clk) disable iff (!rst_n)
        (fifo_write[lane] && fifo_full[lane] && !fifo_pop[lane] && !fifo_flush) |->
        fifo_overflow[lane] ##1 (overflow_q[lane] && fifo_full[lane]));

    a_fifo_overflow_cause :
    assert property (@(posedge clk) disable iff (!rst_n)
        fifo_overflow[lane] |-> (fifo_write[lane] && fifo_full[lane] && !fifo_pop[lane]));

    a_fifo_pop_not_empty :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_pop[lane] |-> !fifo_empty[lane]);

    a_fifo_flush_empties :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_flush |=> fifo_empty[lane]);

    a_fifo_empty_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        fifo_empty[lane] == (fifo_count[lane] == '0));

    a_fifo_full_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        fifo_full[lane] == (fifo_count[lane] == FIFO_COUNT_W'(LANE_FIFO_DEPTH)));

    a_fifo_count_step :
    assert property (@(posedge clk) disable iff (!rst_n) !fifo_flush |=> (fifo_count[lane] == $past(
        count_expect[lane]
    )));

    // a hunting lane keeps its marker unless a word would be lost
    a_marker_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        (hunting && head_marker[lane] && !(fifo_full[lane] && fifo_write[lane] && !all_marker)) |->
        !fifo_pop[lane]);

    a_marker_given_up :
    assert property (@(posedge clk) disable iff (!rst_n)
        (hunting && head_marker[lane] && fifo_full[lane] && fifo_write[lane] && !all_marker) |->
        (fifo_pop[lane] && !fifo_overflow[lane]));

    a_hunt_pops_other_heads :
    assert property (@(posedge clk) disable iff (!rst_n)
        (hunting && !fifo_empty[lane] && !head_marker[lane]) |-> fifo_pop[lane]);
  end

  a_all_marker :
  assert property (@(posedge clk) disable iff (!rst_n) all_marker == (&head_marker));

  // ==========================================================================
  // Pop cadence
  // ==========================================================================
  a_pop_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      xing_pop |=> !xing_pop [* CYCLES_PER_XING - 1]);

  a_pop_cadence :
  assert property (@(posedge clk) disable iff (!rst_n)
      (xing_pop ##1 (in_read || in_inject)) |-> ##(CYCLES_PER_XING - 1) xing_pop);

  // a restart pop follows the wait, in which no commit lands
  a_commit_before_pop :
  assert property (@(posedge clk) disable iff (!rst_n) (xing_pop && !$past(
      stopped
  )) |-> $past(
      align_regs_commit_ok
  ));

  a_no_commit_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n) in_wait |-> !align_regs_commit_ok);

  a_commit_only_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      (align_regs_commit_ok && !stopped) |=> xing_pop);

  a_no_commit_at_pop :
  assert property (@(posedge clk) disable iff (!rst_n) xing_pop |-> !align_regs_commit_ok);

  // The decision unit counts a crossing in flight from the cycle after this
  // one, so both of its banks must still be active here.
  a_tags_active_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_all_xing_valid |-> (align_all_xing.bank == regs_align_active_bank) &&
      (align_all_xing.lut_bank == regs_align_active_lut_bank));

  // ==========================================================================
  // Broadcast
  // ==========================================================================
  a_valid_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n) align_all_xing_valid |-> $past(
      xing_pop && !discard
  ));

  a_discard_silent :
  assert property (@(posedge clk) disable iff (!rst_n) discard |=> !align_all_xing_valid);

  a_recovery_after_error :
  assert property (@(posedge clk) disable iff (!rst_n) align_regs_ev_recovery |-> $past(
      sync_error
  ));

  // ==========================================================================
  // Word order
  // ==========================================================================
  logic [ID_W-1:0] last_id_q;
  logic [TS_W-1:0] last_ts_q;
  logic [TS_W-1:0] last_release_q;
  logic            last_valid_q;
  logic            release_live_q;
  logic [TS_W-1:0] xing_release;
  logic [TS_W-1:0] release_step;

  assign xing_release = align_all_xing.ts + TS_W'(regs_align_cfg_bank[align_all_xing.bank].latency);
  assign release_step = xing_release - last_release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_id_q      <= '0;
      last_ts_q      <= '0;
      last_release_q <= '0;
      last_valid_q   <= 1'b0;
      release_live_q <= 1'b0;
    end else if (align_all_xing_valid) begin
      last_id_q      <= align_all_xing.id;
      last_ts_q      <= align_all_xing.ts;
      last_release_q <= xing_release;
      last_valid_q   <= 1'b1;
      release_live_q <= 1'b1;
    end else if (now == last_release_q) begin
      release_live_q <= 1'b0;
    end
  end

  a_id_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (align_all_xing_valid && last_valid_q && !align_all_xing.resync) |->
      (align_all_xing.id == last_id_q + ID_W'(1)));

  a_ts_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (align_all_xing_valid && last_valid_q && !align_all_xing.resync) |->
      (align_all_xing.ts == last_ts_q + TS_W'(CYCLES_PER_XING)));

  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (align_all_xing_valid && release_live_q) |->
      (!release_step[TS_W-1] && (release_step != '0)));

  // ==========================================================================
  // Injection
  // ==========================================================================
  a_inject_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_spy_inj_req |-> ##CYCLES_PER_XING (xing_pop && in_inject));

  a_inject_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (xing_pop && in_inject) |-> $past(
      align_spy_inj_req, CYCLES_PER_XING
  ));

  logic [ID_W-1:0] inject_pending_id_q;
  logic [ID_W-1:0] inject_expect_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_pending_id_q <= '0;
      inject_expect_id_q  <= '0;
    end else begin
      if (align_spy_inj_req) begin
        inject_pending_id_q <= align_spy_inj_id;
      end
      if (xing_pop && in_inject) begin
        inject_expect_id_q <= inject_pending_id_q;
      end
    end
  end

  a_inject_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      (xing_pop && in_inject) |=>
      (!align_all_xing_valid || (align_all_xing.id == inject_expect_id_q)));

  a_inject_no_sync :
  assert property (@(posedge clk) disable iff (!rst_n)
      (xing_pop && in_inject) |=> (!align_all_xing_valid || !align_all_xing.sync_err));

endmodule
