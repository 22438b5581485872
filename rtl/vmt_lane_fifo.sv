// ============================================================================
// vmt_lane_fifo.sv
// One section lane FIFO with a registered head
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

  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(LANE_FIFO_DEPTH);

  // ==========================================================================
  // Storage
  // ==========================================================================
  // The oldest word sits in head_q and the rest in mem, which never holds more
  // than 15 of them. The slot at wr_ptr_q is therefore always free and is
  // written in every cycle, which keeps the lane inputs and the pop off the
  // storage enables. A word counts only once wr_ptr_q moves past it.
  lane_word_t               mem          [LANE_FIFO_DEPTH];
  lane_word_t               head_q;
  logic                     head_valid_q;
  logic       [  PTR_W-1:0] wr_ptr_q;
  logic       [  PTR_W-1:0] rd_ptr_q;
  logic       [COUNT_W-1:0] count_q;
  logic                     full_q;

  assign head  = head_q;
  assign count = count_q;
  assign empty = !head_valid_q;
  assign full  = full_q;

  always_ff @(posedge clk) begin
    mem[wr_ptr_q] <= wr_word;
  end

  // ==========================================================================
  // Next state with and without a pop
  // ==========================================================================
  // The pop is decided late in the cycle, so every register takes one of two
  // prepared values and the pop only selects between them. The caller pops a
  // valid head only.
  logic               stored_none;
  logic               count_last;
  logic [COUNT_W-1:0] count_pop;
  logic [COUNT_W-1:0] count_hold;
  logic               take_hold;
  logic               store_pop;
  logic               store_hold;
  logic               head_load_pop;
  logic               head_load_hold;
  logic               store;
  logic               fetch;
  logic               head_load;

  assign stored_none = (count_q[COUNT_W-1:1] == '0);
  assign count_last = (count_q == COUNT_FULL - COUNT_W'(1));

  assign take_hold = wr_valid && !full_q;
  assign count_pop = count_q - COUNT_W'(!wr_valid);
  assign count_hold = count_q + COUNT_W'(take_hold);

  // a word taken with the head empty, or with only the head left at a pop,
  // goes straight to the head
  assign store_pop = wr_valid && !stored_none;
  assign store_hold = take_hold && head_valid_q;
  assign head_load_pop = wr_valid || !stored_none;
  assign head_load_hold = wr_valid && !head_valid_q;

  assign store = pop ? store_pop : store_hold;
  assign fetch = pop && !stored_none;
  assign head_load = pop ? head_load_pop : head_load_hold;
  assign overflow = wr_valid && !flush && full_q && !pop;

  // ==========================================================================
  // Head and pointers
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      count_q      <= '0;
      full_q       <= 1'b0;
    end else if (flush) begin
      head_valid_q <= 1'b0;
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      count_q      <= '0;
      full_q       <= 1'b0;
    end else begin
      if (pop) begin
        head_valid_q <= head_load_pop;
        count_q      <= count_pop;
        full_q       <= full_q && wr_valid;
      end else begin
        head_valid_q <= head_valid_q || wr_valid;
        count_q      <= count_hold;
        full_q       <= full_q || (count_last && wr_valid);
      end
      if (store) begin
        wr_ptr_q <= wr_ptr_q + PTR_W'(1);
      end
      if (fetch) begin
        rd_ptr_q <= rd_ptr_q + PTR_W'(1);
      end
    end
  end

  // the head takes the oldest stored word, or the arriving one when none is stored
  always_ff @(posedge clk) begin
    if (head_load) begin
      head_q <= stored_none ? wr_word : mem[rd_ptr_q];
    end
  end

endmodule
