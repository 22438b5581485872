// ============================================================================
// vmt_ident_compact.sv
// Candidate compaction into the crossing list
// ============================================================================

module vmt_ident_compact
  import vmt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // evaluator results, one phase per cycle
    input logic                 phase_valid_s5,
    input logic                 phase_last_s5,
    input logic  [NUM_EVAL-1:0] eval_compact_hit_s5,
    input cand_t [NUM_EVAL-1:0] eval_compact_cand_s5,

    // crossing fields, held until the list leaves
    /* verilator lint_off UNUSEDSIGNAL */
    // the resync tag is not part of the list
    input xing_t             align_ident_xing_s8,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  [CAP_W-1:0] cap_s8,

    // candidate list
    output logic       ident_disp_valid,
    output cand_list_t ident_disp_list
);

  localparam int unsigned PHASE_COUNT_W = $clog2(NUM_EVAL + 1);
  localparam int unsigned PREFIX_STEPS = $clog2(NUM_EVAL);

  typedef logic [PHASE_COUNT_W-1:0] phase_count_t;

  // ==========================================================================
  // Stage 6: prefix counts
  // ==========================================================================

  // Kogge-Stone running sum, five levels of five-bit adds.
  phase_count_t [NUM_EVAL-1:0] inclusive_s5;

  always_comb begin
    phase_count_t [NUM_EVAL-1:0] level_sum;
    for (int eval = 0; eval < NUM_EVAL; eval++) begin
      level_sum[eval] = phase_count_t'(eval_compact_hit_s5[eval]);
    end
    for (int step = 0; step < PREFIX_STEPS; step++) begin
      for (int eval = NUM_EVAL - 1; eval >= (1 << step); eval--) begin
        level_sum[eval] = level_sum[eval] + level_sum[eval-(1<<step)];
      end
    end
    inclusive_s5 = level_sum;
  end

  logic                        valid_s6;
  logic                        last_s6;
  logic         [NUM_EVAL-1:0] hit_s6;
  cand_t        [NUM_EVAL-1:0] cand_s6;
  phase_count_t [NUM_EVAL-1:0] position_s6;
  phase_count_t                total_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= phase_valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (phase_valid_s5) begin
      last_s6  <= phase_last_s5;
      hit_s6   <= eval_compact_hit_s5;
      cand_s6  <= eval_compact_cand_s5;
      total_s6 <= inclusive_s5[NUM_EVAL-1];
      for (int eval = 0; eval < NUM_EVAL; eval++) begin
        position_s6[eval] <= inclusive_s5[eval] - phase_count_t'(eval_compact_hit_s5[eval]);
      end
    end
  end

  // ==========================================================================
  // Stage 7: phase list
  // ==========================================================================
  cand_t [MAX_CAND-1:0] local_s6;

  // Candidate e can only land in entries 0 to e.
  always_comb begin
    local_s6 = '0;
    for (int entry = 0; entry < MAX_CAND; entry++) begin
      for (int eval = entry; eval < NUM_EVAL; eval++) begin
        if (hit_s6[eval] && (position_s6[eval] == phase_count_t'(entry))) begin
          local_s6[entry] = local_s6[entry] | cand_s6[eval];
        end
      end
    end
  end

  logic                        valid_s7;
  logic                        last_s7;
  cand_t        [MAX_CAND-1:0] local_s7;
  phase_count_t                total_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
    end else begin
      valid_s7 <= valid_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6) begin
      last_s7  <= last_s6;
      local_s7 <= local_s6;
      total_s7 <= total_s6;
    end
  end

  // ==========================================================================
  // Stage 8: append to the crossing list
  // ==========================================================================

  // The accumulators clear as the list leaves, which is at least two cycles
  // before the first phase of the next crossing arrives.
  cand_t [    MAX_CAND-1:0] list_s8;
  logic  [CAND_COUNT_W-1:0] count_s8;
  logic  [    CAND_N_W-1:0] fill_s8;
  logic                     done_s8;

  logic  [CAND_COUNT_W-1:0] count_s7;
  cand_t [    MAX_CAND-1:0] list_s7;

  always_comb begin
    count_s7 = count_s8 + CAND_COUNT_W'(total_s7);
    list_s7  = list_s8;
    for (int entry = 0; entry < MAX_CAND; entry++) begin
      for (int shift = 0; shift <= entry; shift++) begin
        if (fill_s8 == CAND_N_W'(shift)) begin
          list_s7[entry] = list_s7[entry] | local_s7[entry-shift];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_s8  <= 1'b0;
      list_s8  <= '0;
      count_s8 <= '0;
      fill_s8  <= '0;
    end else begin
      done_s8 <= valid_s7 && last_s7;
      if (done_s8) begin
        list_s8  <= '0;
        count_s8 <= '0;
        fill_s8  <= '0;
      end else if (valid_s7) begin
        list_s8 <= list_s7;
        count_s8 <= count_s7;
        fill_s8 <= (count_s7 > CAND_COUNT_W'(MAX_CAND)) ? CAND_N_W'(MAX_CAND) : CAND_N_W'(count_s7);
      end
    end
  end

  // ==========================================================================
  // Stage 9: list out
  // ==========================================================================
  logic reject_s8;

  assign reject_s8 = (count_s8 > CAND_COUNT_W'(cap_s8)) || align_ident_xing_s8.sync_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ident_disp_valid <= 1'b0;
    end else begin
      ident_disp_valid <= done_s8;
    end
  end

  always_ff @(posedge clk) begin
    if (done_s8) begin
      ident_disp_list.cand     <= reject_s8 ? '0 : list_s8;
      ident_disp_list.n        <= reject_s8 ? '0 : fill_s8;
      ident_disp_list.count    <= count_s8;
      ident_disp_list.overflow <= count_s8 > CAND_COUNT_W'(cap_s8);
      ident_disp_list.sync_err <= align_ident_xing_s8.sync_err;
      ident_disp_list.bank     <= align_ident_xing_s8.bank;
      ident_disp_list.lut_bank <= align_ident_xing_s8.lut_bank;
      ident_disp_list.ts       <= align_ident_xing_s8.ts;
      ident_disp_list.id       <= align_ident_xing_s8.id;
    end
  end

endmodule
