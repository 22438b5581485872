// ============================================================================
// vmt_cal_sort_group.sv
// Top four of eight sorter inputs
// ============================================================================

module vmt_cal_sort_group
  import vmt_cal_pkg::*;
#(
    parameter  int unsigned KEY_W   = CAL_EG_ET_W,
    parameter  int unsigned POS_W   = 2 * CAL_EG_POS_W,
    parameter  int unsigned DATA_W  = 2,
    localparam int unsigned ENTRY_W = 1 + KEY_W + POS_W + DATA_W,
    localparam int unsigned ENTRIES = 8
) (
    input  logic                            clk,
    input  logic                            load,
    input  logic [ENTRIES-1:0]              group_valid,
    input  logic [ENTRIES-1:0][  KEY_W-1:0] group_key,
    input  logic [ENTRIES-1:0][  POS_W-1:0] group_pos,
    input  logic [ENTRIES-1:0][ DATA_W-1:0] group_data,
    output logic [CAL_TOP-1:0][ENTRY_W-1:0] group_top
);

  localparam int unsigned RANK_W = $clog2(ENTRIES);
  localparam int unsigned ORDER_W = KEY_W + POS_W;

  typedef struct packed {
    logic              valid;
    logic [KEY_W-1:0]  key;
    logic [POS_W-1:0]  pos;
    logic [DATA_W-1:0] data;
  } entry_t;

  entry_t [ENTRIES-1:0] entry;
  entry_t [CAL_TOP-1:0] top;

  assign group_top = top;

  // Entries that are not candidates are cleared, so that empty slots carry
  // zero fields through every later stage.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      entry[i] = '0;
      if (group_valid[i]) begin
        entry[i] = '{valid: 1'b1, key: group_key[i], pos: group_pos[i], data: group_data[i]};
      end
    end
  end

  // ==========================================================================
  // Pairwise order
  // ==========================================================================
  // The order word puts the larger key first, then the lower position. The
  // raw inputs are compared and the valid bits only steer the result, which
  // keeps the input masking off the compare path.
  logic [ENTRIES-1:0][ORDER_W-1:0] order;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_order
    assign order[i] = {group_key[i], ~group_pos[i]};
  end

  // The compare is written as a tree of bit-pair merges, because the
  // operator >= maps to a ripple chain that misses the cycle.
  localparam int unsigned TREE_W = 1 << $clog2(ORDER_W);

  function automatic logic order_not_below(input logic [ORDER_W-1:0] candidate,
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
    return greater[0] || equal[0];
  endfunction

  // first_ahead[i][j], i < j: entry i goes before entry j. Of two empty
  // entries the lower index goes first.
  logic [ENTRIES-1:0][ENTRIES-1:0] first_ahead;

  always_comb begin
    first_ahead = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = i + 1; j < ENTRIES; j++) begin
        first_ahead[i][j] = group_valid[i] ?
            (!group_valid[j] || order_not_below(order[i], order[j])) : !group_valid[j];
      end
    end
  end

  // ==========================================================================
  // Ranks and slot select
  // ==========================================================================
  // The rank is counted by a tree of full adders, because a running sum of
  // the seven bits maps to a chain that misses the cycle.
  function automatic logic [RANK_W-1:0] count_ahead(input logic [ENTRIES-1:0] bits);
    logic [1:0] first_pair;
    logic [1:0] second_pair;
    logic [1:0] third_pair;
    logic [1:0] fourth_pair;
    logic [1:0] fifth_pair;
    logic [1:0] sixth_pair;
    first_pair  = 2'(bits[0]) + 2'(bits[1]) + 2'(bits[2]);
    second_pair = 2'(bits[3]) + 2'(bits[4]) + 2'(bits[5]);
    third_pair  = 2'(first_pair[0]) + 2'(second_pair[0]) + 2'(bits[6]);
    fourth_pair = 2'(third_pair[0]) + 2'(bits[7]);
    fifth_pair  = 2'(first_pair[1]) + 2'(second_pair[1]) + 2'(third_pair[1]);
    sixth_pair  = 2'(fifth_pair[0]) + 2'(fourth_pair[1]);
    return {fifth_pair[1] ^ sixth_pair[1], sixth_pair[0], fourth_pair[0]};
  endfunction

  logic [ENTRIES-1:0][ENTRIES-1:0] behind;
  logic [ENTRIES-1:0][ RANK_W-1:0] rank;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      behind[i] = '0;
      for (int j = 0; j < ENTRIES; j++) begin
        if (j < i) begin
          behind[i][j] = first_ahead[j][i];
        end else if (j > i) begin
          behind[i][j] = !first_ahead[i][j];
        end
      end
      rank[i] = count_ahead(behind[i]);
    end
  end

  // ==========================================================================
  // Rank register
  // ==========================================================================
  // Ranks and entries are registered ahead of the slot select, because
  // compare, count and select together miss the cycle at the jet key width.
  // No reset is needed, since the sorter reads them only behind a valid step.
  entry_t [ENTRIES-1:0]             entry_q;
  logic   [ENTRIES-1:0][RANK_W-1:0] rank_q;

  always_ff @(posedge clk) begin
    if (load) begin
      entry_q <= entry;
      rank_q  <= rank;
    end
  end

  always_comb begin
    top = '0;
    for (int slot = 0; slot < CAL_TOP; slot++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (rank_q[i] == RANK_W'(slot)) begin
          top[slot] = top[slot] | entry_q[i];
        end
      end
    end
  end

endmodule
