// ============================================================================
// vmt_decision_props.sv
// Ring and abort proof of the decision builder
// ============================================================================

module vmt_decision_props
  import vmt_pkg::*;
#(
    parameter  int unsigned NUM_RING     = 4,
    parameter  int unsigned RING_ID_W    = 2,
    parameter  int unsigned QUEUE_DEPTH  = 4,
    localparam int unsigned PTR_W        = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1,
    localparam int unsigned LEVEL_W      = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned ENTRY_W      = RING_ID_W + TS_W,
    localparam int unsigned INFLIGHT_W   = RING_ID_W + 2,
    localparam int unsigned COUNT_VIEW_W = 8,
    localparam int unsigned TAGS_VIEW_W  = 4
) (
    input logic            clk,
    input logic            rst_n,
    input logic [TS_W-1:0] now,

    // Only the latency, threshold and mode of each bank are constrained.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_bank_t [1:0] regs_dec_cfg_bank,

    // inputs of the unit
    input logic                       align_dec_valid,
    input xing_t                      align_dec_xing,
    input logic                       disp_dec_count_valid,
    input count_word_t                disp_dec_count,
    input logic                       pool_dec_valid,
    input result_t                    pool_dec_result,
    input logic        [CAND_N_W-1:0] plan_n,

    // outputs of the unit
    input logic                      dec_valid,
    input dec_word_t                 dec_data,
    input logic      [ NUM_RING-1:0] dec_all_open,
    input logic                      dec_disp_close_valid,
    input logic      [RING_ID_W-1:0] dec_disp_close_id,
    input logic                      dec_all_abort_valid,
    input logic      [RING_ID_W-1:0] dec_all_abort_id,
    input logic      [          1:0] dec_regs_bank_busy,
    input logic      [          1:0] dec_regs_lut_busy,
    input logic                      dec_spy_row_valid,
    input out_row_t                  dec_spy_row,

    // ring
    input logic [NUM_RING-1:0][COUNT_VIEW_W-1:0] ring_count,
    input logic [NUM_RING-1:0][    CAND_N_W-1:0] ring_results,
    input logic [NUM_RING-1:0][ TAGS_VIEW_W-1:0] ring_tags,
    /* verilator lint_on UNUSEDSIGNAL */

    // release queue
    input logic [QUEUE_DEPTH-1:0][ENTRY_W-1:0] queue_entries,
    input logic [      PTR_W-1:0]              queue_read_ptr,
    input logic [      PTR_W-1:0]              queue_write_ptr,
    input logic [    LEVEL_W-1:0]              queue_level,
    input logic                                queue_head_valid,
    input logic [       TS_W-1:0]              queue_head_time,
    input logic                                queue_head_due,

    // deadline stages
    input logic                 due_valid_s1,
    input logic [RING_ID_W-1:0] due_slot_s1,
    input logic                 due_valid_s2,
    input logic [RING_ID_W-1:0] due_slot_s2,
    input logic                 due_timeout_s2,
    input logic                 due_valid_s3,
    input logic [RING_ID_W-1:0] due_slot_s3,
    input logic                 due_timeout_s3,

    // word stages
    input logic                 valid_s4,
    input logic [RING_ID_W-1:0] gather_slot,
    input logic                 gather_timeout,
    input logic                 gather_seen,
    input logic [ CAND_N_W-1:0] gather_n,
    input logic [ CAND_N_W-1:0] gather_results,
    input logic                 gather_bank,
    input logic                 gather_lut_bank,
    input logic                 valid_s5,
    input logic [RING_ID_W-1:0] judge_slot,
    input logic                 judge_timeout,
    input logic                 judge_seen,
    input logic [ CAND_N_W-1:0] judge_n,
    input logic [ CAND_N_W-1:0] judge_results,
    input logic                 judge_bank,
    input logic                 judge_lut_bank,
    input logic                 out_bank,
    input logic                 out_lut_bank,

    // in-flight counters
    input logic [1:0]                 bank_dec,
    input logic [1:0]                 lut_dec,
    input logic [1:0][INFLIGHT_W-1:0] bank_inflight,
    input logic [1:0][INFLIGHT_W-1:0] lut_inflight
);

  localparam logic [TS_W-1:0] LATENCY_MAX = TS_W'(LAT_MAX);
  localparam int unsigned LINE_D = DEADLINE_D;
  localparam int unsigned COUNT_W = RING_ID_W + 3;

  // The ring records of the unit, read through plain vectors.
  typedef struct packed {
    logic                seen;
    logic                busy;
    logic                overflow;
    logic                sync;
    logic [CAND_N_W-1:0] n;
  } count_view_t;

  typedef struct packed {
    logic bank;
    logic lut_bank;
    logic sync_err;
    logic resync;
  } tags_view_t;

  // ==========================================================================
  // Input decode
  // ==========================================================================
  logic [RING_ID_W-1:0] open_slot;
  logic [RING_ID_W-1:0] count_slot;
  logic [RING_ID_W-1:0] result_slot;
  logic [    LAT_W-1:0] open_latency;
  logic [     TS_W-1:0] open_deadline;
  logic [     TS_W-1:0] open_release;

  assign open_slot     = align_dec_xing.id[RING_ID_W-1:0];
  assign count_slot    = disp_dec_count.id[RING_ID_W-1:0];
  assign result_slot   = pool_dec_result.id[RING_ID_W-1:0];
  assign open_latency  = regs_dec_cfg_bank[align_dec_xing.bank].latency;
  assign open_release  = align_dec_xing.ts + TS_W'(open_latency);
  assign open_deadline = open_release - TS_W'(DEADLINE_D);

  // ==========================================================================
  // Reference ring
  // ==========================================================================
  // A crossing is live from t + 2 to its deadline d, and open from t + 2 to
  // d - 1. Count words and results may still come up to d + 1, because the
  // abort takes two cycles to clear the units behind the ring.
  logic [NUM_RING-1:0]               live;
  logic [NUM_RING-1:0]               open;
  logic [NUM_RING-1:0]               trailing;
  logic [NUM_RING-1:0][    TS_W-1:0] deadline;
  logic [NUM_RING-1:0]               bank;
  logic [NUM_RING-1:0]               lut_bank;
  logic [NUM_RING-1:0][CAND_N_W-1:0] planned;
  logic [NUM_RING-1:0]               count_sent;
  logic [NUM_RING-1:0][CAND_N_W-1:0] results_sent;
  logic [NUM_RING-1:0]               seen;
  logic [NUM_RING-1:0][CAND_N_W-1:0] count_n;
  logic [NUM_RING-1:0][CAND_N_W-1:0] results;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live         <= '0;
      open         <= '0;
      trailing     <= '0;
      deadline     <= '0;
      bank         <= '0;
      lut_bank     <= '0;
      planned      <= '0;
      count_sent   <= '0;
      results_sent <= '0;
      seen         <= '0;
      count_n      <= '0;
      results      <= '0;
    end else begin
      for (int s = 0; s < NUM_RING; s++) begin
        trailing[s] <= live[s] && (deadline[s] == now);
        if (live[s] && deadline[s] == now) begin
          live[s] <= 1'b0;
        end
        if (open[s] && deadline[s] == now + TS_W'(1)) begin
          open[s] <= 1'b0;
        end
      end

      if (disp_dec_count_valid) begin
        count_sent[count_slot] <= 1'b1;
        if (open[count_slot]) begin
          seen[count_slot]    <= 1'b1;
          count_n[count_slot] <= disp_dec_count.n;
        end
      end

      if (pool_dec_valid) begin
        results_sent[result_slot] <= results_sent[result_slot] + CAND_N_W'(1);
        if (open[result_slot]) begin
          results[result_slot] <= results[result_slot] + CAND_N_W'(1);
        end
      end

      if (align_dec_valid) begin
        live[open_slot]         <= 1'b1;
        open[open_slot]         <= 1'b1;
        deadline[open_slot]     <= open_deadline;
        bank[open_slot]         <= align_dec_xing.bank;
        lut_bank[open_slot]     <= align_dec_xing.lut_bank;
        planned[open_slot]      <= plan_n;
        count_sent[open_slot]   <= 1'b0;
        results_sent[open_slot] <= '0;
        seen[open_slot]         <= 1'b0;
        count_n[open_slot]      <= '0;
        results[open_slot]      <= '0;
      end
    end
  end

  // deadlines of this cycle and the next, at most one each
  logic                 due_valid;
  logic [RING_ID_W-1:0] due_slot;
  logic                 due_complete;
  logic                 near_valid;
  logic [RING_ID_W-1:0] near_slot;
  logic [ NUM_RING-1:0] queued;

  always_comb begin
    due_valid  = 1'b0;
    due_slot   = '0;
    near_valid = 1'b0;
    near_slot  = '0;
    for (int s = 0; s < NUM_RING; s++) begin
      queued[s] = live[s] && (deadline[s] - now) >= TS_W'(2);
      if (live[s] && deadline[s] == now) begin
        due_valid = 1'b1;
        due_slot  = RING_ID_W'(s);
      end
      if (live[s] && deadline[s] == now + TS_W'(1)) begin
        near_valid = 1'b1;
        near_slot  = RING_ID_W'(s);
      end
    end
  end

  assign due_complete = seen[due_slot] && (results[due_slot] == count_n[due_slot]);

  // ==========================================================================
  // Word line, deadline to release
  // ==========================================================================
  logic [LINE_D-1:0]                line_valid;
  logic [LINE_D-1:0][RING_ID_W-1:0] line_slot;
  logic [LINE_D-1:0]                line_timeout;
  logic [LINE_D-1:0]                line_seen;
  logic [LINE_D-1:0][ CAND_N_W-1:0] line_n;
  logic [LINE_D-1:0][ CAND_N_W-1:0] line_results;
  logic [LINE_D-1:0]                line_bank;
  logic [LINE_D-1:0]                line_lut_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid    <= '0;
      line_slot     <= '0;
      line_timeout  <= '0;
      line_seen     <= '0;
      line_n        <= '0;
      line_results  <= '0;
      line_bank     <= '0;
      line_lut_bank <= '0;
    end else begin
      line_valid    <= {line_valid[LINE_D-2:0], due_valid};
      line_slot     <= {line_slot[LINE_D-2:0], due_slot};
      line_timeout  <= {line_timeout[LINE_D-2:0], !due_complete};
      line_seen     <= {line_seen[LINE_D-2:0], seen[due_slot]};
      line_n        <= {line_n[LINE_D-2:0], count_n[due_slot]};
      line_results  <= {line_results[LINE_D-2:0], results[due_slot]};
      line_bank     <= {line_bank[LINE_D-2:0], bank[due_slot]};
      line_lut_bank <= {line_lut_bank[LINE_D-2:0], lut_bank[due_slot]};
    end
  end

  logic                 release_valid;
  logic [RING_ID_W-1:0] release_slot;

  assign release_valid = line_valid[LINE_D-1];
  assign release_slot  = line_slot[LINE_D-1];

  // ==========================================================================
  // Reference in-flight counts
  // ==========================================================================
  logic [1:0][COUNT_W-1:0] bank_count;
  logic [1:0][COUNT_W-1:0] lut_count;
  logic [1:0][COUNT_W-1:0] bank_held;
  logic [1:0][COUNT_W-1:0] lut_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_count <= '0;
      lut_count  <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        bank_count[b] <= bank_count[b]
            + COUNT_W'(align_dec_valid && align_dec_xing.bank == 1'(b))
            - COUNT_W'(release_valid && line_bank[LINE_D-1] == 1'(b));
        lut_count[b] <= lut_count[b]
            + COUNT_W'(align_dec_valid && align_dec_xing.lut_bank == 1'(b))
            - COUNT_W'(release_valid && line_lut_bank[LINE_D-1] == 1'(b));
      end
    end
  end

  // crossings of each bank held in the ring or the word line
  always_comb begin
    bank_held = '0;
    lut_held  = '0;
    for (int b = 0; b < 2; b++) begin
      for (int s = 0; s < NUM_RING; s++) begin
        bank_held[b] = bank_held[b] + COUNT_W'(live[s] && bank[s] == 1'(b));
        lut_held[b]  = lut_held[b] + COUNT_W'(live[s] && lut_bank[s] == 1'(b));
      end
      for (int k = 0; k < LINE_D; k++) begin
        bank_held[b] = bank_held[b] + COUNT_W'(line_valid[k] && line_bank[k] == 1'(b));
        lut_held[b]  = lut_held[b] + COUNT_W'(line_valid[k] && line_lut_bank[k] == 1'(b));
      end
    end
  end

  // ==========================================================================
  // Open history
  // ==========================================================================
  localparam int unsigned SINCE_W = $clog2(CYCLES_PER_XING);
  localparam logic [SINCE_W-1:0] SINCE_FULL = SINCE_W'(CYCLES_PER_XING - 1);

  logic [SINCE_W-1:0] since_open;
  logic               last_pending;
  logic [   TS_W-1:0] last_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_open   <= SINCE_FULL;
      last_pending <= 1'b0;
      last_release <= '0;
    end else if (align_dec_valid) begin
      since_open   <= '0;
      last_pending <= 1'b1;
      last_release <= open_release;
    end else begin
      if (since_open != SINCE_FULL) begin
        since_open <= since_open + SINCE_W'(1);
      end
      if (last_release == now) begin
        last_pending <= 1'b0;
      end
    end
  end

  // bank fields that the unit reads, and the previous cycle stamp
  logic    [     1:0][LAT_W-1:0] latency_last;
  logic    [     1:0][ PT_W-1:0] threshold_last;
  opmode_e [     1:0]            opmode_last;
  logic    [TS_W-1:0]            now_last;

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      latency_last[b]   <= regs_dec_cfg_bank[b].latency;
      threshold_last[b] <= regs_dec_cfg_bank[b].threshold;
      opmode_last[b]    <= regs_dec_cfg_bank[b].opmode;
    end
    now_last <= now;
  end

  // ==========================================================================
  // Release queue contents
  // ==========================================================================
  logic [QUEUE_DEPTH-1:0][RING_ID_W-1:0] entry_slot;
  logic [QUEUE_DEPTH-1:0][     TS_W-1:0] entry_ahead;
  logic [QUEUE_DEPTH-1:0]                entry_valid;
  logic [QUEUE_DEPTH-1:0]                entry_match;
  logic [   NUM_RING-1:0][  LEVEL_W-1:0] queue_copies;

  always_comb begin
    queue_copies = '0;
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      entry_valid[k] = LEVEL_W'(k) < queue_level;
      entry_slot[k] = queue_entries[PTR_W'(queue_read_ptr+PTR_W'(k))][ENTRY_W-1:TS_W];
      entry_ahead[k] = queue_entries[PTR_W'(queue_read_ptr+PTR_W'(k))][TS_W-1:0] - now;
      entry_match[k] = !entry_valid[k] || (queued[entry_slot[k]] &&
          entry_ahead[k] == deadline[entry_slot[k]] - now - TS_W'(2));
      if (entry_valid[k]) begin
        queue_copies[entry_slot[k]] = queue_copies[entry_slot[k]] + LEVEL_W'(1);
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The opens follow the alignment unit: one pop every ten cycles at most,
  // stamped with the pop cycle, release times increasing, and a slot reused
  // from the cycle after its deadline on. Identifiers are cut to the ring.
  // A bank changes only while no crossing of it is in flight, as a commit
  // does, and its latency is any from 64 to 511 cycles.
  logic cfg_settled;
  logic latency_legal;

  always_comb begin
    latency_legal = 1'b1;
    cfg_settled   = 1'b1;
    for (int b = 0; b < 2; b++) begin
      if (regs_dec_cfg_bank[b].latency < LAT_W'(LAT_MIN)) begin
        latency_legal = 1'b0;
      end
      if (bank_count[b] != '0 &&
          (regs_dec_cfg_bank[b].latency != latency_last[b] ||
           regs_dec_cfg_bank[b].threshold != threshold_last[b] ||
           regs_dec_cfg_bank[b].opmode != opmode_last[b])) begin
        cfg_settled = 1'b0;
      end
    end
  end

  // The proof needs one reset cycle at the start, which only an initial value
  // can give.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end
  /* verilator lint_on PROCASSINIT */

  always_comb begin
    assume (rst_n == started);
    assume (now == now_last + TS_W'(1) || !started);
    assume (latency_legal);
    assume (cfg_settled || !started);
    assume (plan_n <= CAND_N_W'(MAX_CAND));

    assume (rst_n || !(align_dec_valid || disp_dec_count_valid || pool_dec_valid));

    assume (!align_dec_valid || since_open == SINCE_FULL);
    assume (!align_dec_valid || align_dec_xing.ts == now - TS_W'(1));
    assume (!align_dec_valid || align_dec_xing.id[ID_W-1:RING_ID_W] == '0);
    assume (!align_dec_valid || !live[open_slot]);
    assume (!align_dec_valid || !last_pending ||
            (open_release - last_release != '0 && open_release - last_release <= LATENCY_MAX));

    assume (!disp_dec_count_valid ||
            ((live[count_slot] || trailing[count_slot]) && !count_sent[count_slot] &&
             disp_dec_count.n == planned[count_slot] && disp_dec_count.reserved == '0 &&
             disp_dec_count.id[ID_W-1:RING_ID_W] == '0));
    assume (!pool_dec_valid ||
            ((live[result_slot] || trailing[result_slot]) &&
             results_sent[result_slot] < planned[result_slot] &&
             pool_dec_result.id[ID_W-1:RING_ID_W] == '0));
  end

  // ==========================================================================
  // Ordering and words
  // ==========================================================================
  // Every opened crossing leaves one word at ts + L, and nothing else leaves.
  ast_word_on_time :
  assert property (@(posedge clk) !rst_n || !release_valid ||
      (dec_valid && dec_data.id == ID_W'(release_slot)));

  ast_word_expected :
  assert property (@(posedge clk) !rst_n || !dec_valid || release_valid);

  ast_word_timeout :
  assert property (@(posedge clk) !rst_n || !release_valid ||
      dec_data.flags[FLAG_TIMEOUT] == line_timeout[LINE_D-1]);

  // The word carries its own crossing's count word and result tally.
  ast_word_count :
  assert property (@(posedge clk) !rst_n || !release_valid ||
      (dec_spy_row_valid && dec_spy_row.count.n == (line_seen[LINE_D-1] ? line_n[LINE_D-1] : '0) &&
       dec_spy_row.count.id == (line_seen[LINE_D-1] ? ID_W'(release_slot) : '0) &&
       dec_spy_row.results == line_results[LINE_D-1]));

  // ==========================================================================
  // Exclusive ownership
  // ==========================================================================
  ast_open_free :
  assert property (@(posedge clk) !rst_n || !align_dec_valid ||
      (!dec_all_open[open_slot] && queue_copies[open_slot] == '0 &&
       !(due_valid_s1 && due_slot_s1 == open_slot) &&
       !(due_valid_s2 && due_slot_s2 == open_slot)));

  // ==========================================================================
  // Open vector and abort
  // ==========================================================================
  ast_open_vector :
  assert property (@(posedge clk) !rst_n || dec_all_open == open);

  ast_abort_exact :
  assert property (@(posedge clk) !rst_n || dec_all_abort_valid == (due_valid && !due_complete));

  ast_abort_id :
  assert property (@(posedge clk) !rst_n || !dec_all_abort_valid || dec_all_abort_id == due_slot);

  ast_close_exact :
  assert property (@(posedge clk) !rst_n || dec_disp_close_valid == near_valid);

  ast_close_id :
  assert property (@(posedge clk) !rst_n || !dec_disp_close_valid || dec_disp_close_id == near_slot);

  // ==========================================================================
  // Progress
  // ==========================================================================
  ast_queue_head_ahead :
  assert property (@(posedge clk) !rst_n || !queue_head_valid ||
      (queue_head_time - now) <= LATENCY_MAX);

  ast_queue_head_due :
  assert property (@(posedge clk) !rst_n ||
      queue_head_due == (queue_head_valid && queue_head_time == now));

  // ==========================================================================
  // In-flight counters
  // ==========================================================================
  for (genvar b = 0; b < 2; b++) begin : g_bank
    ast_bank_count :
    assert property (@(posedge clk) !rst_n || COUNT_W'(bank_inflight[b]) == bank_count[b]);

    ast_lut_count :
    assert property (@(posedge clk) !rst_n || COUNT_W'(lut_inflight[b]) == lut_count[b]);

    ast_bank_underflow :
    assert property (@(posedge clk) !rst_n || !bank_dec[b] || bank_inflight[b] != '0);

    ast_lut_underflow :
    assert property (@(posedge clk) !rst_n || !lut_dec[b] || lut_inflight[b] != '0);

    ast_bank_idle :
    assert property (@(posedge clk) !rst_n ||
        (dec_regs_bank_busy[b] == (bank_count[b] != '0) &&
         dec_regs_lut_busy[b] == (lut_count[b] != '0)));

    ast_bank_held :
    assert property (@(posedge clk) !rst_n ||
        (bank_count[b] == bank_held[b] && lut_count[b] == lut_held[b]));
  end

  // ==========================================================================
  // Ring and queue against the reference
  // ==========================================================================
  // These hold the state of every stage to the reference, so that the proof
  // closes by induction.
  for (genvar s = 0; s < NUM_RING; s++) begin : g_slot
    // Only the fields that the ring shares with the reference are compared.
    /* verilator lint_off UNUSEDSIGNAL */
    count_view_t count_view;
    tags_view_t  tags_view;
    /* verilator lint_on UNUSEDSIGNAL */

    assign count_view = ring_count[s];
    assign tags_view  = ring_tags[s];

    ast_slot_state :
    assert property (@(posedge clk) !rst_n ||
        (count_view.seen == seen[s] && count_view.n == count_n[s] &&
         ring_results[s] == results[s] && tags_view.bank == bank[s] &&
         tags_view.lut_bank == lut_bank[s]));

    ast_slot_flags :
    assert property (@(posedge clk) !rst_n ||
        ((!open[s] || live[s]) && (!trailing[s] || !live[s])));

    ast_slot_window :
    assert property (@(posedge clk) !rst_n || !live[s] ||
        ((deadline[s] - now) <= LATENCY_MAX && open[s] == (deadline[s] != now) && last_pending &&
         (last_release - deadline[s] - TS_W'(DEADLINE_D)) <= LATENCY_MAX));

    ast_queue_copies :
    assert property (@(posedge clk) !rst_n || queue_copies[s] == LEVEL_W'(queued[s]));
  end

  // at most one live crossing is at or next to its deadline
  logic [COUNT_W-1:0] due_hits;
  logic [COUNT_W-1:0] near_hits;

  always_comb begin
    due_hits  = '0;
    near_hits = '0;
    for (int s = 0; s < NUM_RING; s++) begin
      due_hits  = due_hits + COUNT_W'(live[s] && deadline[s] == now);
      near_hits = near_hits + COUNT_W'(live[s] && deadline[s] == now + TS_W'(1));
    end
  end

  ast_deadlines_apart :
  assert property (@(posedge clk) !rst_n || (due_hits <= COUNT_W'(1) && near_hits <= COUNT_W'(1)));

  ast_line_head :
  assert property (@(posedge clk) !rst_n || !line_valid[0] ||
      (trailing[line_slot[0]] && line_seen[0] == seen[line_slot[0]] &&
       line_n[0] == count_n[line_slot[0]] && line_results[0] == results[line_slot[0]] &&
       line_bank[0] == bank[line_slot[0]] && line_lut_bank[0] == lut_bank[line_slot[0]]));

  for (genvar k = 0; k < QUEUE_DEPTH; k++) begin : g_entry
    ast_entry_match :
    assert property (@(posedge clk) !rst_n || entry_match[k]);

    if (k + 1 < QUEUE_DEPTH) begin : g_next
      ast_entry_order :
      assert property (@(posedge clk) !rst_n || !entry_valid[k+1] ||
          entry_ahead[k+1] > entry_ahead[k]);
    end
  end

  ast_queue_level :
  assert property (@(posedge clk) !rst_n || 32'(queue_level) == $countones(queued));

  ast_queue_pointers :
  assert property (@(posedge clk) !rst_n ||
      queue_write_ptr == queue_read_ptr + PTR_W'(queue_level));

  ast_last_release :
  assert property (@(posedge clk) !rst_n || !last_pending || (last_release - now) <= LATENCY_MAX);

  // ==========================================================================
  // Word stages against the reference
  // ==========================================================================
  ast_stage_s1 :
  assert property (@(posedge clk) !rst_n ||
      (due_valid_s1 == near_valid && (!near_valid || due_slot_s1 == near_slot)));

  ast_stage_s2 :
  assert property (@(posedge clk) !rst_n ||
      (due_valid_s2 == due_valid &&
       (!due_valid || (due_slot_s2 == due_slot && due_timeout_s2 == !due_complete))));

  ast_stage_s3 :
  assert property (@(posedge clk) !rst_n ||
      (due_valid_s3 == line_valid[0] &&
       (!line_valid[0] || (due_slot_s3 == line_slot[0] && due_timeout_s3 == line_timeout[0]))));

  ast_stage_s4 :
  assert property (@(posedge clk) !rst_n ||
      (valid_s4 == line_valid[1] &&
       (!line_valid[1] ||
        (gather_slot == line_slot[1] && gather_timeout == line_timeout[1] &&
         gather_seen == line_seen[1] && gather_n == line_n[1] &&
         gather_results == line_results[1] && gather_bank == line_bank[1] &&
         gather_lut_bank == line_lut_bank[1]))));

  ast_stage_s5 :
  assert property (@(posedge clk) !rst_n ||
      (valid_s5 == line_valid[2] &&
       (!line_valid[2] ||
        (judge_slot == line_slot[2] && judge_timeout == line_timeout[2] &&
         judge_seen == line_seen[2] && judge_n == line_n[2] &&
         judge_results == line_results[2] && judge_bank == line_bank[2] &&
         judge_lut_bank == line_lut_bank[2]))));

  ast_stage_out :
  assert property (@(posedge clk) !rst_n || !release_valid ||
      (out_bank == line_bank[LINE_D-1] && out_lut_bank == line_lut_bank[LINE_D-1]));

  // ==========================================================================
  // Reachability
  // ==========================================================================
  // The cover task shows that the environment reaches the cases above.
  cov_word_complete :
  cover property (@(posedge clk) rst_n && dec_valid && !dec_data.flags[FLAG_TIMEOUT] &&
      dec_spy_row.results != '0);

  cov_abort :
  cover property (@(posedge clk) rst_n && dec_all_abort_valid && dec_spy_row.results == '0);

  cov_all_open :
  cover property (@(posedge clk) rst_n && open == '1);

  cov_reuse :
  cover property (@(posedge clk) rst_n && align_dec_valid && trailing[open_slot]);

  cov_words_adjacent :
  cover property (@(posedge clk) rst_n && release_valid && line_valid[LINE_D-2]);

  cov_bank_idle :
  cover property (@(posedge clk) rst_n && bank_dec[0] && bank_count[0] == COUNT_W'(1));

  // ==========================================================================
  // Reference model bounds
  // ==========================================================================
  // These concern the environment model only and have no simulation twin.
  for (genvar s = 0; s < NUM_RING; s++) begin : g_model
    ast_model_counts :
    assert property (@(posedge clk) !rst_n ||
        (results[s] <= results_sent[s] && results_sent[s] <= planned[s] &&
         planned[s] <= CAND_N_W'(MAX_CAND) && (!seen[s] || count_n[s] == planned[s]) &&
         (!seen[s] || count_sent[s])));
  end

endmodule
