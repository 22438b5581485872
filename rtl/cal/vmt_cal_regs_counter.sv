// ============================================================================
// vmt_cal_regs_counter.sv
// Saturating event counter with clear
// ============================================================================

module vmt_cal_regs_counter #(
    parameter int unsigned COUNT_W = 32
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic               incr,
    output logic [COUNT_W-1:0] count
);

  logic count_en;
  logic full;

  assign full     = &count;
  assign count_en = clear || (incr && !full);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (count_en) begin
      count <= clear ? '0 : count + COUNT_W'(1);
    end
  end

endmodule
