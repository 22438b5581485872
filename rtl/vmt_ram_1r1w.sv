// ============================================================================
// vmt_ram_1r1w.sv
// One-read one-write RAM wrapper in flops
// ============================================================================

// Read data holds until the next read. A read that meets a write to the same
// entry returns the old contents.
module vmt_ram_1r1w #(
    parameter  int unsigned DEPTH  = 8,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

  localparam int unsigned FLOP_LIMIT = 4096;

  // No two-port macro has a simulation model yet, so a larger array is
  // refused at elaboration rather than built from flops.
  if (DEPTH * WIDTH > FLOP_LIMIT) begin : g_too_large
    $error("vmt_ram_1r1w: %0d x %0d bits is above the flop limit", DEPTH, WIDTH);
  end

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
  end

endmodule
