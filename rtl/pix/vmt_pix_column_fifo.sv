// ============================================================================
// vmt_pix_column_fifo.sv
// Column record FIFO with two heads
// ============================================================================

module vmt_pix_column_fifo
  import vmt_pix_pkg::*;
#(
    parameter  int unsigned DEPTH   = PIX_FIFO_DEPTH,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic        push,
    input pix_record_t push_record,

    // head[0] is the oldest record, head[1] the one behind it
    output pix_half_t [        1:0] head,
    input  logic      [        1:0] pop,
    output logic      [LEVEL_W-1:0] level
);

  localparam logic [LEVEL_W-1:0] LEVEL_TWO = LEVEL_W'(2);

  if ((1 << PTR_W) != DEPTH || DEPTH < 2) begin : g_depth_check
    $error("the column FIFO needs a power-of-two depth of at least two");
  end

  // ==========================================================================
  // Storage
  // ==========================================================================
  // The credit loop in front keeps a push off a full FIFO, so the write needs
  // no room check.
  pix_record_t               mem           [DEPTH];
  logic        [  PTR_W-1:0] write_ptr_q;
  logic        [  PTR_W-1:0] read_ptr_q;
  logic        [  PTR_W-1:0] read_next_ptr;
  logic        [LEVEL_W-1:0] level_q;

  always_ff @(posedge clk) begin
    if (push) begin
      mem[write_ptr_q] <= push_record;
    end
  end

  assign read_next_ptr  = read_ptr_q + PTR_W'(1);

  // ==========================================================================
  // Heads
  // ==========================================================================
  assign head[0].valid  = level_q != '0;
  assign head[0].record = mem[read_ptr_q];
  assign head[1].valid  = level_q >= LEVEL_TWO;
  assign head[1].record = mem[read_next_ptr];
  assign level          = level_q;

  // ==========================================================================
  // Pointers and level
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (push) begin
      write_ptr_q <= write_ptr_q + PTR_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
    end else if (pop != '0) begin
      read_ptr_q <= read_ptr_q + PTR_W'(pop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (push || pop != '0) begin
      level_q <= level_q + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

endmodule
