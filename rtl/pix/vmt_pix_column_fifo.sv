// ============================================================================
// vmt_pix_column_fifo.sv
// Column record FIFO with credits and two heads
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

    // a record may leave a core in a cycle with credit, and is written one
    // cycle later
    output logic        credit,
    input  logic        take,
    input  pix_record_t take_record,

    // head[0] is the oldest record, head[1] the one behind it
    output pix_half_t [        1:0] head,
    input  logic      [        1:0] pop,
    output logic      [LEVEL_W-1:0] level
);

  localparam logic [LEVEL_W-1:0] LEVEL_TWO = LEVEL_W'(2);
  localparam logic [LEVEL_W-1:0] CREDIT_FULL = LEVEL_W'(DEPTH);

  if ((1 << PTR_W) != DEPTH || DEPTH < 2) begin : g_depth_check
    $error("the column FIFO needs a power-of-two depth of at least two");
  end

  // ==========================================================================
  // Credits
  // ==========================================================================
  // A credit is a free entry that no record in flight has claimed yet. It is
  // spent by a take and returned by a pop.
  logic [LEVEL_W-1:0] credit_q;

  assign credit = credit_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDIT_FULL;
    end else if (take || pop != '0) begin
      credit_q <= credit_q - LEVEL_W'(take) + LEVEL_W'(pop);
    end
  end

  // ==========================================================================
  // Write stage
  // ==========================================================================
  logic        push_q;
  pix_record_t push_record_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q <= 1'b0;
    end else begin
      push_q <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      push_record_q <= take_record;
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================
  pix_record_t               mem           [DEPTH];
  logic        [  PTR_W-1:0] write_ptr_q;
  logic        [  PTR_W-1:0] read_ptr_q;
  logic        [  PTR_W-1:0] read_next_ptr;
  logic        [LEVEL_W-1:0] level_q;

  always_ff @(posedge clk) begin
    if (push_q) begin
      mem[write_ptr_q] <= push_record_q;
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
    end else if (push_q) begin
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
    end else if (push_q || pop != '0) begin
      level_q <= level_q + LEVEL_W'(push_q) - LEVEL_W'(pop);
    end
  end

endmodule
