// ============================================================================
// vmt_cal_frame_fifo.sv
// Small flop FIFO for headers and results
// ============================================================================

module vmt_cal_frame_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,

    output logic [  WIDTH-1:0] head,
    output logic               empty,
    output logic               full,
    output logic [COUNT_W-1:0] count
);

  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(DEPTH);

  // ==========================================================================
  // Storage
  // ==========================================================================
  logic [WIDTH-1:0] mem[DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;

  // A push into a full FIFO is taken only with a pop in the same cycle.
  always_ff @(posedge clk) begin
    if (push) begin
      mem[write_ptr_q] <= push_data;
    end
  end

  assign head  = mem[read_ptr_q];
  assign empty = (count_q == '0);
  assign full  = (count_q == COUNT_FULL);
  assign count = count_q;

  // ==========================================================================
  // Pointers
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (push) begin
      write_ptr_q <= (write_ptr_q == PTR_LAST) ? '0 : write_ptr_q + PTR_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
    end else if (pop) begin
      read_ptr_q <= (read_ptr_q == PTR_LAST) ? '0 : read_ptr_q + PTR_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + COUNT_W'(1) : count_q - COUNT_W'(1);
    end
  end

endmodule
