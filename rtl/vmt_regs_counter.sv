// ============================================================================
// vmt_regs_counter.sv
// Saturating event counter with clear
// ============================================================================

module vmt_regs_counter #(
    parameter  int unsigned COUNT_W = 32,
    parameter  int unsigned INCR_W  = 4,
    localparam int unsigned LOW_W   = 8,
    localparam int unsigned MID_W   = (COUNT_W - LOW_W) / 2,
    localparam int unsigned HIGH_W  = COUNT_W - LOW_W - MID_W
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic [ INCR_W-1:0] incr,
    output logic [COUNT_W-1:0] count
);

  // ==========================================================================
  // Carry select
  // ==========================================================================
  // Only the low byte is added in the cycle of an increment. The middle and
  // upper parts load an increment and an all-ones flag registered one cycle
  // earlier. These are never stale when used, because two carries out of the
  // low byte are at least 16 cycles apart, no carry follows a clear in the
  // next cycle, and saturation only sets parts that were already all ones.
  logic [   LOW_W:0] low_sum;
  logic              low_carry;
  logic              count_en;
  logic [ MID_W-1:0] mid_next_q;
  logic              mid_full_q;
  logic [HIGH_W-1:0] high_next_q;
  logic              high_full_q;

  logic [ MID_W-1:0] mid;
  logic [HIGH_W-1:0] high;

  assign mid       = count[LOW_W+:MID_W];
  assign high      = count[COUNT_W-1-:HIGH_W];
  assign low_sum   = {1'b0, count[LOW_W-1:0]} + (LOW_W + 1)'(incr);
  assign low_carry = low_sum[LOW_W];
  assign count_en  = clear || (incr != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_next_q  <= MID_W'(1);
      mid_full_q  <= 1'b0;
      high_next_q <= HIGH_W'(1);
      high_full_q <= 1'b0;
    end else begin
      mid_next_q  <= mid + MID_W'(1);
      mid_full_q  <= &mid;
      high_next_q <= high + HIGH_W'(1);
      high_full_q <= &high;
    end
  end

  // ==========================================================================
  // Count
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (count_en) begin
      if (clear) begin
        count <= '0;
      end else if (!low_carry) begin
        count[LOW_W-1:0] <= low_sum[LOW_W-1:0];
      end else if (!mid_full_q) begin
        count <= {high, mid_next_q, low_sum[LOW_W-1:0]};
      end else if (!high_full_q) begin
        count <= {high_next_q, MID_W'(0), low_sum[LOW_W-1:0]};
      end else begin
        count <= '1;
      end
    end
  end

endmodule
