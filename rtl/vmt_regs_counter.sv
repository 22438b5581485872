// ============================================================================
// vmt_regs_counter.sv
// Saturating event counter with clear
// ============================================================================

module vmt_regs_counter #(
    parameter  int unsigned COUNT_W = 32,
    parameter  int unsigned INCR_W  = 4,
    localparam int unsigned LOW_W   = COUNT_W / 2,
    localparam int unsigned HIGH_W  = COUNT_W - LOW_W
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic [ INCR_W-1:0] incr,
    output logic [COUNT_W-1:0] count
);

  // The upper half is incremented beside the lower add and picked by its
  // carry, so that no carry ripples through all 32 bits in one cycle.
  logic [   LOW_W:0] low_sum;
  logic [HIGH_W-1:0] high_next;
  logic              high_full;
  logic              count_en;

  assign low_sum   = {1'b0, count[LOW_W-1:0]} + (LOW_W + 1)'(incr);
  assign high_next = count[COUNT_W-1:LOW_W] + HIGH_W'(1);
  assign high_full = &count[COUNT_W-1:LOW_W];
  assign count_en  = clear || (incr != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (count_en) begin
      if (clear) begin
        count <= '0;
      end else if (!low_sum[LOW_W]) begin
        count[LOW_W-1:0] <= low_sum[LOW_W-1:0];
      end else if (high_full) begin
        count <= '1;
      end else begin
        count <= {high_next, low_sum[LOW_W-1:0]};
      end
    end
  end

endmodule
