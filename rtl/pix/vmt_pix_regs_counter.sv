// ============================================================================
// vmt_pix_regs_counter.sv
// Saturating event counter with a clear
// ============================================================================

module vmt_pix_regs_counter #(
    parameter  int unsigned COUNT_W = 32,
    parameter  int unsigned INCR_W  = 1,
    localparam int unsigned LOW_W   = INCR_W + 1,
    localparam int unsigned MID_W   = (COUNT_W - LOW_W) / 2,
    localparam int unsigned HIGH_W  = COUNT_W - LOW_W - MID_W
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic [ INCR_W-1:0] incr,
    output logic [COUNT_W-1:0] count
);

  if (COUNT_W < LOW_W + 2) begin : g_width_check
    $error("vmt_pix_regs_counter: COUNT_W must be at least INCR_W + 3");
  end

  // ==========================================================================
  // Carry select
  // ==========================================================================
  // The low part is one bit wider than an increment, so it carries at most
  // once per add and never in two cycles running, and no carry follows a
  // clear at once. The middle and upper parts therefore take an increment and
  // an all-ones flag registered a cycle earlier, and no carry runs the whole
  // width in one cycle.
  logic [ LOW_W-1:0] low;
  logic [ MID_W-1:0] mid;
  logic [HIGH_W-1:0] high;
  logic [   LOW_W:0] low_sum;
  logic              low_carry;
  logic              count_en;
  logic [ MID_W-1:0] mid_next_q;
  logic              mid_full_q;
  logic [HIGH_W-1:0] high_next_q;
  logic              high_full_q;

  assign low       = count[LOW_W-1:0];
  assign mid       = count[LOW_W+:MID_W];
  assign high      = count[COUNT_W-1-:HIGH_W];
  assign low_sum   = {1'b0, low} + (LOW_W + 1)'(incr);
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
