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

  localparam int unsigned RANK_W = $clog2(2 * CAL_TOP);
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

  // second_ahead[i][j]: second[i] goes before first[j], equal words keep the
  // first list ahead
  logic [CAL_TOP-1:0][CAL_TOP-1:0] second_ahead;

  always_comb begin
    for (int i = 0; i < CAL_TOP; i++) begin
      for (int j = 0; j < CAL_TOP; j++) begin
        second_ahead[i][j] = second_order[i] > first_order[j];
      end
    end
  end

  // ==========================================================================
  // Ranks and slot select
  // ==========================================================================
  // Both lists are sorted, so an entry's rank is its own index plus the
  // entries of the other list that go before it.
  logic [CAL_TOP-1:0][RANK_W-1:0] first_rank;
  logic [CAL_TOP-1:0][RANK_W-1:0] second_rank;

  always_comb begin
    for (int i = 0; i < CAL_TOP; i++) begin
      first_rank[i]  = RANK_W'(i);
      second_rank[i] = RANK_W'(i);
      for (int j = 0; j < CAL_TOP; j++) begin
        first_rank[i]  = first_rank[i] + RANK_W'(second_ahead[j][i]);
        second_rank[i] = second_rank[i] + RANK_W'(!second_ahead[i][j]);
      end
    end
  end

  always_comb begin
    top = '0;
    for (int slot = 0; slot < CAL_TOP; slot++) begin
      for (int i = 0; i < CAL_TOP; i++) begin
        if (first_rank[i] == RANK_W'(slot)) begin
          top[slot] = top[slot] | first[i];
        end
        if (second_rank[i] == RANK_W'(slot)) begin
          top[slot] = top[slot] | second[i];
        end
      end
    end
  end

endmodule
