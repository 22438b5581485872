// ============================================================================
// vmt_cal_sort_merge.sv
// Top four of two sorted lists of four
// ============================================================================

module vmt_cal_sort_merge
  import vmt_cal_pkg::*;
#(
    parameter  int unsigned KEY_W   = CAL_EG_ET_W,
    parameter  int unsigned POS_W   = 2 * CAL_EG_POS_W,
    parameter  int unsigned DATA_W  = 2,
    localparam int unsigned ENTRY_W = 1 + KEY_W + POS_W + DATA_W
) (
    input  logic [CAL_TOP-1:0][ENTRY_W-1:0] merge_first,
    input  logic [CAL_TOP-1:0][ENTRY_W-1:0] merge_second,
    output logic [CAL_TOP-1:0][ENTRY_W-1:0] merge_top
);

  localparam int unsigned ORDER_W = 1 + KEY_W + POS_W;

  typedef struct packed {
    logic              valid;
    logic [KEY_W-1:0]  key;
    logic [POS_W-1:0]  pos;
    logic [DATA_W-1:0] data;
  } entry_t;

  entry_t [CAL_TOP-1:0] first;
  entry_t [CAL_TOP-1:0] second;
  entry_t [CAL_TOP-1:0] top;

  assign first     = merge_first;
  assign second    = merge_second;
  assign merge_top = top;

  // ==========================================================================
  // Cross compares
  // ==========================================================================
  logic [CAL_TOP-1:0][ORDER_W-1:0] first_order;
  logic [CAL_TOP-1:0][ORDER_W-1:0] second_order;

  for (genvar i = 0; i < CAL_TOP; i++) begin : g_order
    assign first_order[i]  = {first[i].valid, first[i].key, ~first[i].pos};
    assign second_order[i] = {second[i].valid, second[i].key, ~second[i].pos};
  end

  // The compare is written as a tree of bit-pair merges, because the
  // operator > maps to a ripple chain that misses the cycle.
  localparam int unsigned TREE_W = 1 << $clog2(ORDER_W);

  function automatic logic order_above(input logic [ORDER_W-1:0] candidate,
                                       input logic [ORDER_W-1:0] other);
    logic [TREE_W-1:0] greater;
    logic [TREE_W-1:0] equal;
    greater = '0;
    equal = '1;
    greater[ORDER_W-1:0] = candidate & ~other;
    equal[ORDER_W-1:0] = ~(candidate ^ other);
    for (int span = TREE_W / 2; span >= 1; span = span / 2) begin
      for (int k = 0; k < span; k++) begin
        greater[k] = greater[2*k+1] || (equal[2*k+1] && greater[2*k]);
        equal[k]   = equal[2*k+1] && equal[2*k];
      end
    end
    return greater[0];
  endfunction

  // second_ahead[i][j]: second[i] goes before first[j], equal words keep the
  // first list ahead
  logic [CAL_TOP-1:0][CAL_TOP-1:0] second_ahead;

  always_comb begin
    for (int i = 0; i < CAL_TOP; i++) begin
      for (int j = 0; j < CAL_TOP; j++) begin
        second_ahead[i][j] = order_above(second_order[i], first_order[j]);
      end
    end
  end

  // ==========================================================================
  // Ranks and slot select
  // ==========================================================================
  // Both lists are sorted, so an entry's rank is its own index plus the
  // entries of the other list that go before it. Those entries form a prefix
  // of the other list, so the rank is read off two neighbouring compares
  // instead of a sum, which keeps an adder off the merge path.
  logic [CAL_TOP-1:0][CAL_TOP-1:0] first_in_slot;  // [slot][i]
  logic [CAL_TOP-1:0][CAL_TOP-1:0] second_in_slot;

  always_comb begin
    first_in_slot  = '0;
    second_in_slot = '0;
    for (int slot = 0; slot < CAL_TOP; slot++) begin
      for (int i = 0; i < CAL_TOP; i++) begin
        if (slot == i) begin
          first_in_slot[slot][i]  = !second_ahead[0][i];
          second_in_slot[slot][i] = second_ahead[i][0];
        end else if (slot > i) begin
          first_in_slot[slot][i]  = second_ahead[slot-i-1][i] && !second_ahead[slot-i][i];
          second_in_slot[slot][i] = !second_ahead[i][slot-i-1] && second_ahead[i][slot-i];
        end
      end
    end
  end

  always_comb begin
    top = '0;
    for (int slot = 0; slot < CAL_TOP; slot++) begin
      for (int i = 0; i <= slot; i++) begin
        if (first_in_slot[slot][i]) begin
          top[slot] = top[slot] | first[i];
        end
        if (second_in_slot[slot][i]) begin
          top[slot] = top[slot] | second[i];
        end
      end
    end
  end

endmodule
