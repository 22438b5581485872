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

  // first_ahead[i][j], i < j: entry i goes before entry j. Of two empty
  // entries the lower index goes first.
  logic [ENTRIES-1:0][ENTRIES-1:0] first_ahead;

  always_comb begin
    first_ahead = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = i + 1; j < ENTRIES; j++) begin
        first_ahead[i][j] = group_valid[i] ? (!group_valid[j] || order[i] >= order[j]) :
            !group_valid[j];
      end
    end
  end

  // ==========================================================================
  // Ranks and slot select
  // ==========================================================================
  logic [ENTRIES-1:0][RANK_W-1:0] rank;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      rank[i] = '0;
      for (int j = 0; j < ENTRIES; j++) begin
        if (j < i) begin
          rank[i] = rank[i] + RANK_W'(first_ahead[j][i]);
        end else if (j > i) begin
          rank[i] = rank[i] + RANK_W'(!first_ahead[i][j]);
        end
      end
    end
  end

  always_comb begin
    top = '0;
    for (int slot = 0; slot < CAL_TOP; slot++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (rank[i] == RANK_W'(slot)) begin
          top[slot] = top[slot] | entry[i];
        end
      end
    end
  end

endmodule
