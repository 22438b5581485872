// ============================================================================
// vmt_lane_fifo.sv
// One section lane FIFO in flops
// ============================================================================

module vmt_lane_fifo
  import vmt_pkg::*;
#(
    localparam int unsigned SLOTS   = LANE_FIFO_DEPTH + 1,
    localparam int unsigned PTR_W   = $clog2(SLOTS),
    localparam int unsigned COUNT_W = $clog2(LANE_FIFO_DEPTH) + 1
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
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(SLOTS - 1);

  // ==========================================================================
  // Storage
  // ==========================================================================
  // The array has one slot more than the FIFO holds, so the slot at wr_ptr_q
  // is always free and is written in every cycle. This keeps the lane inputs
  // and the pop off the storage enables. A word counts only once wr_ptr_q
  // moves past it.
  lane_word_t               mem          [SLOTS];
  logic                     head_flag0_q;
  logic                     head_flag1_q;
  logic                     head_valid_q;
  logic       [  PTR_W-1:0] wr_ptr_q;
  logic       [  PTR_W-1:0] rd_ptr_q;
  logic       [  PTR_W-1:0] rd_next_q;
  logic       [COUNT_W-1:0] count_q;
  logic                     full_q;

  assign head.hits  = mem[rd_ptr_q].hits;
  assign head.flag0 = head_flag0_q;
  assign head.flag1 = head_flag1_q;
  assign count      = count_q;
  assign empty      = !head_valid_q;
  assign full       = full_q;

  always_ff @(posedge clk) begin
    mem[wr_ptr_q] <= wr_word;
  end

  // ==========================================================================
  // Next state with and without a pop
  // ==========================================================================
  // The pop is decided late in the cycle, so every register takes one of two
  // prepared values and the pop only selects between them. The head flags are
  // kept apart from the array for the same reason. The caller pops a valid
  // head only.
  logic               stored_none;
  logic               count_last;
  logic [COUNT_W-1:0] count_pop;
  logic [COUNT_W-1:0] count_hold;
  logic               take_hold;
  logic               store;
  logic               flags_load;
  logic               next_flag0;
  logic               next_flag1;
  logic [  PTR_W-1:0] wr_ptr_step;
  logic [  PTR_W-1:0] rd_next_step;

  assign stored_none  = (count_q[COUNT_W-1:1] == '0);
  assign count_last   = (count_q == COUNT_FULL - COUNT_W'(1));

  assign take_hold    = wr_valid && !full_q;
  assign count_pop    = count_q - COUNT_W'(!wr_valid);
  assign count_hold   = count_q + COUNT_W'(take_hold);
  assign store        = pop ? wr_valid : take_hold;
  assign overflow     = wr_valid && !flush && full_q && !pop;

  // a word taken with the FIFO empty, or with only the head left at a pop,
  // becomes the head at once
  assign flags_load   = pop ? (wr_valid || !stored_none) : (wr_valid && !head_valid_q);
  assign next_flag0   = (pop && !stored_none) ? mem[rd_next_q].flag0 : wr_word.flag0;
  assign next_flag1   = (pop && !stored_none) ? mem[rd_next_q].flag1 : wr_word.flag1;

  assign wr_ptr_step  = (wr_ptr_q == PTR_LAST) ? '0 : wr_ptr_q + PTR_W'(1);
  assign rd_next_step = (rd_next_q == PTR_LAST) ? '0 : rd_next_q + PTR_W'(1);

  // ==========================================================================
  // Head and pointers
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      rd_next_q    <= PTR_W'(1);
      count_q      <= '0;
      full_q       <= 1'b0;
    end else if (flush) begin
      head_valid_q <= 1'b0;
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      rd_next_q    <= PTR_W'(1);
      count_q      <= '0;
      full_q       <= 1'b0;
    end else begin
      if (pop) begin
        head_valid_q <= wr_valid || !stored_none;
        rd_ptr_q     <= rd_next_q;
        rd_next_q    <= rd_next_step;
        count_q      <= count_pop;
        full_q       <= full_q && wr_valid;
      end else begin
        head_valid_q <= head_valid_q || wr_valid;
        count_q      <= count_hold;
        full_q       <= full_q || (count_last && wr_valid);
      end
      if (store) begin
        wr_ptr_q <= wr_ptr_step;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flags_load) begin
      head_flag0_q <= next_flag0;
      head_flag1_q <= next_flag1;
    end
  end

endmodule
