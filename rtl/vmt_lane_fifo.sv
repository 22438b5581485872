// ============================================================================
// vmt_lane_fifo.sv
// One section lane FIFO in flops
// ============================================================================

module vmt_lane_fifo
  import vmt_pkg::*;
#(
    localparam int unsigned PTR_W   = $clog2(LANE_FIFO_DEPTH),
    localparam int unsigned COUNT_W = PTR_W + 1
) (
    input logic clk,
    input logic rst_n,

    // control
    input logic flush,
    input logic wr_valid,
    input lane_word_t wr_word,
    input logic pop,

    // views
    output lane_word_t head,
    output logic [COUNT_W-1:0] count,
    output logic empty,
    output logic full,
    output logic overflow
);

  // ==========================================================================
  // Storage and pointers
  // ==========================================================================
  lane_word_t               mem      [LANE_FIFO_DEPTH];
  logic       [  PTR_W-1:0] wr_ptr_q;
  logic       [  PTR_W-1:0] rd_ptr_q;
  logic       [COUNT_W-1:0] count_q;
  logic                     wr_take;
  logic                     rd_take;

  assign empty = (count_q == '0);
  assign full = (count_q == COUNT_W'(LANE_FIFO_DEPTH));
  assign count = count_q;
  assign head = mem[rd_ptr_q];

  // A pop in the same cycle frees the slot, so a full FIFO still takes the word.
  assign wr_take = wr_valid && !flush && (!full || pop);
  assign rd_take = pop && !flush && !empty;
  assign overflow = wr_valid && !flush && full && !pop;

  always_ff @(posedge clk) begin
    if (wr_take) begin
      mem[wr_ptr_q] <= wr_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (wr_take || rd_take) begin
      wr_ptr_q <= wr_ptr_q + PTR_W'(wr_take);
      rd_ptr_q <= rd_ptr_q + PTR_W'(rd_take);
      count_q  <= count_q + COUNT_W'(wr_take) - COUNT_W'(rd_take);
    end
  end

endmodule
