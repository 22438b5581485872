// ============================================================================
// vmt_pix_trigger_tags.sv
// Tag allocation, open and release pointers
// ============================================================================

module vmt_pix_trigger_tags #(
    parameter  int unsigned TAG_W = 5,
    // cycles from the strobe to its request
    parameter  int unsigned DELAY = 3,
    localparam int unsigned PTR_W = TAG_W + 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             request,
    output logic             accept,
    output logic [TAG_W-1:0] accept_tag,
    input  logic             open,
    input  logic             release_tag,
    output logic [PTR_W-1:0] alloc_ptr,
    output logic [PTR_W-1:0] open_ptr,
    output logic [PTR_W-1:0] release_ptr,
    output logic [PTR_W-1:0] held
);

  logic [PTR_W-1:0]            alloc_q;
  logic [PTR_W-1:0]            open_q;
  logic [PTR_W-1:0]            release_q;

  // ==========================================================================
  // Release pointer of the strobe cycle
  // ==========================================================================
  // A request is judged on the tags held in its strobe cycle, DELAY cycles
  // back. A trailer taken in that cycle has not yet moved release_q, so its
  // tag still counts as held.
  logic [DELAY-1:0][PTR_W-1:0] release_line_q;
  logic [PTR_W-1:0]            held_at_strobe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_line_q <= '0;
    end else begin
      release_line_q[0] <= release_q;
      for (int stage = 1; stage < DELAY; stage++) begin
        release_line_q[stage] <= release_line_q[stage-1];
      end
    end
  end

  // The line lags release_q, so the difference is never above the tag count.
  assign held_at_strobe = alloc_q - release_line_q[DELAY-1];
  assign accept = request && !held_at_strobe[TAG_W];
  assign accept_tag = alloc_q[TAG_W-1:0];

  // ==========================================================================
  // Pointers
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q   <= '0;
      open_q    <= '0;
      release_q <= '0;
    end else begin
      if (accept) begin
        alloc_q <= alloc_q + PTR_W'(1);
      end
      if (open) begin
        open_q <= open_q + PTR_W'(1);
      end
      if (release_tag) begin
        release_q <= release_q + PTR_W'(1);
      end
    end
  end

  assign alloc_ptr   = alloc_q;
  assign open_ptr    = open_q;
  assign release_ptr = release_q;
  assign held        = alloc_q - release_q;

endmodule
