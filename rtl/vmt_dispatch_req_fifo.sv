// ============================================================================
// vmt_dispatch_req_fifo.sv
// Request lane FIFO with crossing release and registered output
// ============================================================================

module vmt_dispatch_req_fifo
  import vmt_pkg::*;
#(
    localparam int unsigned PTR_W   = $clog2(REQ_FIFO_DEPTH),
    localparam int unsigned COUNT_W = PTR_W + 1
) (
    input logic clk,
    input logic rst_n,

    // push side, crossing in dispatch
    input logic      disp_fifo_push,
    input req_word_t disp_fifo_word,
    input logic      disp_fifo_release,

    // abort, one cycle after the broadcast
    input logic            disp_fifo_kill_valid,
    input logic [ID_W-1:0] disp_fifo_kill_id,

    // open vector and the crossing that closes at the end of this cycle
    input logic [NUM_IDS-1:0] dec_fifo_open,
    input logic               dec_fifo_close_valid,
    input logic [   ID_W-1:0] dec_fifo_close_id,

    // request lane
    output logic      req_valid,
    input  logic      req_ready,
    output req_word_t req_data,

    output logic [COUNT_W-1:0] fifo_disp_count,
    output logic               fifo_disp_empty
);

  // ==========================================================================
  // Storage
  // ==========================================================================
  req_word_t                      fifo_word_q   [REQ_FIFO_DEPTH];
  logic      [REQ_FIFO_DEPTH-1:0] fifo_dead_q;
  logic      [         PTR_W-1:0] fifo_rd_ptr_q;
  logic      [         PTR_W-1:0] fifo_wr_ptr_q;
  logic      [       COUNT_W-1:0] fifo_count_q;
  logic      [       COUNT_W-1:0] fifo_held_q;

  // ==========================================================================
  // Read side
  // ==========================================================================
  // The FIFO is popped only while the head register is empty, and the popped
  // word goes straight to the output register when that is free and its
  // crossing stays open. The pop thus depends on flops alone, and neither
  // the open lookup nor req_ready reaches the pointers and the count. The
  // head register holds the word that finds the output register busy, so a
  // lane still moves one request per cycle while req_ready stays high.
  req_word_t                      fifo_word;
  logic                           fifo_ready;
  logic                           fifo_dead;
  logic                           fifo_live;
  logic                           fifo_pop;

  logic                           head_valid_q;
  req_word_t                      head_word_q;
  logic                           head_dead_q;
  logic                           head_live;
  logic                           head_move;
  logic                           head_kill;

  logic                           out_free;
  logic                           out_bypass;

  assign fifo_word = fifo_word_q[fifo_rd_ptr_q];
  assign fifo_ready = (fifo_count_q > fifo_held_q);
  assign fifo_dead = fifo_dead_q[fifo_rd_ptr_q] ||
                     (disp_fifo_kill_valid && (fifo_word.id == disp_fifo_kill_id));
  assign fifo_live = !fifo_dead && dec_fifo_open[fifo_word.id] &&
                     !(dec_fifo_close_valid && (fifo_word.id == dec_fifo_close_id));

  assign head_kill = disp_fifo_kill_valid && (head_word_q.id == disp_fifo_kill_id);
  assign head_live = head_valid_q && !head_dead_q && dec_fifo_open[head_word_q.id] &&
                     !(dec_fifo_close_valid && (head_word_q.id == dec_fifo_close_id));

  // A presented word stays on the lane until taken, even when its crossing
  // closes or is aborted meanwhile.
  assign out_free = !req_valid || req_ready;
  assign head_move = head_live && out_free;
  assign fifo_pop = fifo_ready && !head_valid_q;
  assign out_bypass = fifo_pop && out_free && fifo_live;

  assign fifo_disp_count = fifo_count_q;
  assign fifo_disp_empty = (fifo_count_q == '0) && !head_valid_q && !req_valid;

  // ==========================================================================
  // Pointers and counts
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_rd_ptr_q <= '0;
      fifo_wr_ptr_q <= '0;
      fifo_count_q  <= '0;
      fifo_held_q   <= '0;
    end else begin
      if (fifo_pop) begin
        fifo_rd_ptr_q <= fifo_rd_ptr_q + PTR_W'(1);
      end
      if (disp_fifo_push) begin
        fifo_wr_ptr_q <= fifo_wr_ptr_q + PTR_W'(1);
      end
      if (disp_fifo_push != fifo_pop) begin
        fifo_count_q <= disp_fifo_push ? fifo_count_q + COUNT_W'(1) : fifo_count_q - COUNT_W'(1);
      end
      if (disp_fifo_release) begin
        fifo_held_q <= '0;
      end else if (disp_fifo_push) begin
        fifo_held_q <= fifo_held_q + COUNT_W'(1);
      end
    end
  end

  // ==========================================================================
  // Entries
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (disp_fifo_push) begin
      fifo_word_q[fifo_wr_ptr_q] <= disp_fifo_word;
    end
  end

  // aborted entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_dead_q <= '0;
    end else begin
      for (int entry = 0; entry < REQ_FIFO_DEPTH; entry++) begin
        if (disp_fifo_push && (fifo_wr_ptr_q == PTR_W'(entry))) begin
          fifo_dead_q[entry] <= 1'b0;
        end else if (disp_fifo_kill_valid && (fifo_word_q[entry].id == disp_fifo_kill_id)) begin
          fifo_dead_q[entry] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Head register
  // ==========================================================================
  // A dead word leaves the head register without waiting for the output.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_word_q  <= '0;
      head_dead_q  <= 1'b0;
    end else if (!head_valid_q) begin
      head_valid_q <= fifo_pop && !out_bypass;
      head_word_q  <= fifo_word;
      head_dead_q  <= fifo_dead;
    end else if (!head_live || out_free) begin
      head_valid_q <= 1'b0;
    end else if (head_kill) begin
      head_dead_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req_data  <= '0;
    end else if (out_free) begin
      req_valid <= head_move || out_bypass;
      req_data  <= head_valid_q ? head_word_q : fifo_word;
    end
  end

endmodule
