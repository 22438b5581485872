// ============================================================================
// vmt_dispatch_chk.sv
// Assertions for the candidate dispatcher
// ============================================================================

module vmt_dispatch_chk
  import vmt_pkg::*;
#(
    localparam int unsigned SLOT_W       = $clog2(NUM_SLOTS),
    localparam int unsigned QUEUE_W      = $clog2(DISP_QUEUE_DEPTH) + 1,
    localparam int unsigned FIFO_COUNT_W = $clog2(REQ_FIFO_DEPTH) + 1
) (
    input logic clk,
    // Assertions sample the asynchronous reset as their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic ident_disp_valid,

    input logic [NUM_IDS-1:0] dec_disp_open,
    input logic               dec_disp_abort_valid,
    input logic [   ID_W-1:0] dec_disp_abort_id,

    input logic       [NUM_SLOTS-1:0] gath_disp_free,
    input logic                       disp_gath_wr_valid,
    input logic       [   SLOT_W-1:0] disp_gath_wr_slot,
    // Only the identifier is checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_cand_t                 disp_gath_wr_cand,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic      [NUM_REQ_LANES-1:0] req_valid,
    input logic      [NUM_REQ_LANES-1:0] req_ready,
    input req_word_t [NUM_REQ_LANES-1:0] req_data,

    input logic        disp_dec_count_valid,
    input count_word_t disp_dec_count,
    input logic        disp_regs_idle,

    // internal
    input logic                     list_queue,
    input logic                     list_direct,
    input logic [      QUEUE_W-1:0] queue_count_q,
    input logic                     direct_valid_q,
    input logic                     cur_finish,
    input logic                     cur_issue,
    input logic                     m1_tbl_write,
    input logic [NUM_REQ_LANES-1:0] lane_push,
    input logic [ FIFO_COUNT_W-1:0] fifo_count    [NUM_REQ_LANES]
);

  // ==========================================================================
  // Auxiliary state
  // ==========================================================================
  logic [NUM_IDS-1:0]               open_prev_q;
  logic                             abort_valid_q;
  logic [   ID_W-1:0]               abort_id_q;
  logic [NUM_IDS-1:0][CAND_N_W-1:0] written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_prev_q   <= '0;
      abort_valid_q <= 1'b0;
      abort_id_q    <= '0;
      written_q     <= '0;
    end else begin
      open_prev_q   <= dec_disp_open;
      abort_valid_q <= dec_disp_abort_valid;
      abort_id_q    <= dec_disp_abort_id;
      if (disp_gath_wr_valid) begin
        written_q[disp_gath_wr_cand.id] <= written_q[disp_gath_wr_cand.id] + CAND_N_W'(1);
      end
      if (disp_dec_count_valid) begin
        written_q[disp_dec_count.id] <= '0;
      end
      if (abort_valid_q) begin
        written_q[abort_id_q] <= '0;
      end
    end
  end

  // ==========================================================================
  // Request lanes
  // ==========================================================================
  for (genvar lane = 0; lane < NUM_REQ_LANES; lane++) begin : g_lane

    a_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[lane] && !req_ready[lane] |=> req_valid[lane] && $stable(
        req_data[lane]
    ))
    else $error("request lane %0d dropped or changed a presented word", lane);

    a_req_open :
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[lane] && !$past(
        req_valid[lane] && !req_ready[lane]
    ) |-> dec_disp_open[req_data[lane].id])
    else $error("request lane %0d presented a word of a closed crossing", lane);

    a_fifo_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_push[lane] |-> fifo_count[lane] < FIFO_COUNT_W'(REQ_FIFO_DEPTH))
    else $error("request FIFO %0d pushed while full", lane);

    a_idle_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) disp_regs_idle |-> !req_valid[lane])
    else $error("request lane %0d busy while idle", lane);

  end

  // ==========================================================================
  // Slot writes
  // ==========================================================================
  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_gath_wr_valid |-> gath_disp_free[disp_gath_wr_slot])
  else $error("candidate written into occupied slot %0d", disp_gath_wr_slot);

  a_write_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_gath_wr_valid |-> open_prev_q[disp_gath_wr_cand.id])
  else $error("candidate of closed crossing %0d written", disp_gath_wr_cand.id);

  // ==========================================================================
  // Count words
  // ==========================================================================
  a_count_n :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_dec_count_valid |-> disp_dec_count.n == written_q[disp_dec_count.id])
  else
    $error(
        "count word of crossing %0d says %0d, %0d dispatched",
        disp_dec_count.id,
        disp_dec_count.n,
        written_q[disp_dec_count.id]
    );

  a_count_reject :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_dec_count_valid && (disp_dec_count.busy || disp_dec_count.sync ||
                               disp_dec_count.overflow) |-> disp_dec_count.n == '0)
  else $error("rejected crossing %0d with candidates", disp_dec_count.id);

  a_count_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_dec_count_valid |-> disp_dec_count.reserved == '0)
  else $error("count word reserved bits set");

  a_direct_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(list_direct && direct_valid_q && cur_finish))
  else $error("direct count word lost");

  // ==========================================================================
  // Queue and tables
  // ==========================================================================
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_queue |-> queue_count_q < QUEUE_W'(DISP_QUEUE_DEPTH))
  else $error("crossing queued while the queue is full");

  a_list_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      ident_disp_valid |-> list_queue != list_direct)
  else $error("list neither queued nor answered");

  a_table_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(m1_tbl_write && cur_issue))
  else $error("M1 window write met a dispatch read");

  a_idle_slots :
  assert property (@(posedge clk) disable iff (!rst_n) disp_regs_idle |-> !disp_gath_wr_valid)
  else $error("slot write while idle");

endmodule
