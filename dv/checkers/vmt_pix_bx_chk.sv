// ============================================================================
// vmt_pix_bx_chk.sv
// Strobe, ring, request and broadcast assertions
// ============================================================================

module vmt_pix_bx_chk
  import vmt_pix_pkg::*;
#(
    parameter int unsigned PENDING_DEPTH   = 4,
    parameter int unsigned PENDING_COUNT_W = 3
) (
    input logic clk,
    // The assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic                                     bx_strobe,
    input logic                                     trig,
    input logic                                     bcr,
    input logic                                     ecr,
    input pix_config_t                              regs_bx_config,
    input pix_mask_cmd_t                            regs_bx_mask,
    input logic                                     bx_regs_inj_taken,
    input logic                                     bx_column_capture,
    input pix_bcast_t                               bx_column_bcast,
    input pix_bx_trig_t                             bx_trigger_req,
    input pix_trig_grant_t                          trigger_bx_grant,
    input pix_column_count_t [     PIX_COLUMNS-1:0] column_bx_count,
    input logic                                     bx_regs_strobe_err,
    input logic              [PIX_LOST_COUNT_W-1:0] bx_regs_hits_lost,
    input logic                                     bx_regs_busy,

    // internal state
    input logic                       strobe_s1,
    input logic                       waiting_pop,
    input logic [PENDING_COUNT_W-1:0] waiting_count_q,
    input logic                       lost_valid_s2,
    input logic                       write_pending_q,
    input logic                       write_go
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

  // Checks that look back wait out the stages after each reset, because the
  // cycle in which reset falls can be sampled before it.
  logic [3:0] settle_q;
  logic       settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (settle_q != '1) begin
      settle_q <= settle_q + 4'd1;
    end
  end

  assign settled = settle_q > 4'(PIX_BX_BCAST_STAGES);

  localparam int unsigned GAP_W = 8;
  localparam logic [GAP_W-1:0] GAP_NOMINAL = GAP_W'(PIX_XING_CYCLES);
  localparam int unsigned REQ = PIX_BX_REQ_STAGES;
  localparam int unsigned BCAST = PIX_BX_BCAST_STAGES;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);

  // ==========================================================================
  // Reference crossing state
  // ==========================================================================
  // Written from the decisions alone: the spacing rule, the tick and BCID,
  // the injection pulse and the ring entries with their lost bits.
  logic                       started_q;
  logic [          GAP_W-1:0] since_q;
  logic                       early_q;
  logic                       applied;
  logic                       early;
  logic                       late;
  logic [     PIX_TICK_W-1:0] tick_q;
  logic [     PIX_BCID_W-1:0] bcid_q;
  logic [     PIX_BCID_W-1:0] bcid;
  logic [PIX_INJ_WIDTH_W-1:0] pulse_left_q;
  logic                       pulse;

  // A strobe in reset is no strobe, although the capture may follow it.
  assign applied = rst_n && bx_strobe && (!started_q || since_q >= GAP_NOMINAL);
  assign early   = rst_n && bx_strobe && !applied;
  assign late    = applied && started_q && since_q > GAP_NOMINAL;
  assign bcid    = bcr ? '0 : bcid_q;
  assign pulse   = regs_bx_config.inj_start || (pulse_left_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q    <= 1'b0;
      since_q      <= '0;
      early_q      <= 1'b0;
      tick_q       <= '0;
      bcid_q       <= '0;
      pulse_left_q <= '0;
    end else begin
      if (applied) begin
        started_q <= 1'b1;
        since_q   <= GAP_W'(1);
        early_q   <= 1'b0;
        tick_q    <= tick_q + PIX_TICK_W'(1);
        bcid_q    <= bcid + PIX_BCID_W'(1);
        if (regs_bx_config.inj_start) begin
          pulse_left_q <= regs_bx_config.inj_width - PIX_INJ_WIDTH_W'(1);
        end else if (pulse_left_q != '0) begin
          pulse_left_q <= pulse_left_q - PIX_INJ_WIDTH_W'(1);
        end
      end else if (since_q != '1) begin
        since_q <= since_q + GAP_W'(1);
      end
      if (early) begin
        early_q <= 1'b1;
      end
    end
  end

  // ring entries, each with the lost bit of its crossing once that is back
  pix_ring_t                      ring_mem       [PIX_RING_DEPTH];
  logic      [PIX_RING_DEPTH-1:0] ring_written_q;
  logic      [    PIX_TICK_W-1:0] queue_mem      [   QUEUE_DEPTH];
  logic      [   QUEUE_PTR_W-1:0] queue_write_q;
  logic      [   QUEUE_PTR_W-1:0] queue_read_q;
  logic      [     QUEUE_PTR_W:0] queue_count_q;
  logic                           count_valid;
  logic                           count_lost;
  logic      [    PIX_TICK_W-1:0] read_tick;
  pix_ring_t                      expected_ring;

  assign count_valid = column_bx_count[0].valid;
  assign read_tick = tick_q - regs_bx_config.latency;
  assign expected_ring = ring_written_q[read_tick] ? ring_mem[read_tick] : '0;

  always_comb begin
    count_lost = 1'b0;
    for (int column = 0; column < PIX_COLUMNS; column++) begin
      count_lost = count_lost || (column_bx_count[column].lost != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_written_q <= '0;
      queue_write_q  <= '0;
      queue_read_q   <= '0;
      queue_count_q  <= '0;
    end else begin
      if (applied) begin
        queue_write_q <= queue_write_q + QUEUE_PTR_W'(1);
      end
      if (count_valid && queue_count_q != '0) begin
        queue_read_q <= queue_read_q + QUEUE_PTR_W'(1);
        ring_written_q[queue_mem[queue_read_q]] <= 1'b1;
      end
      queue_count_q <= queue_count_q + (QUEUE_PTR_W + 1)'(applied) -
          (QUEUE_PTR_W + 1)'(count_valid && queue_count_q != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (applied) begin
      queue_mem[queue_write_q] <= tick_q;
      ring_mem[tick_q] <= '{
          bcid: bcid,
          lost: 1'b0,
          injected: regs_bx_config.inj_start,
          inj_trig: regs_bx_config.inj_start && regs_bx_config.inj_trig
      };
    end
    if (count_valid && queue_count_q != '0) begin
      ring_mem[queue_mem[queue_read_q]].lost <= count_lost;
    end
  end

  // ==========================================================================
  // Strobe check
  // ==========================================================================
  ast_capture :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rst_n |-> bx_column_capture == applied)
  else
    $error(
        "capture %0d where the spacing rule gives %0d",
        $sampled(
            bx_column_capture
        ),
        $sampled(
            applied
        )
    );

  ast_strobe_err :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled) bx_regs_strobe_err == $past(
      early || late
  ))
  else $error("strobe error flag against the spacing rule");

  ast_inj_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
      bx_regs_inj_taken == (applied && regs_bx_config.inj_start))
  else $error("injection taken without an applied strobe");

  // ==========================================================================
  // Trigger request
  // ==========================================================================
  ast_req_timing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled) $past(
      applied, REQ
  ) |-> bx_trigger_req.strobe)
  else $error("no request %0d cycles after an applied strobe", REQ);

  ast_req_only :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
      bx_trigger_req.strobe |-> $past(
      applied, REQ
  ))
  else $error("request without an applied strobe");

  ast_req_ring :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled) $past(
      applied, REQ
  ) |-> bx_trigger_req.ring == $past(
      expected_ring, REQ
  ))
  else
    $error("ring entry %h, expected %h", $sampled(bx_trigger_req.ring), $past(expected_ring, REQ));

  ast_req_trigger :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled) $past(
      applied, REQ
  ) |-> bx_trigger_req.trigger == $past(
      (trig && regs_bx_config.trig_en) || expected_ring.inj_trig, REQ
  ))
  else $error("trigger request against trig and the injection trigger");

  ast_req_ecr :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled) $past(
      applied, REQ
  ) |-> bx_trigger_req.ecr == $past(
      ecr, REQ
  ))
  else $error("ecr lost on its way to the request");

  ast_req_strobe_err :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled) $past(
      applied, REQ
  ) |-> bx_trigger_req.strobe_err == $past(
      late || early_q, REQ
  ))
  else $error("strobe error of the request against the spacing rule");

  // ==========================================================================
  // Broadcast
  // ==========================================================================
  ast_bcast_timing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
      bx_column_bcast.strobe.strobe == $past(
      applied, BCAST
  ))
  else $error("broadcast strobe not %0d cycles after an applied strobe", BCAST);

  ast_bcast_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
      bx_column_bcast.strobe.strobe |-> bx_column_bcast.strobe.tick == $past(
      tick_q, BCAST
  ) && bx_column_bcast.strobe.expiry == $past(
      read_tick, BCAST
  ) && bx_column_bcast.strobe.enable == $past(
      regs_bx_config.enable, BCAST
  ) && bx_column_bcast.strobe.inject == $past(
      pulse, BCAST
  ))
  else $error("broadcast tick, expiry, enable or inject differ from the strobe's");

  ast_bcast_accept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
      bx_column_bcast.strobe.strobe |-> bx_column_bcast.strobe.accept == $past(
      trigger_bx_grant.accept
  ) && (!bx_column_bcast.strobe.accept || bx_column_bcast.strobe.tag == $past(
      trigger_bx_grant.tag
  )))
  else $error("broadcast accept or tag differ from the grant");

  ast_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
      trigger_bx_grant.accept |-> $past(
      bx_trigger_req.strobe && bx_trigger_req.trigger
  ))
  else $error("grant without a trigger request");

  // ==========================================================================
  // Mask commands
  // ==========================================================================
  logic mask_given;
  logic mask_out;

  assign mask_given = regs_bx_mask.write || regs_bx_mask.read;
  assign mask_out   = bx_column_bcast.mask.write || bx_column_bcast.mask.read;

  ast_mask_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled) mask_given |=> !mask_given)
  else $error("mask commands in consecutive cycles");

  ast_mask_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
      !(regs_bx_mask.write && regs_bx_mask.read))
  else $error("mask command both write and read");

  ast_mask_after_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled) mask_given && !$past(
      applied
  ) |-> ##(BCAST-1) bx_column_bcast.mask == $past(
      regs_bx_mask, BCAST - 1
  ))
  else $error("mask command lost or late");

  ast_mask_after_strobe :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled) mask_given && $past(
      applied
  ) |-> ##BCAST bx_column_bcast.mask == $past(
      regs_bx_mask, BCAST
  ))
  else $error("mask command lost or late after a strobe");

  ast_mask_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
      !(mask_out && bx_column_bcast.strobe.strobe))
  else $error("mask command beside an applied strobe");

  // ==========================================================================
  // Column results and the ring write
  // ==========================================================================
  for (genvar column = 1; column < PIX_COLUMNS; column++) begin : g_aligned
    ast_count_aligned :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
        column_bx_count[column].valid == column_bx_count[0].valid &&
        (!column_bx_count[0].valid ||
         column_bx_count[column].accept == column_bx_count[0].accept))
    else $error("column %0d count out of step with column 0", column);
  end

  ast_count_for_strobe :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
      lost_valid_s2 |-> waiting_count_q != '0)
  else $error("column count with no crossing waiting for it");

  ast_waiting_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
      strobe_s1 |-> waiting_count_q != PENDING_COUNT_W'(PENDING_DEPTH))
  else $error("crossing dropped from the full lost-bit queue");

  ast_write_soon :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
      write_pending_q && !write_go |=> write_go)
  else $error("ring write held back for two cycles");

  ast_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
      write_pending_q && !write_go |-> !waiting_pop)
  else $error("ring write overtaken by the next one");

  logic [PIX_LOST_COUNT_W-1:0] lost_sum;

  always_comb begin
    lost_sum = '0;
    for (int column = 0; column < PIX_COLUMNS; column++) begin
      lost_sum = lost_sum + PIX_LOST_COUNT_W'(column_bx_count[column].lost);
    end
  end

  ast_hits_lost :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled) bx_regs_hits_lost == ($past(
      count_valid, 2
  ) ? $past(
      lost_sum, 2
  ) : '0))
  else $error("hits lost %0d against the column counts", $sampled(bx_regs_hits_lost));

  ast_busy_after_strobe :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
      applied && regs_bx_config.enable |=> bx_regs_busy)
  else $error("busy low after a strobe with ENABLE");

endmodule

bind vmt_pix_bx vmt_pix_bx_chk #(
    .PENDING_DEPTH  (PENDING_DEPTH),
    .PENDING_COUNT_W(PENDING_COUNT_W)
) u_bx_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .bx_strobe         (bx_strobe),
    .trig              (trig),
    .bcr               (bcr),
    .ecr               (ecr),
    .regs_bx_config    (regs_bx_config),
    .regs_bx_mask      (regs_bx_mask),
    .bx_regs_inj_taken (bx_regs_inj_taken),
    .bx_column_capture (bx_column_capture),
    .bx_column_bcast   (bx_column_bcast),
    .bx_trigger_req    (bx_trigger_req),
    .trigger_bx_grant  (trigger_bx_grant),
    .column_bx_count   (column_bx_count),
    .bx_regs_strobe_err(bx_regs_strobe_err),
    .bx_regs_hits_lost (bx_regs_hits_lost),
    .bx_regs_busy      (bx_regs_busy),
    .strobe_s1         (strobe_s1),
    .waiting_pop       (waiting_pop),
    .waiting_count_q   (waiting_count_q),
    .lost_valid_s2     (lost_valid_s2),
    .write_pending_q   (write_pending_q),
    .write_go          (write_go)
);
