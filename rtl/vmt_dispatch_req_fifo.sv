// ============================================================================
// vmt_dispatch_req_fifo.sv
// Request lane FIFO with crossing release and discard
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

    input logic [NUM_IDS-1:0] dec_fifo_open,

    // request lane
    output logic      req_valid,
    input  logic      req_ready,
    output req_word_t req_data,

    output logic [COUNT_W-1:0] fifo_disp_count
);

  // ==========================================================================
  // Storage
  // ==========================================================================
  req_word_t                      fifo_word_q      [REQ_FIFO_DEPTH];
  logic      [REQ_FIFO_DEPTH-1:0] fifo_dead_q;
  logic      [         PTR_W-1:0] fifo_rd_ptr_q;
  logic      [         PTR_W-1:0] fifo_wr_ptr_q;
  logic      [       COUNT_W-1:0] fifo_count_q;
  logic      [       COUNT_W-1:0] fifo_held_q;
  logic                           fifo_presented_q;

  // ==========================================================================
  // Head
  // ==========================================================================
  req_word_t                      head_word;
  logic                           head_valid;
  logic                           head_released;
  logic                           head_dead;
  logic                           head_open;
  logic                           head_discard;
  logic                           fifo_pop;

  assign head_valid = (fifo_count_q != '0);
  assign head_released = (fifo_count_q > fifo_held_q);
  assign head_word = fifo_word_q[fifo_rd_ptr_q];
  assign head_dead = fifo_dead_q[fifo_rd_ptr_q];
  assign head_open = dec_fifo_open[head_word.id];

  // A presented word stays on the lane until taken, even when its crossing
  // closes or is aborted meanwhile.
  assign req_valid = fifo_presented_q || (head_valid && head_released && !head_dead && head_open);
  assign req_data = head_valid ? head_word : '0;

  assign head_discard = head_valid && head_released && !fifo_presented_q &&
                        (head_dead || !head_open);
  assign fifo_pop = (req_valid && req_ready) || head_discard;

  assign fifo_disp_count = fifo_count_q;

  // ==========================================================================
  // Pointers and counts
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_rd_ptr_q    <= '0;
      fifo_wr_ptr_q    <= '0;
      fifo_count_q     <= '0;
      fifo_held_q      <= '0;
      fifo_presented_q <= 1'b0;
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
      fifo_presented_q <= req_valid && !req_ready;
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

endmodule
