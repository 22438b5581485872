// ============================================================================
// vmt_gather_chk.sv
// Assertions for the pad-map gatherer
// ============================================================================

module vmt_gather_chk
  import vmt_pkg::*;
#(
    localparam int unsigned SLOT_W = $clog2(NUM_SLOTS)
) (
    input logic clk,
    // Assertions sample the asynchronous reset as their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic                 disp_gath_wr_valid,
    input logic [   SLOT_W-1:0] disp_gath_wr_slot,
    input logic [NUM_SLOTS-1:0] gath_disp_free,

    input logic            dec_gath_abort_valid,
    input logic [ID_W-1:0] dec_gath_abort_id,

    input logic      gath_pool_valid,
    // Only the identifier is checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input eng_cand_t gath_pool_cand,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      pool_gath_ready,

    input logic [NUM_IDS-1:0] gath_dec_waiting,

    // internal
    input slot_cand_t [NUM_SLOTS-1:0]                slot_cand_q,
    input logic       [NUM_SLOTS-1:0]                slot_valid_q,
    input logic       [NUM_SLOTS-1:0]                slot_complete,
    input logic       [NUM_SLOTS-1:0]                slot_abort_s1,
    input logic       [NUM_SLOTS-1:0][NUM_SLOTS-1:0] slot_before_q,
    input logic       [NUM_SLOTS-1:0]                pick_q,
    input logic       [NUM_SLOTS-1:0]                pick_cand,
    input logic                                      pick_valid_q
);

  logic pool_take;
  logic abort_valid_q;
  logic [ID_W-1:0] abort_id_q;

  assign pool_take = gath_pool_valid && pool_gath_ready;

  // previous cycle
  logic [NUM_SLOTS-1:0] valid_prev_q;
  logic [NUM_SLOTS-1:0] write_prev_q;
  logic [NUM_SLOTS-1:0] release_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_valid_q  <= 1'b0;
      abort_id_q     <= '0;
      valid_prev_q   <= '0;
      write_prev_q   <= '0;
      release_prev_q <= '0;
    end else begin
      abort_valid_q  <= dec_gath_abort_valid;
      abort_id_q     <= dec_gath_abort_id;
      valid_prev_q   <= slot_valid_q;
      write_prev_q   <= disp_gath_wr_valid ? NUM_SLOTS'(1) << disp_gath_wr_slot : '0;
      release_prev_q <= (pool_take ? pick_q : '0) | slot_abort_s1;
    end
  end

  // ==========================================================================
  // Loads
  // ==========================================================================
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick_q))
  else $error("more than one slot picked for a load");

  a_load_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      gath_pool_valid |-> (pick_q & slot_complete) != '0)
  else $error("load of a slot that is not complete");

  a_load_not_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
      gath_pool_valid |-> !(dec_gath_abort_valid && gath_pool_cand.id == dec_gath_abort_id) &&
                          !(abort_valid_q && gath_pool_cand.id == abort_id_q))
  else $error("load of crossing %0d under abort", gath_pool_cand.id);

  a_pick_progress :
  assert property (@(posedge clk) disable iff (!rst_n) (pick_cand != '0) |=> pick_valid_q)
  else $error("complete slot not picked");

  // ==========================================================================
  // Slot ownership
  // ==========================================================================
  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_gath_wr_valid |-> gath_disp_free[disp_gath_wr_slot])
  else $error("write into occupied slot %0d", disp_gath_wr_slot);

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot

    // slots older than this one
    logic [NUM_SLOTS-1:0] slot_older;

    for (genvar row = 0; row < NUM_SLOTS; row++) begin : g_row
      assign slot_older[row] = slot_before_q[row][slot];
    end

    a_age_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_valid_q[slot] |-> !slot_before_q[slot][slot] &&
        ((slot_before_q[slot] & slot_older & slot_valid_q) == '0))
    else $error("slot %0d has no strict age order", slot);

    a_taken_by_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_valid_q[slot] && !valid_prev_q[slot] |-> write_prev_q[slot])
    else $error("slot %0d occupied without a write", slot);

    a_freed_by_load_or_abort :
    assert property (@(posedge clk) disable iff (!rst_n)
        !slot_valid_q[slot] && valid_prev_q[slot] |-> release_prev_q[slot])
    else $error("slot %0d freed without a load or an abort", slot);

    a_load_frees :
    assert property (@(posedge clk) disable iff (!rst_n)
        pool_take && pick_q[slot] |=> !slot_valid_q[slot])
    else $error("loaded slot %0d not freed", slot);

    a_abort_frees :
    assert property (@(posedge clk) disable iff (!rst_n)
        dec_gath_abort_valid && slot_valid_q[slot] &&
        (slot_cand_q[slot].id == dec_gath_abort_id) |-> ##2 !slot_valid_q[slot])
    else $error("slot %0d of an aborted crossing still held", slot);

    a_waiting_shown :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_valid_q[slot] && !slot_complete[slot] |-> gath_dec_waiting[slot_cand_q[slot].id])
    else $error("waiting slot %0d not reported", slot);

  end

endmodule
