// ============================================================================
// vmt_cal_sort.sv
// Top four candidates and count of a crossing
// ============================================================================

module vmt_cal_sort
  import vmt_cal_pkg::*;
#(
    parameter int unsigned INPUTS = CAL_EG_ANCHORS,
    parameter int unsigned KEY_W  = CAL_EG_ET_W,
    parameter int unsigned POS_W  = 2 * CAL_EG_POS_W,
    parameter int unsigned DATA_W = 2
) (
    input logic clk,
    input logic rst_n,

    // candidates of one phase
    // The bank plays no part in sorting.
    /* verilator lint_off UNUSEDSIGNAL */
    input cal_step_t                          in_step,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [INPUTS-1:0]             in_valid,
    input logic      [INPUTS-1:0][ KEY_W-1:0] in_key,
    input logic      [INPUTS-1:0][ POS_W-1:0] in_pos,
    input logic      [INPUTS-1:0][DATA_W-1:0] in_data,

    // top four of the crossing, held until the next pulse
    output logic                               out_valid,
    output logic [    CAL_TOP-1:0]             out_slot_valid,
    output logic [    CAL_TOP-1:0][ KEY_W-1:0] out_key,
    output logic [    CAL_TOP-1:0][ POS_W-1:0] out_pos,
    output logic [    CAL_TOP-1:0][DATA_W-1:0] out_data,
    output logic [CAL_COUNT_W-1:0]             out_count
);

  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS_USED = (INPUTS + GROUP - 1) / GROUP;
  localparam int unsigned LEVELS = $clog2(GROUPS_USED);
  localparam int unsigned GROUPS = 1 << LEVELS;
  localparam int unsigned SLOTS = GROUPS * GROUP;
  localparam int unsigned PHASE_COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned LAST_PHASE = CAL_PHASES - 1;
  localparam logic [CAL_COUNT_W-1:0] COUNT_MAX = '1;

  // in_step to out_valid, read by the bound checker
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned LATENCY = LEVELS + 5;
  /* verilator lint_on UNUSEDPARAM */

  typedef struct packed {
    logic              valid;
    logic [KEY_W-1:0]  key;
    logic [POS_W-1:0]  pos;
    logic [DATA_W-1:0] data;
  } entry_t;

  typedef entry_t [CAL_TOP-1:0] list_t;

  typedef struct packed {
    logic                   valid;
    logic [CAL_PHASE_W-1:0] phase;
  } phase_step_t;

  // ==========================================================================
  // Inputs padded to whole groups
  // ==========================================================================
  logic [SLOTS-1:0]             pad_valid;
  logic [SLOTS-1:0][ KEY_W-1:0] pad_key;
  logic [SLOTS-1:0][ POS_W-1:0] pad_pos;
  logic [SLOTS-1:0][DATA_W-1:0] pad_data;

  always_comb begin
    pad_valid = '0;
    pad_key = '0;
    pad_pos = '0;
    pad_data = '0;
    pad_valid[INPUTS-1:0] = in_valid;
    pad_key[INPUTS-1:0] = in_key;
    pad_pos[INPUTS-1:0] = in_pos;
    pad_data[INPUTS-1:0] = in_data;
  end

  // ==========================================================================
  // Stage 1: ranks within each group of eight, stage 2: top four of each
  // ==========================================================================
  phase_step_t                                 rank_step_q;
  list_t       [GROUPS-1:0]                    group_top;
  logic        [GROUPS-1:0][PHASE_COUNT_W-1:0] group_count;
  logic        [GROUPS-1:0][PHASE_COUNT_W-1:0] group_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_step_q <= '0;
    end else begin
      rank_step_q <= '{valid: in_step.valid, phase: in_step.phase};
    end
  end

  always_ff @(posedge clk) begin
    if (in_step.valid) begin
      group_count_q <= group_count;
    end
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    vmt_cal_sort_group #(
        .KEY_W (KEY_W),
        .POS_W (POS_W),
        .DATA_W(DATA_W)
    ) u_group (
        .clk        (clk),
        .load       (in_step.valid),
        .group_valid(pad_valid[GROUP*group+:GROUP]),
        .group_key  (pad_key[GROUP*group+:GROUP]),
        .group_pos  (pad_pos[GROUP*group+:GROUP]),
        .group_data (pad_data[GROUP*group+:GROUP]),
        .group_top  (group_top[group])
    );

    always_comb begin
      group_count[group] = '0;
      for (int k = 0; k < GROUP; k++) begin
        group_count[group] = group_count[group] + PHASE_COUNT_W'(pad_valid[GROUP*group+k]);
      end
    end
  end

  // ==========================================================================
  // Merge tree, one level per stage
  // ==========================================================================
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned LISTS = GROUPS >> level;

    phase_step_t                                step_q;
    list_t       [LISTS-1:0]                    list_q;
    logic        [LISTS-1:0][PHASE_COUNT_W-1:0] count_q;
    list_t       [LISTS-1:0]                    list_next;
    logic        [LISTS-1:0][PHASE_COUNT_W-1:0] count_next;
    phase_step_t                                step_next;

    if (level == 0) begin : g_first
      assign step_next  = rank_step_q;
      assign list_next  = group_top;
      assign count_next = group_count_q;
    end else begin : g_merge
      assign step_next = g_level[level-1].step_q;

      for (genvar list = 0; list < LISTS; list++) begin : g_list
        vmt_cal_sort_merge #(
            .KEY_W (KEY_W),
            .POS_W (POS_W),
            .DATA_W(DATA_W)
        ) u_merge (
            .merge_first (g_level[level-1].list_q[2*list]),
            .merge_second(g_level[level-1].list_q[2*list+1]),
            .merge_top   (list_next[list])
        );

        assign count_next[list] = g_level[level-1].count_q[2*list] +
            g_level[level-1].count_q[2*list+1];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        step_q <= '0;
      end else begin
        step_q <= step_next;
      end
    end

    always_ff @(posedge clk) begin
      if (step_next.valid) begin
        list_q  <= list_next;
        count_q <= count_next;
      end
    end
  end

  phase_step_t                     phase_step;
  list_t                           phase_top;
  logic        [PHASE_COUNT_W-1:0] phase_count;

  assign phase_step  = g_level[LEVELS].step_q;
  assign phase_top   = g_level[LEVELS].list_q[0];
  assign phase_count = g_level[LEVELS].count_q[0];

  // ==========================================================================
  // Count of the crossing
  // ==========================================================================
  logic                   crossing_start;
  logic                   crossing_end;
  logic [CAL_COUNT_W-1:0] count_q;
  logic [CAL_COUNT_W-1:0] count_base;
  logic [  CAL_COUNT_W:0] count_sum;
  logic [CAL_COUNT_W-1:0] count_next;
  logic [CAL_COUNT_W-1:0] count_last_q;

  assign crossing_start = phase_step.phase == CAL_PHASE_W'(0);
  assign crossing_end = phase_step.phase == CAL_PHASE_W'(LAST_PHASE);
  assign count_base = crossing_start ? '0 : count_q;
  assign count_sum = (CAL_COUNT_W + 1)'(count_base) + (CAL_COUNT_W + 1)'(phase_count);
  assign count_next     = count_sum > (CAL_COUNT_W + 1)'(COUNT_MAX) ? COUNT_MAX :
      count_sum[CAL_COUNT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (phase_step.valid) begin
      count_q <= count_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_last_q <= '0;
    end else if (phase_step.valid && crossing_end) begin
      count_last_q <= count_next;
    end
  end

  // ==========================================================================
  // Phase merge tree
  // ==========================================================================
  // The eight phase lists are merged in pairs, then in fours, then whole, so
  // no merge feeds back into itself and each has a cycle of its own. The
  // earlier list of each merge waits in a hold register.
  phase_step_t pair_step_q;
  list_t       pair_hold_q;
  list_t       pair_merged;
  list_t       pair_q;
  phase_step_t quad_step_q;
  list_t       quad_hold_q;
  list_t       quad_merged;
  list_t       quad_q;
  list_t       crossing_hold_q;
  list_t       crossing_merged;

  // pairs of phases
  vmt_cal_sort_merge #(
      .KEY_W (KEY_W),
      .POS_W (POS_W),
      .DATA_W(DATA_W)
  ) u_pair_merge (
      .merge_first (pair_hold_q),
      .merge_second(phase_top),
      .merge_top   (pair_merged)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_step_q <= '0;
    end else begin
      pair_step_q <= '{valid: phase_step.valid && phase_step.phase[0], phase: phase_step.phase};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_hold_q <= '0;
    end else if (phase_step.valid && !phase_step.phase[0]) begin
      pair_hold_q <= phase_top;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_q <= '0;
    end else if (phase_step.valid && phase_step.phase[0]) begin
      pair_q <= pair_merged;
    end
  end

  // fours of phases
  vmt_cal_sort_merge #(
      .KEY_W (KEY_W),
      .POS_W (POS_W),
      .DATA_W(DATA_W)
  ) u_quad_merge (
      .merge_first (quad_hold_q),
      .merge_second(pair_q),
      .merge_top   (quad_merged)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quad_step_q <= '0;
    end else begin
      quad_step_q <= '{
          valid: pair_step_q.valid && pair_step_q.phase[1],
          phase: pair_step_q.phase
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quad_hold_q <= '0;
    end else if (pair_step_q.valid && !pair_step_q.phase[1]) begin
      quad_hold_q <= pair_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quad_q <= '0;
    end else if (pair_step_q.valid && pair_step_q.phase[1]) begin
      quad_q <= quad_merged;
    end
  end

  // whole crossing
  vmt_cal_sort_merge #(
      .KEY_W (KEY_W),
      .POS_W (POS_W),
      .DATA_W(DATA_W)
  ) u_crossing_merge (
      .merge_first (crossing_hold_q),
      .merge_second(quad_q),
      .merge_top   (crossing_merged)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crossing_hold_q <= '0;
    end else if (quad_step_q.valid && !quad_step_q.phase[2]) begin
      crossing_hold_q <= quad_q;
    end
  end

  // ==========================================================================
  // Result
  // ==========================================================================
  logic result_due;

  assign result_due = quad_step_q.valid && quad_step_q.phase[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= result_due;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_slot_valid <= '0;
      out_key        <= '0;
      out_pos        <= '0;
      out_data       <= '0;
      out_count      <= '0;
    end else if (result_due) begin
      for (int slot = 0; slot < CAL_TOP; slot++) begin
        out_slot_valid[slot] <= crossing_merged[slot].valid;
        out_key[slot]        <= crossing_merged[slot].key;
        out_pos[slot]        <= crossing_merged[slot].pos;
        out_data[slot]       <= crossing_merged[slot].data;
      end
      out_count <= count_last_q;
    end
  end

endmodule
