// ============================================================================
// vmt_decision.sv
// Decision builder, ring, deadlines and word output
// ============================================================================

module vmt_decision
  import vmt_pkg::*;
#(
    parameter  int unsigned NUM_RING  = NUM_IDS,
    parameter  int unsigned RING_ID_W = ID_W,
    localparam int unsigned NUM_BANKS = 2
) (
    input logic            clk,
    input logic            rst_n,
    input logic [TS_W-1:0] now,

    // Only the latency, threshold and mode of each bank are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_bank_t [NUM_BANKS-1:0] regs_dec_cfg_bank,
    /* verilator lint_on UNUSEDSIGNAL */

    // crossing opens
    input logic  align_dec_valid,
    input xing_t align_dec_xing,

    // count words and results
    input logic        disp_dec_count_valid,
    // The reserved bits of the count word are zero.
    /* verilator lint_off UNUSEDSIGNAL */
    input count_word_t disp_dec_count,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        pool_dec_valid,
    input result_t     pool_dec_result,

    // reply events from the gatherer
    input logic [     NUM_RING-1:0] gath_dec_mismatch,
    input logic [NUM_REQ_LANES-1:0] gath_dec_late,
    input logic [     NUM_RING-1:0] gath_dec_waiting,

    // decision word
    output logic      dec_valid,
    output dec_word_t dec_data,

    // open vector, close and abort
    output logic [ NUM_RING-1:0] dec_all_open,
    output logic                 dec_disp_close_valid,
    output logic [RING_ID_W-1:0] dec_disp_close_id,
    output logic                 dec_all_abort_valid,
    output logic [RING_ID_W-1:0] dec_all_abort_id,

    // in-flight status
    output logic [NUM_BANKS-1:0] dec_regs_bank_busy,
    output logic [NUM_BANKS-1:0] dec_regs_lut_busy,

    // output spy row
    output logic     dec_spy_row_valid,
    output logic     dec_spy_row_record,
    output out_row_t dec_spy_row
);

  // At the longest latency at most 52 crossings are open at once, so 64
  // entries hold every open crossing. A smaller ring bounds it further.
  localparam int unsigned QUEUE_DEPTH = (NUM_RING < 64) ? NUM_RING : 64;
  localparam int unsigned LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned DUE_LEAD = 2;  // head compared at d - 2
  localparam int unsigned INFLIGHT_W = RING_ID_W + 2;
  localparam logic [CAND_N_W-1:0] RESULTS_MAX = '1;

  if (NUM_RING != (1 << RING_ID_W) || RING_ID_W > ID_W) begin : g_ring_check
    $error("vmt_decision: NUM_RING must be 2**RING_ID_W with RING_ID_W <= ID_W");
  end

  // The word pipeline below runs exactly DEADLINE_D stages past the deadline.
  if (DEADLINE_D != 4) begin : g_depth_check
    $error("vmt_decision: word pipeline is built for DEADLINE_D = 4");
  end

  // ==========================================================================
  // Slot and stage records
  // ==========================================================================
  typedef struct packed {
    logic bank;
    logic lut_bank;
    logic sync_err;
    logic resync;
  } slot_tags_t;

  typedef struct packed {
    logic                seen;
    logic                busy;
    logic                overflow;
    logic                sync;
    logic [CAND_N_W-1:0] n;
  } slot_count_t;

  typedef struct packed {
    logic            track;
    logic [PT_W-1:0] pt1;
    logic [PT_W-1:0] pt2;
  } slot_pt_t;

  typedef struct packed {
    logic [RING_ID_W-1:0] slot;
    logic [PT_W-1:0]      pt1;
    logic [PT_W-1:0]      pt2;
    logic                 track;
  } merge_t;

  // ring contents at d + 1 with the reply events of that cycle
  typedef struct packed {
    logic [RING_ID_W-1:0] slot;
    slot_tags_t           tags;
    slot_count_t          count;
    logic [CAND_N_W-1:0]  results;
    slot_pt_t             pt;
    logic                 timeout;
    logic                 missing;
    logic                 mismatch;
    logic                 late;
  } gather_t;

  // flags and threshold test at d + 2
  typedef struct packed {
    logic [RING_ID_W-1:0] slot;
    slot_tags_t           tags;
    slot_count_t          count;
    logic [CAND_N_W-1:0]  results;
    slot_pt_t             pt;
    logic [NUM_FLAGS-1:0] flags;
    logic                 rejected;
    logic                 above;
    logic                 record;
  } judge_t;

  // ==========================================================================
  // Input decode
  // ==========================================================================
  logic [RING_ID_W-1:0] open_slot;
  logic [RING_ID_W-1:0] count_slot;
  logic [RING_ID_W-1:0] result_slot;
  logic [    LAT_W-1:0] open_latency;
  logic [     TS_W-1:0] open_due_time;

  assign open_slot     = align_dec_xing.id[RING_ID_W-1:0];
  assign count_slot    = disp_dec_count.id[RING_ID_W-1:0];
  assign result_slot   = pool_dec_result.id[RING_ID_W-1:0];
  assign open_latency  = regs_dec_cfg_bank[align_dec_xing.bank].latency;
  assign open_due_time = align_dec_xing.ts + TS_W'(open_latency) - TS_W'(DEADLINE_D + DUE_LEAD);

  // ==========================================================================
  // Release queue
  // ==========================================================================
  logic [RING_ID_W-1:0] queue_head_slot;
  logic                 queue_head_due;
  logic                 queue_pop;

  // Fill state and head time are watched by the bound checkers only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 queue_head_valid;
  logic [     TS_W-1:0] queue_head_time;
  logic                 queue_full;
  logic [  LEVEL_W-1:0] queue_level;
  /* verilator lint_on UNUSEDSIGNAL */

  vmt_decision_queue #(
      .DEPTH (QUEUE_DEPTH),
      .SLOT_W(RING_ID_W),
      .TIME_W(TS_W)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(align_dec_valid),
      .push_slot (open_slot),
      .push_time (open_due_time),
      .pop       (queue_pop),
      .now       (now),
      .head_valid(queue_head_valid),
      .head_slot (queue_head_slot),
      .head_time (queue_head_time),
      .head_due  (queue_head_due),
      .full      (queue_full),
      .level     (queue_level)
  );

  assign queue_pop = queue_head_due;

  // ==========================================================================
  // Deadline stages d - 1 and d
  // ==========================================================================
  logic                 due_valid_s1;
  logic [RING_ID_W-1:0] due_slot_s1;
  logic                 due_complete_s1;
  logic                 due_valid_s2;
  logic [RING_ID_W-1:0] due_slot_s2;
  logic                 due_timeout_s2;
  logic                 due_valid_s3;
  logic [RING_ID_W-1:0] due_slot_s3;
  logic                 due_timeout_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_valid_s1 <= 1'b0;
      due_valid_s2 <= 1'b0;
      due_valid_s3 <= 1'b0;
    end else begin
      due_valid_s1 <= queue_pop;
      due_valid_s2 <= due_valid_s1;
      due_valid_s3 <= due_valid_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_slot_s1 <= '0;
    end else if (queue_pop) begin
      due_slot_s1 <= queue_head_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_slot_s2    <= '0;
      due_timeout_s2 <= 1'b0;
    end else if (due_valid_s1) begin
      due_slot_s2    <= due_slot_s1;
      due_timeout_s2 <= !due_complete_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_slot_s3    <= '0;
      due_timeout_s3 <= 1'b0;
    end else if (due_valid_s2) begin
      due_slot_s3    <= due_slot_s2;
      due_timeout_s3 <= due_timeout_s2;
    end
  end

  // abort broadcast in cycle d
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_all_abort_valid <= 1'b0;
    end else begin
      dec_all_abort_valid <= due_valid_s1 && !due_complete_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_all_abort_id <= '0;
    end else if (due_valid_s1) begin
      dec_all_abort_id <= due_slot_s1;
    end
  end

  // ==========================================================================
  // Result merge stages
  // ==========================================================================
  // A result taken in cycle c reads its slot in c + 1 and is merged and
  // written in c + 2. The count of results is not delayed, because the abort
  // in cycle d needs results of d - 1. A result behind one for the same slot
  // takes the merged value from the write stage instead of the stale slot.
  logic     [NUM_RING-1:0] result_hit;
  logic                    result_valid_q;
  merge_t                  result_q;
  slot_pt_t                result_current;
  logic                    merge_valid_s1;
  merge_t                  merge_s1;
  slot_pt_t                merge_current;
  slot_pt_t                merge_next;
  slot_pt_t [NUM_RING-1:0] ring_pt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
      merge_valid_s1 <= 1'b0;
    end else begin
      result_valid_q <= |result_hit;
      merge_valid_s1 <= result_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= '0;
    end else if (pool_dec_valid) begin
      result_q <= '{
          slot: result_slot,
          pt1: pool_dec_result.pt1,
          pt2: pool_dec_result.pt2,
          track: (pool_dec_result.tracks != '0)
      };
    end
  end

  assign result_current = (merge_valid_s1 && (merge_s1.slot == result_q.slot)) ? merge_next :
                                                                                 ring_pt[result_q.slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_s1      <= '0;
      merge_current <= '0;
    end else if (result_valid_q) begin
      merge_s1      <= result_q;
      merge_current <= result_current;
    end
  end

  // top two of the slot pair and the result pair, each pair ordered
  always_comb begin
    merge_next.track = merge_current.track || merge_s1.track;
    if (merge_current.pt1 >= merge_s1.pt1) begin
      merge_next.pt1 = merge_current.pt1;
      merge_next.pt2 = (merge_current.pt2 >= merge_s1.pt1) ? merge_current.pt2 : merge_s1.pt1;
    end else begin
      merge_next.pt1 = merge_s1.pt1;
      merge_next.pt2 = (merge_current.pt1 >= merge_s1.pt2) ? merge_current.pt1 : merge_s1.pt2;
    end
  end

  // ==========================================================================
  // Ring
  // ==========================================================================
  logic        [NUM_RING-1:0]               ring_open;
  logic        [NUM_RING-1:0]               ring_mismatch;
  slot_tags_t  [NUM_RING-1:0]               ring_tags;
  slot_count_t [NUM_RING-1:0]               ring_count;
  slot_count_t [NUM_RING-1:0]               ring_count_next;
  logic        [NUM_RING-1:0][CAND_N_W-1:0] ring_results;
  logic        [NUM_RING-1:0][CAND_N_W-1:0] ring_results_next;
  logic        [NUM_RING-1:0]               open_hit;
  logic        [NUM_RING-1:0]               close_hit;
  logic        [NUM_RING-1:0]               count_hit;
  logic        [NUM_RING-1:0]               merge_hit;

  for (genvar s = 0; s < NUM_RING; s++) begin : g_slot

    assign open_hit[s]   = align_dec_valid && (open_slot == RING_ID_W'(s));
    assign close_hit[s]  = due_valid_s1 && (due_slot_s1 == RING_ID_W'(s));
    assign count_hit[s]  = disp_dec_count_valid && (count_slot == RING_ID_W'(s)) && ring_open[s];
    assign result_hit[s] = pool_dec_valid && (result_slot == RING_ID_W'(s)) && ring_open[s];
    assign merge_hit[s]  = merge_valid_s1 && (merge_s1.slot == RING_ID_W'(s));

    // open from t + 2 to d - 1
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_open[s] <= 1'b0;
      end else if (open_hit[s] || close_hit[s]) begin
        ring_open[s] <= open_hit[s];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_tags[s] <= '0;
      end else if (open_hit[s]) begin
        ring_tags[s] <= '{
            bank: align_dec_xing.bank,
            lut_bank: align_dec_xing.lut_bank,
            sync_err: align_dec_xing.sync_err,
            resync: align_dec_xing.resync
        };
      end
    end

    // count word
    always_comb begin
      ring_count_next[s] = ring_count[s];
      if (open_hit[s]) begin
        ring_count_next[s] = '0;
      end else if (count_hit[s]) begin
        ring_count_next[s] = '{
            seen: 1'b1,
            busy: disp_dec_count.busy,
            overflow: disp_dec_count.overflow,
            sync: disp_dec_count.sync,
            n: disp_dec_count.n
        };
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_count[s] <= '0;
      end else if (open_hit[s] || count_hit[s]) begin
        ring_count[s] <= ring_count_next[s];
      end
    end

    // results received, saturating
    always_comb begin
      ring_results_next[s] = ring_results[s];
      if (open_hit[s]) begin
        ring_results_next[s] = '0;
      end else if (result_hit[s] && ring_results[s] != RESULTS_MAX) begin
        ring_results_next[s] = ring_results[s] + CAND_N_W'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_results[s] <= '0;
      end else if (open_hit[s] || result_hit[s]) begin
        ring_results[s] <= ring_results_next[s];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_pt[s] <= '0;
      end else if (open_hit[s] || merge_hit[s]) begin
        ring_pt[s] <= open_hit[s] ? '0 : merge_next;
      end
    end

    // A mismatch in cycle t + 1 belongs to an earlier crossing, so the open
    // clears the flag and wins over a set in the same cycle.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_mismatch[s] <= 1'b0;
      end else if (open_hit[s] || gath_dec_mismatch[s]) begin
        ring_mismatch[s] <= !open_hit[s];
      end
    end

  end

  assign dec_all_open = ring_open;

  // The open bit of this slot drops at the end of the cycle.
  assign dec_disp_close_valid = due_valid_s1;
  assign dec_disp_close_id    = due_slot_s1;

  // Completion is taken from the next state of the due slot, so count words
  // and results of cycle d - 1 are seen by the abort flop of cycle d.
  logic                due_seen_next;
  logic [CAND_N_W-1:0] due_n_next;
  logic [CAND_N_W-1:0] due_results_next;

  assign due_seen_next    = ring_count_next[due_slot_s1].seen;
  assign due_n_next       = ring_count_next[due_slot_s1].n;
  assign due_results_next = ring_results_next[due_slot_s1];
  assign due_complete_s1  = due_seen_next && (due_results_next == due_n_next);

  // ==========================================================================
  // LATE events
  // ==========================================================================
  logic late_seen;
  logic late_pending;

  assign late_seen = |gath_dec_late;

  // events up to d + 1 go into the word of deadline d
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_pending <= 1'b0;
    end else if (late_seen || due_valid_s3) begin
      late_pending <= late_seen && !due_valid_s3;
    end
  end

  // ==========================================================================
  // Gather stage, d + 1
  // ==========================================================================
  // The slot is read at d + 1. A result taken at d - 1 is still in the merge
  // write stage then, so its merged value is taken from there. A reopen of
  // the slot can write it at the end of d + 1 at the earliest, so the read
  // still sees the closing crossing.
  logic     valid_s4;
  gather_t  gather_s4;
  logic     due_mismatch;
  logic     due_waiting;
  slot_pt_t due_pt;

  assign due_mismatch = ring_mismatch[due_slot_s3] || gath_dec_mismatch[due_slot_s3];
  assign due_waiting = gath_dec_waiting[due_slot_s3];
  assign due_pt       = (merge_valid_s1 && (merge_s1.slot == due_slot_s3)) ? merge_next :
                                                                             ring_pt[due_slot_s3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= due_valid_s3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_s4 <= '0;
    end else if (due_valid_s3) begin
      gather_s4 <= '{
          slot: due_slot_s3,
          tags: ring_tags[due_slot_s3],
          count: ring_count[due_slot_s3],
          results: ring_results[due_slot_s3],
          pt: due_pt,
          timeout: due_timeout_s3,
          missing: due_timeout_s3 && due_waiting,
          mismatch: due_mismatch,
          late: late_pending || late_seen
      };
    end
  end

  // ==========================================================================
  // Judge stage, d + 2
  // ==========================================================================
  logic                    valid_s5;
  judge_t                  judge_s5;
  logic    [     PT_W-1:0] judge_threshold;
  opmode_e                 judge_opmode;
  logic    [NUM_FLAGS-1:0] judge_flags;

  assign judge_threshold = regs_dec_cfg_bank[gather_s4.tags.bank].threshold;
  assign judge_opmode    = regs_dec_cfg_bank[gather_s4.tags.bank].opmode;

  always_comb begin
    judge_flags                = '0;
    judge_flags[FLAG_SYNC]     = gather_s4.tags.sync_err || gather_s4.count.sync;
    judge_flags[FLAG_OVERFLOW] = gather_s4.count.overflow;
    judge_flags[FLAG_BUSY]     = gather_s4.count.busy;
    judge_flags[FLAG_TIMEOUT]  = gather_s4.timeout;
    judge_flags[FLAG_MISSING]  = gather_s4.missing;
    judge_flags[FLAG_MISMATCH] = gather_s4.mismatch;
    judge_flags[FLAG_LATE]     = gather_s4.late;
    judge_flags[FLAG_RESYNC]   = gather_s4.tags.resync;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judge_s5 <= '0;
    end else if (valid_s4) begin
      judge_s5 <= '{
          slot: gather_s4.slot,
          tags: gather_s4.tags,
          count: gather_s4.count,
          results: gather_s4.results,
          pt: gather_s4.pt,
          flags: judge_flags,
          rejected:
          judge_flags[FLAG_SYNC]
          ||
          judge_flags[FLAG_OVERFLOW]
          ||
          judge_flags[FLAG_BUSY]
          ||
          judge_flags[FLAG_TIMEOUT],
          above: (gather_s4.pt.pt1 >= judge_threshold),
          record: (judge_opmode == OP_SPY) || (judge_opmode == OP_INJECT)
      };
    end
  end

  // ==========================================================================
  // Word stage, d + 3
  // ==========================================================================
  dec_word_t   word_next;
  count_word_t word_count;
  logic        out_bank;
  logic        out_lut_bank;

  always_comb begin
    word_next.id       = ID_W'(judge_s5.slot);
    word_next.flags    = judge_s5.flags;
    word_next.pt1      = judge_s5.rejected ? '0 : judge_s5.pt.pt1;
    word_next.pt2      = judge_s5.rejected ? '0 : judge_s5.pt.pt2;
    word_next.decision = !judge_s5.rejected && judge_s5.pt.track && judge_s5.above;
  end

  always_comb begin
    word_count = '0;
    if (judge_s5.count.seen) begin
      word_count.id       = ID_W'(judge_s5.slot);
      word_count.n        = judge_s5.count.n;
      word_count.sync     = judge_s5.count.sync;
      word_count.overflow = judge_s5.count.overflow;
      word_count.busy     = judge_s5.count.busy;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid         <= 1'b0;
      dec_spy_row_valid <= 1'b0;
    end else begin
      dec_valid         <= valid_s5;
      dec_spy_row_valid <= valid_s5;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_data           <= '0;
      dec_spy_row        <= '0;
      dec_spy_row_record <= 1'b0;
      out_bank           <= 1'b0;
      out_lut_bank       <= 1'b0;
    end else if (valid_s5) begin
      dec_data <= word_next;
      dec_spy_row <= '{
          reserved: '0,
          results: judge_s5.results,
          count: word_count,
          word: word_next
      };
      dec_spy_row_record <= judge_s5.record;
      out_bank <= judge_s5.tags.bank;
      out_lut_bank <= judge_s5.tags.lut_bank;
    end
  end

  // ==========================================================================
  // In-flight counters
  // ==========================================================================
  // Busy bits are decoded from the counters, so a bank is busy from t + 2 and
  // idle again in the cycle after its last word leaves.
  logic [NUM_BANKS-1:0][INFLIGHT_W-1:0] bank_inflight;
  logic [NUM_BANKS-1:0][INFLIGHT_W-1:0] lut_inflight;
  logic [NUM_BANKS-1:0]                 bank_inc;
  logic [NUM_BANKS-1:0]                 bank_dec;
  logic [NUM_BANKS-1:0]                 lut_inc;
  logic [NUM_BANKS-1:0]                 lut_dec;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank

    assign bank_inc[b] = align_dec_valid && (align_dec_xing.bank == 1'(b));
    assign bank_dec[b] = dec_valid && (out_bank == 1'(b));
    assign lut_inc[b]  = align_dec_valid && (align_dec_xing.lut_bank == 1'(b));
    assign lut_dec[b]  = dec_valid && (out_lut_bank == 1'(b));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_inflight[b] <= '0;
      end else if (bank_inc[b] != bank_dec[b]) begin
        bank_inflight[b] <= bank_inc[b] ? bank_inflight[b] + INFLIGHT_W'(1) :
                                          bank_inflight[b] - INFLIGHT_W'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lut_inflight[b] <= '0;
      end else if (lut_inc[b] != lut_dec[b]) begin
        lut_inflight[b] <= lut_inc[b] ? lut_inflight[b] + INFLIGHT_W'(1) :
                                        lut_inflight[b] - INFLIGHT_W'(1);
      end
    end

  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_busy
    assign dec_regs_bank_busy[b] = (bank_inflight[b] != '0);
    assign dec_regs_lut_busy[b]  = (lut_inflight[b] != '0);
  end

endmodule
