// ============================================================================
// vmt_cal_sort_chk.sv
// Phase order, result and count assertions of the sorter
// ============================================================================

module vmt_cal_sort_chk
  import vmt_cal_pkg::*;
#(
    parameter  int unsigned INPUTS  = CAL_EG_ANCHORS,
    parameter  int unsigned KEY_W   = CAL_EG_ET_W,
    parameter  int unsigned POS_W   = 2 * CAL_EG_POS_W,
    parameter  int unsigned DATA_W  = 2,
    parameter  int unsigned LATENCY = 4,
    localparam int unsigned ENTRY_W = 1 + KEY_W + POS_W + DATA_W
) (
    input logic clk,
    // The assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // The bank plays no part in sorting.
    /* verilator lint_off UNUSEDSIGNAL */
    input cal_step_t              in_step,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [INPUTS-1:0] in_valid,

    input logic                               out_valid,
    input logic [    CAL_TOP-1:0]             out_slot_valid,
    input logic [    CAL_TOP-1:0][ KEY_W-1:0] out_key,
    input logic [    CAL_TOP-1:0][ POS_W-1:0] out_pos,
    input logic [    CAL_TOP-1:0][DATA_W-1:0] out_data,
    input logic [CAL_COUNT_W-1:0]             out_count,

    // internal state, the pair and four-phase lists
    input logic [1:0][CAL_TOP-1:0][ENTRY_W-1:0] merged_q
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

  localparam int unsigned LAST_PHASE = CAL_PHASES - 1;
  localparam logic [CAL_COUNT_W-1:0] COUNT_MAX = '1;
  localparam int unsigned SUM_W = CAL_COUNT_W + 1;

  typedef struct packed {
    logic              valid;
    logic [KEY_W-1:0]  key;
    logic [POS_W-1:0]  pos;
    logic [DATA_W-1:0] data;
  } entry_t;

  // ==========================================================================
  // Phase order
  // ==========================================================================
  logic crossing_end;

  assign crossing_end = in_step.valid && in_step.phase == CAL_PHASE_W'(LAST_PHASE);

  ast_phase_next :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      in_step.valid && in_step.phase != CAL_PHASE_W'(LAST_PHASE) |=>
          in_step.valid && in_step.phase == $past(
      in_step.phase
  ) + 1'b1)
  else $error("phase %0d not followed by the next phase", $past(in_step.phase));

  ast_phase_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !in_step.valid ##1 in_step.valid |-> in_step.phase == '0)
  else $error("crossing starts at phase %0d", in_step.phase);

  // ==========================================================================
  // Reference count and result timing
  // ==========================================================================
  logic [CAL_COUNT_W-1:0]                  ref_count_q;
  logic [CAL_COUNT_W-1:0]                  ref_base;
  logic [      SUM_W-1:0]                  ref_sum;
  logic [CAL_COUNT_W-1:0]                  ref_next;
  logic [    LATENCY-1:0]                  end_line;
  logic [    LATENCY-1:0][CAL_COUNT_W-1:0] count_line;

  assign ref_base = in_step.phase == '0 ? '0 : ref_count_q;
  assign ref_sum  = SUM_W'(ref_base) + SUM_W'($countones(in_valid));
  assign ref_next = ref_sum > SUM_W'(COUNT_MAX) ? COUNT_MAX : ref_sum[CAL_COUNT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count_q <= '0;
      end_line    <= '0;
      count_line  <= '0;
    end else begin
      if (in_step.valid) begin
        ref_count_q <= ref_next;
      end
      end_line   <= {end_line[LATENCY-2:0], crossing_end};
      count_line <= {count_line[LATENCY-2:0], ref_next};
    end
  end

  ast_result_on_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid == end_line[LATENCY-1])
  else $error("result valid differs from the last phase %0d cycles before", LATENCY);

  ast_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid |-> out_count == count_line[LATENCY-1])
  else $error("count %0d, reference %0d", out_count, count_line[LATENCY-1]);

  ast_result_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !out_valid |-> $stable(
      {out_slot_valid, out_key, out_pos, out_data, out_count}
  ))
  else $error("result changed without a result pulse");

  // ==========================================================================
  // Slots
  // ==========================================================================
  logic [2:0] slots_used;
  logic [2:0] slots_expected;

  assign slots_used     = 3'($countones(out_slot_valid));
  assign slots_expected = out_count > CAL_COUNT_W'(CAL_TOP) ? 3'(CAL_TOP) : 3'(out_count);

  ast_slots_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) slots_used == slots_expected)
  else $error("%0d slots filled with a count of %0d", slots_used, out_count);

  for (genvar slot = 0; slot < CAL_TOP; slot++) begin : g_slot
    ast_empty_zero :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !out_slot_valid[slot] |-> out_key[slot] == '0 && out_pos[slot] == '0 && out_data[slot] == '0)
    else $error("empty slot %0d has fields", slot);
  end

  for (genvar slot = 0; slot + 1 < CAL_TOP; slot++) begin : g_order
    ast_slots_packed :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        out_slot_valid[slot+1] |-> out_slot_valid[slot])
    else $error("slot %0d filled after an empty slot", slot + 1);

    ast_slots_sorted :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        out_slot_valid[slot+1] |-> out_key[slot] > out_key[slot+1] ||
            (out_key[slot] == out_key[slot+1] && out_pos[slot] < out_pos[slot+1]))
    else $error("slots %0d and %0d out of order", slot, slot + 1);
  end

  // ==========================================================================
  // Merged lists
  // ==========================================================================
  for (genvar list = 0; list < 2; list++) begin : g_list
    entry_t [CAL_TOP-1:0] merged;

    assign merged = merged_q[list];

    for (genvar slot = 0; slot + 1 < CAL_TOP; slot++) begin : g_merged
      ast_merged_packed :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          merged[slot+1].valid |-> merged[slot].valid)
      else $error("list %0d slot %0d filled after an empty slot", list, slot + 1);

      ast_merged_sorted :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          merged[slot+1].valid |-> merged[slot].key > merged[slot+1].key ||
              (merged[slot].key == merged[slot+1].key && merged[slot].pos <= merged[slot+1].pos))
      else $error("list %0d slots %0d and %0d out of order", list, slot, slot + 1);
    end
  end

endmodule
