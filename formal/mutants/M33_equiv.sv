// ============================================================================
// M33_equiv.sv
// Release queue against its pop-level mutant
// ============================================================================

module M33_equiv
  import vmt_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            push_valid,
    input logic [ID_W-1:0] push_slot,
    input logic [TS_W-1:0] push_time,
    input logic            pop,
    input logic [TS_W-1:0] now
);

  localparam int unsigned DEPTH = 64;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned PTR_W = $clog2(DEPTH);

  // ==========================================================================
  // Original and mutant
  // ==========================================================================
  logic               head_valid_orig;
  logic               head_valid_mut;
  logic [   ID_W-1:0] head_slot_orig;
  logic [   ID_W-1:0] head_slot_mut;
  logic [   TS_W-1:0] head_time_orig;
  logic [   TS_W-1:0] head_time_mut;
  logic               head_due_orig;
  logic               head_due_mut;
  logic               full_orig;
  logic               full_mut;
  logic [LEVEL_W-1:0] level_orig;
  logic [LEVEL_W-1:0] level_mut;

  vmt_decision_queue #(
      .DEPTH (DEPTH),
      .SLOT_W(ID_W),
      .TIME_W(TS_W)
  ) u_orig (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_slot (push_slot),
      .push_time (push_time),
      .pop       (pop),
      .now       (now),
      .head_valid(head_valid_orig),
      .head_slot (head_slot_orig),
      .head_time (head_time_orig),
      .head_due  (head_due_orig),
      .full      (full_orig),
      .level     (level_orig)
  );

  vmt_decision_queue_mutant #(
      .DEPTH (DEPTH),
      .SLOT_W(ID_W),
      .TIME_W(TS_W)
  ) u_mut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_slot (push_slot),
      .push_time (push_time),
      .pop       (pop),
      .now       (now),
      .head_valid(head_valid_mut),
      .head_slot (head_slot_mut),
      .head_time (head_time_mut),
      .head_due  (head_due_mut),
      .full      (full_mut),
      .level     (level_mut)
  );

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  // Entries have no reset, so they start alike in both copies, as in one
  // device built either way.
  always_comb begin
    if (first_q) begin
      assume (!rst_n);
      assume (u_orig.entries == u_mut.entries);
    end
  end

  // ==========================================================================
  // Contract of the decision builder
  // ==========================================================================
  // The builder pushes the crossing opened in this cycle with the time
  // t + L - 6, where t = now - 1 and L is at least LAT_MIN, so a pushed time is
  // never due in the next cycle.
  logic [TS_W-1:0] push_ahead;

  assign push_ahead = push_time - now;

  always_comb begin
    if (rst_n && push_valid) begin
      assume (push_ahead >= TS_W'(LAT_MIN - DEADLINE_D - 3));
    end
  end

  // ==========================================================================
  // Equal ports and equal state
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      assert (head_valid_orig == head_valid_mut);
      assert (!head_valid_orig || (head_slot_orig == head_slot_mut));
      assert (!head_valid_orig || (head_time_orig == head_time_mut));
      assert (head_due_orig == head_due_mut);
      assert (full_orig == full_mut);
      assert (level_orig == level_mut);
      assert (u_orig.read_ptr == u_mut.read_ptr);
      assert (u_orig.write_ptr == u_mut.write_ptr);
    end
    assert (u_orig.entries == u_mut.entries);
  end

  // induction strengthening
  always_comb begin
    if (rst_n) begin
      assert (level_orig <= LEVEL_W'(DEPTH));
      assert (u_orig.write_ptr == PTR_W'(u_orig.read_ptr + PTR_W'(level_orig)));
    end
  end

  // ==========================================================================
  // Reach the differing line
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      cover (pop && head_valid_orig && level_orig == LEVEL_W'(1) && push_valid);
    end
  end

endmodule
