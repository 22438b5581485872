// ============================================================================
// P30_equiv.sv
// Event counter against its high_full_q reset mutant
// ============================================================================

module P30_equiv #(
    parameter int unsigned COUNT_W = 32,
    parameter int unsigned INCR_W  = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic [INCR_W-1:0] incr
);

  // ==========================================================================
  // Original and mutant
  // ==========================================================================
  logic [COUNT_W-1:0] count_orig;
  logic [COUNT_W-1:0] count_mut;

  vmt_pix_regs_counter #(
      .COUNT_W(COUNT_W),
      .INCR_W (INCR_W)
  ) u_orig (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .incr (incr),
      .count(count_orig)
  );

  vmt_pix_regs_counter_mutant #(
      .COUNT_W(COUNT_W),
      .INCR_W (INCR_W)
  ) u_mut (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .incr (incr),
      .count(count_mut)
  );

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Equal count and state
  // ==========================================================================
  // high_full_q is read only beside a carry out of the low part, which a
  // count of zero cannot give, and it is reloaded in every cycle.
  always_comb begin
    assert (count_orig == count_mut);
    assert ({u_orig.mid_next_q, u_orig.mid_full_q, u_orig.high_next_q} ==
            {u_mut.mid_next_q, u_mut.mid_full_q, u_mut.high_next_q});
    assert ((u_orig.high_full_q == u_mut.high_full_q) || (count_orig == '0));
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    cover (!first_q && rst_n && (u_orig.high_full_q != u_mut.high_full_q));
    cover (!first_q && rst_n && !clear && u_orig.low_carry);
  end

endmodule
