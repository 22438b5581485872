// ============================================================================
// vmt_cal_lane_fifo.sv
// One tower lane FIFO in flops
// ============================================================================

module vmt_cal_lane_fifo
  import vmt_cal_pkg::*;
#(
    localparam int unsigned BODY_SLOTS = CAL_FIFO_DEPTH - 1,
    localparam int unsigned PTR_W      = $clog2(BODY_SLOTS),
    localparam int unsigned COUNT_W    = $clog2(CAL_FIFO_DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,

    // control
    input logic           flush,
    input logic           wr_valid,
    input cal_lane_word_t wr_word,
    input logic           pop,

    // views
    output cal_lane_word_t head,
    output logic           empty,
    output logic           full,
    output logic           overflow
);

  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(CAL_FIFO_DEPTH);
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(BODY_SLOTS - 1);

  // ==========================================================================
  // Storage
  // ==========================================================================
  // The head word has a register of its own, so the aligned crossing leaves
  // the FIFO straight from flops. The body holds the other seven words. A free
  // body slot at wr_ptr_q is written whether or not a word comes, which keeps
  // lane_valid off the storage enables.
  cal_lane_word_t               head_q;
  cal_lane_word_t               body         [BODY_SLOTS];
  logic                         head_valid_q;
  logic           [  PTR_W-1:0] wr_ptr_q;
  logic           [  PTR_W-1:0] rd_ptr_q;
  logic           [COUNT_W-1:0] count_q;
  logic                         full_q;
  logic                         body_empty_q;

  assign head  = head_q;
  assign empty = !head_valid_q;
  assign full  = full_q;

  // ==========================================================================
  // Next state
  // ==========================================================================
  // The caller pops a valid head only, and never writes while flushing.
  logic                         body_write;
  logic                         body_take;
  logic                         head_load;
  logic                         head_from_body;
  cal_lane_word_t               head_next;
  logic                         head_valid_next;
  logic           [COUNT_W-1:0] count_next;
  logic           [  PTR_W-1:0] wr_ptr_step;
  logic           [  PTR_W-1:0] rd_ptr_step;

  assign head_from_body = pop && !body_empty_q;
  assign head_load = flush || pop || !head_valid_q;
  assign body_write = !full_q || pop;
  assign body_take = wr_valid && head_valid_q && !(pop && body_empty_q) && (!full_q || pop);
  assign overflow = wr_valid && full_q && !pop && !flush;

  // The read pointer never reaches 7, so slot 0 stands in for that code.
  cal_lane_word_t body_head;

  always_comb begin
    body_head = body[0];
    for (int slot = 1; slot < BODY_SLOTS; slot++) begin
      if (rd_ptr_q == PTR_W'(slot)) begin
        body_head = body[slot];
      end
    end
  end

  always_comb begin
    if (flush) begin
      head_next = '0;
    end else if (head_from_body) begin
      head_next = body_head;
    end else if (wr_valid) begin
      head_next = wr_word;
    end else begin
      head_next = '0;
    end
  end

  assign head_valid_next = pop ? (wr_valid || !body_empty_q) : (head_valid_q || wr_valid);
  assign count_next = count_q + COUNT_W'(wr_valid && (!full_q || pop)) - COUNT_W'(pop);

  assign wr_ptr_step = (wr_ptr_q == PTR_LAST) ? '0 : wr_ptr_q + PTR_W'(1);
  assign rd_ptr_step = (rd_ptr_q == PTR_LAST) ? '0 : rd_ptr_q + PTR_W'(1);

  // ==========================================================================
  // Words
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (head_load) begin
      head_q <= head_next;
    end
  end

  for (genvar slot = 0; slot < BODY_SLOTS; slot++) begin : g_slot
    always_ff @(posedge clk) begin
      if (body_write && (wr_ptr_q == PTR_W'(slot))) begin
        body[slot] <= wr_word;
      end
    end
  end

  // ==========================================================================
  // Pointers and fill
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      count_q      <= '0;
      full_q       <= 1'b0;
      body_empty_q <= 1'b1;
    end else if (flush) begin
      head_valid_q <= 1'b0;
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      count_q      <= '0;
      full_q       <= 1'b0;
      body_empty_q <= 1'b1;
    end else begin
      head_valid_q <= head_valid_next;
      count_q      <= count_next;
      full_q       <= (count_next == COUNT_FULL);
      body_empty_q <= (count_next[COUNT_W-1:1] == '0);
      if (body_take) begin
        wr_ptr_q <= wr_ptr_step;
      end
      if (head_from_body) begin
        rd_ptr_q <= rd_ptr_step;
      end
    end
  end

endmodule
