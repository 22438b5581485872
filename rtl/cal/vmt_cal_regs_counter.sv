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

  localparam int unsigned LOW_W = COUNT_W / 2;
  localparam int unsigned HIGH_W = COUNT_W - LOW_W;
  localparam logic [LOW_W-1:0] LOW_BEFORE_ONES = {{(LOW_W - 1) {1'b1}}, 1'b0};

  logic               count_en;
  logic               full;
  logic               step;
  logic               low_ones_q;
  logic [COUNT_W-1:0] count_next;

  // The low half being all ones is kept in a flop, so that each half adds on
  // its own and no carry runs the full width in one cycle. The synthesis
  // turned a written-out carry tree back into a chain that missed the cycle.
  assign full                        = low_ones_q && (&count[COUNT_W-1:LOW_W]);
  assign step                        = incr && !full;
  assign count_en                    = clear || step;

  assign count_next[LOW_W-1:0]       = count[LOW_W-1:0] + LOW_W'(1);
  assign count_next[COUNT_W-1:LOW_W] = count[COUNT_W-1:LOW_W] + HIGH_W'(low_ones_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (count_en) begin
      count <= clear ? '0 : count_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_ones_q <= 1'b0;
    end else if (count_en) begin
      low_ones_q <= !clear && (count[LOW_W-1:0] == LOW_BEFORE_ONES);
    end
  end

endmodule
