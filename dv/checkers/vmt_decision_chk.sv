// ============================================================================
// vmt_decision_chk.sv
// Ring, deadline and word assertions of the decision builder
// ============================================================================

module vmt_decision_chk
  import vmt_pkg::*;
#(
    parameter  int unsigned NUM_RING   = NUM_IDS,
    parameter  int unsigned RING_ID_W  = ID_W,
    parameter  int unsigned LEVEL_W    = 7,
    localparam int unsigned INFLIGHT_W = RING_ID_W + 2
) (
    input logic            clk,
    // The assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic            rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [TS_W-1:0] now,

    // Only some fields of each record are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_bank_t   [1:0] regs_dec_cfg_bank,
    input logic              align_dec_valid,
    input xing_t             align_dec_xing,
    input logic              disp_dec_count_valid,
    input count_word_t       disp_dec_count,
    input logic              pool_dec_valid,
    input result_t           pool_dec_result,

    input logic                      dec_valid,
    input dec_word_t                 dec_data,
    input logic      [ NUM_RING-1:0] dec_all_open,
    input logic                      dec_disp_close_valid,
    input logic      [RING_ID_W-1:0] dec_disp_close_id,
    input logic                      dec_all_abort_valid,
    input logic      [RING_ID_W-1:0] dec_all_abort_id,
    input logic                      dec_spy_row_valid,
    input out_row_t                  dec_spy_row,
    /* verilator lint_on UNUSEDSIGNAL */

    // internal state
    input logic                               queue_head_valid,
    input logic [   TS_W-1:0]                 queue_head_time,
    input logic                               queue_full,
    input logic [LEVEL_W-1:0]                 queue_level,
    input logic [        1:0]                 bank_dec,
    input logic [        1:0]                 lut_dec,
    input logic [        1:0][INFLIGHT_W-1:0] bank_inflight,
    input logic [        1:0][INFLIGHT_W-1:0] lut_inflight
);

  localparam logic [NUM_FLAGS-1:0] REJECT_MASK = NUM_FLAGS'(
      (1 << FLAG_SYNC) | (1 << FLAG_OVERFLOW) | (1 << FLAG_BUSY) | (1 << FLAG_TIMEOUT));

  // ==========================================================================
  // Reference ring
  // ==========================================================================
  // Each slot is live from its open until its deadline cycle d and accepts
  // count words and results from t + 2 to d - 1. The design pops its queue
  // at d - 2, so the queue holds the open slots less one that closes now.
  logic [ NUM_RING-1:0]               model_live;
  logic [ NUM_RING-1:0]               model_open;
  logic [ NUM_RING-1:0][    TS_W-1:0] model_deadline;
  logic [ NUM_RING-1:0]               model_seen;
  logic [ NUM_RING-1:0][CAND_N_W-1:0] model_n;
  logic [ NUM_RING-1:0][CAND_N_W+1:0] model_results;
  logic [RING_ID_W-1:0]               open_slot;
  logic [RING_ID_W-1:0]               count_slot;
  logic [RING_ID_W-1:0]               result_slot;
  logic [     TS_W-1:0]               open_deadline;
  logic                               due_valid;
  logic [RING_ID_W-1:0]               due_slot;
  logic                               due_complete;
  logic                               closing;

  assign open_slot = align_dec_xing.id[RING_ID_W-1:0];
  assign count_slot = disp_dec_count.id[RING_ID_W-1:0];
  assign result_slot = pool_dec_result.id[RING_ID_W-1:0];
  assign open_deadline = align_dec_xing.ts +
      TS_W'(regs_dec_cfg_bank[align_dec_xing.bank].latency) - TS_W'(DEADLINE_D);

  always_comb begin
    due_valid = 1'b0;
    due_slot  = '0;
    closing   = 1'b0;
    for (int s = 0; s < NUM_RING; s++) begin
      if (model_live[s] && model_deadline[s] == now) begin
        due_valid = 1'b1;
        due_slot  = RING_ID_W'(s);
      end
      if (model_open[s] && model_deadline[s] == now + TS_W'(1)) begin
        closing = 1'b1;
      end
    end
  end

  assign due_complete = model_seen[due_slot] &&
      (model_results[due_slot] == (CAND_N_W + 2)'(model_n[due_slot]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_live     <= '0;
      model_open     <= '0;
      model_deadline <= '0;
      model_seen     <= '0;
      model_n        <= '0;
      model_results  <= '0;
    end else begin
      for (int s = 0; s < NUM_RING; s++) begin
        if (model_live[s] && model_deadline[s] == now) begin
          model_live[s] <= 1'b0;
        end
        if (model_open[s] && model_deadline[s] == now + TS_W'(1)) begin
          model_open[s] <= 1'b0;
        end
      end
      if (disp_dec_count_valid && model_open[count_slot]) begin
        model_seen[count_slot] <= 1'b1;
        model_n[count_slot]    <= disp_dec_count.n;
      end
      if (pool_dec_valid && model_open[result_slot]) begin
        model_results[result_slot] <= model_results[result_slot] + 1'b1;
      end
      if (align_dec_valid) begin
        model_live[open_slot]     <= 1'b1;
        model_open[open_slot]     <= 1'b1;
        model_deadline[open_slot] <= open_deadline;
        model_seen[open_slot]     <= 1'b0;
        model_n[open_slot]        <= '0;
        model_results[open_slot]  <= '0;
      end
    end
  end

  // due crossings four cycles on, when their words must leave
  logic [DEADLINE_D-1:0]                due_valid_line;
  logic [DEADLINE_D-1:0][RING_ID_W-1:0] due_slot_line;
  logic [DEADLINE_D-1:0]                due_timeout_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_valid_line   <= '0;
      due_slot_line    <= '0;
      due_timeout_line <= '0;
    end else begin
      due_valid_line   <= {due_valid_line[DEADLINE_D-2:0], due_valid};
      due_slot_line    <= {due_slot_line[DEADLINE_D-2:0], due_slot};
      due_timeout_line <= {due_timeout_line[DEADLINE_D-2:0], !due_complete};
    end
  end

  // ==========================================================================
  // Opens and the open vector
  // ==========================================================================
  logic            last_valid;
  logic [TS_W-1:0] last_deadline;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid    <= 1'b0;
      last_deadline <= '0;
    end else if (align_dec_valid) begin
      last_valid    <= 1'b1;
      last_deadline <= open_deadline;
    end
  end

  // Words leave in crossing order only while deadlines increase. A distance
  // of 4,096 or more cycles between opens is outside this check.
  ast_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_dec_valid && last_valid && model_live != '0 |->
          (open_deadline - last_deadline) != '0 &&
          (open_deadline - last_deadline) <= TS_W'(LAT_MAX))
  else $error("crossing %0d opened with a deadline before its predecessor", open_slot);

  ast_no_reopen :
  assert property (@(posedge clk) disable iff (!rst_n) align_dec_valid |-> !model_live[open_slot])
  else $error("slot %0d reopened while open", open_slot);

  ast_open_vector :
  assert property (@(posedge clk) disable iff (!rst_n) dec_all_open == model_open)
  else $error("open vector differs from the reference ring");

  // The close announced in a cycle is the only open bit that drops after it.
  ast_close_drops :
  assert property (@(posedge clk) disable iff (!rst_n) dec_disp_close_valid |=> !dec_all_open[$past(
      dec_disp_close_id
  )])
  else $error("slot %0d still open after its close", $past(dec_disp_close_id));

  for (genvar s = 0; s < NUM_RING; s++) begin : g_close
    ast_close_announced :
    assert property (@(posedge clk) disable iff (!rst_n)
        dec_all_open[s] && !(dec_disp_close_valid && dec_disp_close_id == RING_ID_W'(s)) |=>
            dec_all_open[s])
    else $error("slot %0d closed without its close", s);
  end

  ast_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) align_dec_valid |-> !queue_full)
  else $error("release queue full at an open");

  ast_queue_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(queue_level) + 32'(closing) == $countones(
      model_open
  ))
  else $error("release queue holds %0d crossings", queue_level);

  ast_queue_head_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_head_valid |-> (queue_head_time - now) <= TS_W'(LAT_MAX))
  else $error("release queue head passed its deadline");

  // ==========================================================================
  // Abort
  // ==========================================================================
  ast_abort_at_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_all_abort_valid |-> due_valid && !due_complete && dec_all_abort_id == due_slot)
  else $error("abort of slot %0d outside the deadline of an incomplete crossing", dec_all_abort_id);

  ast_abort_on_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
      due_valid && !due_complete |-> dec_all_abort_valid)
  else $error("incomplete slot %0d not aborted at its deadline", due_slot);

  // ==========================================================================
  // Words
  // ==========================================================================
  ast_word_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      due_valid_line[DEADLINE_D-1] |-> dec_valid &&
          dec_data.id == ID_W'(due_slot_line[DEADLINE_D-1]))
  else $error("word of slot %0d missing at its release", $sampled(due_slot_line[DEADLINE_D-1]));

  ast_word_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> due_valid_line[DEADLINE_D-1])
  else $error("word of id %0d without a crossing due", $sampled(dec_data.id));

  ast_word_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid |-> dec_data.flags[FLAG_TIMEOUT] == due_timeout_line[DEADLINE_D-1])
  else $error("TIMEOUT of id %0d disagrees with the deadline check", dec_data.id);

  ast_pt_order :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> dec_data.pt1 >= dec_data.pt2)
  else $error("pt1 below pt2 in word of id %0d", dec_data.id);

  ast_rejected_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid && |(dec_data.flags & REJECT_MASK) |->
          dec_data.pt1 == '0 && dec_data.pt2 == '0 && !dec_data.decision)
  else $error("rejected word of id %0d carries pT or a decision", dec_data.id);

  ast_spy_row_valid :
  assert property (@(posedge clk) disable iff (!rst_n) dec_spy_row_valid == dec_valid)
  else $error("spy row valid differs from the word valid");

  ast_spy_row_word :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> dec_spy_row.word == dec_data)
  else $error("spy row differs from the decision word");

  // ==========================================================================
  // In-flight counters
  // ==========================================================================
  for (genvar b = 0; b < 2; b++) begin : g_bank
    ast_bank_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) bank_dec[b] |-> bank_inflight[b] != '0)
    else $error("bank %0d in-flight counter underflow", b);

    ast_lut_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) lut_dec[b] |-> lut_inflight[b] != '0)
    else $error("pT bank %0d in-flight counter underflow", b);
  end

endmodule
