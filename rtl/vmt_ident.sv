// ============================================================================
// vmt_ident.sv
// Identification array, 28 evaluators over eight phases
// ============================================================================

module vmt_ident
  import vmt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // aligned crossing
    input logic               align_ident_valid,
    input xing_t              align_ident_xing,
    input logic  [HITS_W-1:0] align_ident_hits,

    // configuration
    input cfg_bank_t [1:0] regs_ident_cfg_bank,
    input tbl_wr_t         regs_ident_tbl_wr,

    // candidate list
    output logic       ident_disp_valid,
    output cand_list_t ident_disp_list
);

  localparam int unsigned PHASE_W = $clog2(NUM_PHASES);
  localparam int unsigned EVAL_DEPTH = 4;  // stages s2 to s5

  // ==========================================================================
  // Held crossing
  // ==========================================================================

  // A sync error clears the held maps, so the crossing finds no candidate and
  // still runs through every phase at the normal latency. The last window
  // select reads the maps nine cycles after the crossing, one cycle before
  // the next crossing can replace them.
  logic   [HITS_W-1:0] align_ident_hits_s1;
  xing_t               align_ident_xing_s1;
  coinc_e              coinc_s1;
  logic   [ CAP_W-1:0] cap_s1;

  always_ff @(posedge clk) begin
    if (align_ident_valid) begin
      align_ident_hits_s1 <= align_ident_xing.sync_err ? '0 : align_ident_hits;
      align_ident_xing_s1 <= align_ident_xing;
      coinc_s1            <= regs_ident_cfg_bank[align_ident_xing.bank].coinc;
      cap_s1              <= regs_ident_cfg_bank[align_ident_xing.bank].cap;
    end
  end

  // ==========================================================================
  // Phase sequencer
  // ==========================================================================
  logic               phase_valid_s1;
  logic [PHASE_W-1:0] phase_s1;
  logic               phase_last_s1;

  assign phase_last_s1 = phase_s1 == PHASE_W'(NUM_PHASES - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_valid_s1 <= 1'b0;
      phase_s1       <= '0;
    end else if (align_ident_valid) begin
      phase_valid_s1 <= 1'b1;
      phase_s1       <= '0;
    end else if (phase_valid_s1) begin
      phase_valid_s1 <= !phase_last_s1;
      phase_s1       <= phase_s1 + PHASE_W'(1);
    end
  end

  // The next crossing replaces the held fields before this list leaves, so
  // they are copied during the last phase and kept until stage 8.
  xing_t             align_ident_xing_s8;
  logic  [CAP_W-1:0] cap_s8;

  always_ff @(posedge clk) begin
    if (phase_valid_s1 && phase_last_s1) begin
      align_ident_xing_s8 <= align_ident_xing_s1;
      cap_s8              <= cap_s1;
    end
  end

  // ==========================================================================
  // Phase markers to the compaction
  // ==========================================================================
  logic [EVAL_DEPTH:0] phase_valid_pipe;
  logic [EVAL_DEPTH:0] phase_last_pipe;

  assign phase_valid_pipe[0] = phase_valid_s1;
  assign phase_last_pipe[0]  = phase_last_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_valid_pipe[EVAL_DEPTH:1] <= '0;
      phase_last_pipe[EVAL_DEPTH:1]  <= '0;
    end else begin
      phase_valid_pipe[EVAL_DEPTH:1] <= phase_valid_pipe[EVAL_DEPTH-1:0];
      phase_last_pipe[EVAL_DEPTH:1]  <= phase_last_pipe[EVAL_DEPTH-1:0];
    end
  end

  // ==========================================================================
  // Evaluators
  // ==========================================================================
  logic  [NUM_EVAL-1:0] eval_compact_hit_s5;
  cand_t [NUM_EVAL-1:0] eval_compact_cand_s5;

  for (genvar eval = 0; eval < NUM_EVAL; eval++) begin : g_eval
    vmt_ident_eval #(
        .EVAL(eval)
    ) u_eval (
        .clk                 (clk),
        .rst_n               (rst_n),
        .regs_ident_tbl_wr   (regs_ident_tbl_wr),
        .phase_valid_s1      (phase_valid_s1),
        .phase_s1            (phase_s1),
        .coinc_s1            (coinc_s1),
        .align_ident_hits_s1 (align_ident_hits_s1),
        .eval_compact_hit_s5 (eval_compact_hit_s5[eval]),
        .eval_compact_cand_s5(eval_compact_cand_s5[eval])
    );
  end

  // ==========================================================================
  // Compaction
  // ==========================================================================
  vmt_ident_compact u_compact (
      .clk                 (clk),
      .rst_n               (rst_n),
      .phase_valid_s5      (phase_valid_pipe[EVAL_DEPTH]),
      .phase_last_s5       (phase_last_pipe[EVAL_DEPTH]),
      .eval_compact_hit_s5 (eval_compact_hit_s5),
      .eval_compact_cand_s5(eval_compact_cand_s5),
      .align_ident_xing_s8 (align_ident_xing_s8),
      .cap_s8              (cap_s8),
      .ident_disp_valid    (ident_disp_valid),
      .ident_disp_list     (ident_disp_list)
  );

endmodule
