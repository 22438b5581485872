// ============================================================================
// C02_equiv.sv
// Sorter group against its rank mutant
// ============================================================================

module C02_equiv
  import vmt_cal_pkg::*;
#(
    parameter  int unsigned KEY_W   = CAL_EG_ET_W,
    parameter  int unsigned POS_W   = 2 * CAL_EG_POS_W,
    parameter  int unsigned DATA_W  = 2,
    localparam int unsigned ENTRY_W = 1 + KEY_W + POS_W + DATA_W,
    localparam int unsigned ENTRIES = 8
) (
    input logic                           clk,
    input logic                           load,
    input logic [ENTRIES-1:0]             group_valid,
    input logic [ENTRIES-1:0][ KEY_W-1:0] group_key,
    input logic [ENTRIES-1:0][ POS_W-1:0] group_pos,
    input logic [ENTRIES-1:0][DATA_W-1:0] group_data
);

  // ==========================================================================
  // Original and mutant
  // ==========================================================================
  logic [CAL_TOP-1:0][ENTRY_W-1:0] top_orig;
  logic [CAL_TOP-1:0][ENTRY_W-1:0] top_mut;

  vmt_cal_sort_group #(
      .KEY_W (KEY_W),
      .POS_W (POS_W),
      .DATA_W(DATA_W)
  ) u_orig (
      .clk        (clk),
      .load       (load),
      .group_valid(group_valid),
      .group_key  (group_key),
      .group_pos  (group_pos),
      .group_data (group_data),
      .group_top  (top_orig)
  );

  vmt_cal_sort_group_mutant #(
      .KEY_W (KEY_W),
      .POS_W (POS_W),
      .DATA_W(DATA_W)
  ) u_mut (
      .clk        (clk),
      .load       (load),
      .group_valid(group_valid),
      .group_key  (group_key),
      .group_pos  (group_pos),
      .group_data (group_data),
      .group_top  (top_mut)
  );

  // ==========================================================================
  // Same start
  // ==========================================================================
  // The rank register has no reset, so both copies start from one value, as
  // in one device built either way.
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume ({u_orig.entry_q, u_orig.rank_q} == {u_mut.entry_q, u_mut.rank_q});
    end
  end

  // ==========================================================================
  // Equal ports and ranks
  // ==========================================================================
  always_comb begin
    assert (top_orig == top_mut);
    assert (u_orig.rank == u_mut.rank);
    assert ({u_orig.entry_q, u_orig.rank_q} == {u_mut.entry_q, u_mut.rank_q});
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    cover (!first_q && top_orig[CAL_TOP-1][ENTRY_W-1] && (group_valid == '1));
  end

endmodule
