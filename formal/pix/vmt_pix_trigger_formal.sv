// ============================================================================
// vmt_pix_trigger_formal.sv
// Tag pointer proof of the trigger unit
// ============================================================================

module vmt_pix_trigger_formal #(
    parameter  int unsigned TAG_W = 2,
    parameter  int unsigned DELAY = 3,
    localparam int unsigned PTR_W = TAG_W + 1,
    localparam int unsigned TAGS  = 1 << TAG_W,
    localparam int unsigned GAP_W = $clog2(DELAY + 2)
) (
    input logic clk,
    input logic rst_n,
    input logic request,
    input logic open,
    input logic release_tag
);

  localparam logic [PTR_W-1:0] TAG_COUNT = PTR_W'(TAGS);
  localparam logic [GAP_W-1:0] GAP_DONE = GAP_W'(DELAY + 1);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic             accept;
  logic [TAG_W-1:0] accept_tag;
  logic [PTR_W-1:0] alloc_ptr;
  logic [PTR_W-1:0] open_ptr;
  logic [PTR_W-1:0] release_ptr;
  logic [PTR_W-1:0] held;

  vmt_pix_trigger_tags #(
      .TAG_W(TAG_W),
      .DELAY(DELAY)
  ) u_tags (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .accept     (accept),
      .accept_tag (accept_tag),
      .open       (open),
      .release_tag(release_tag),
      .alloc_ptr  (alloc_ptr),
      .open_ptr   (open_ptr),
      .release_ptr(release_ptr),
      .held       (held)
  );

  // ==========================================================================
  // Reference tags
  // ==========================================================================
  // held_q marks every tag from its acceptance to the end of its trailer's
  // cycle. held_line_q keeps it for the strobe cycles of later decisions.
  logic [ TAGS-1:0]           held_q;
  logic [DELAY-1:0][TAGS-1:0] held_line_q;
  logic [PTR_W-1:0]           accepted_q;
  logic [PTR_W-1:0]           opened_q;
  logic [PTR_W-1:0]           released_q;
  logic [GAP_W-1:0]           since_request_q;

  function automatic logic [PTR_W-1:0] ones(logic [TAGS-1:0] tags);
    logic [PTR_W-1:0] count;
    count = '0;
    for (int tag = 0; tag < TAGS; tag++) begin
      count = count + PTR_W'(tags[tag]);
    end
    return count;
  endfunction

  logic [TAG_W-1:0] release_tag_now;
  logic [PTR_W-1:0] held_count;
  logic [PTR_W-1:0] held_at_strobe;
  logic [PTR_W-1:0] waiting;
  logic [PTR_W-1:0] open_ahead;

  assign release_tag_now = released_q[TAG_W-1:0];
  assign held_count      = ones(held_q);
  assign held_at_strobe  = ones(held_line_q[DELAY-1]);
  assign waiting         = accepted_q - opened_q;
  assign open_ahead      = opened_q - released_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q          <= '0;
      held_line_q     <= '0;
      accepted_q      <= '0;
      opened_q        <= '0;
      released_q      <= '0;
      since_request_q <= GAP_DONE;
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (accept && accept_tag == TAG_W'(tag)) begin
          held_q[tag] <= 1'b1;
        end else if (release_tag && release_tag_now == TAG_W'(tag)) begin
          held_q[tag] <= 1'b0;
        end
      end
      held_line_q[0] <= held_q;
      for (int stage = 1; stage < DELAY; stage++) begin
        held_line_q[stage] <= held_line_q[stage-1];
      end
      accepted_q <= accepted_q + PTR_W'(accept);
      opened_q   <= opened_q + PTR_W'(open);
      released_q <= released_q + PTR_W'(release_tag);
      if (request) begin
        since_request_q <= GAP_W'(1);
      end else if (since_request_q != GAP_DONE) begin
        since_request_q <= since_request_q + GAP_W'(1);
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The proof needs one reset cycle at the start, which only an initial value
  // can give.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Assumptions, each kept by the units around the trigger
  // - one reset cycle at the start
  // - requests more than DELAY cycles apart (applied strobes are ten apart)
  // - counts only for an accepted tag still without them
  // - a release only of an open tag
  always_comb begin
    assume (rst_n == started);
    assume (!request || since_request_q == GAP_DONE);
    assume (!open || waiting != '0);
    assume (!release_tag || open_ahead != '0);
  end

  // ==========================================================================
  // Tag rules
  // ==========================================================================
  ast_no_reuse :
  assert property (@(posedge clk) !rst_n || !accept || !held_q[accept_tag]);

  ast_accept_rule :
  assert property (@(posedge clk) !rst_n || accept == (request && held_at_strobe < TAG_COUNT));

  ast_accept_order :
  assert property (@(posedge clk) !rst_n || !accept || accept_tag == accepted_q[TAG_W-1:0]);

  ast_open_behind_alloc :
  assert property (@(posedge clk) !rst_n || (open_ptr - release_ptr) <= (alloc_ptr - release_ptr));

  ast_held_bound :
  assert property (@(posedge clk) !rst_n || (alloc_ptr - release_ptr) <= TAG_COUNT);

  ast_release_order :
  assert property (@(posedge clk) !rst_n || !release_tag ||
      (release_ptr[TAG_W-1:0] == release_tag_now && held_q[release_tag_now] &&
       open_ptr != release_ptr));

  ast_held_count :
  assert property (@(posedge clk) !rst_n || held == held_count);

  // ==========================================================================
  // Induction
  // ==========================================================================
  // These tie the unit's pointers to the reference counts, and the held
  // tags to the window between the release and allocation pointers.
  ast_alloc_ptr :
  assert property (@(posedge clk) !rst_n || alloc_ptr == accepted_q);

  ast_open_ptr :
  assert property (@(posedge clk) !rst_n || open_ptr == opened_q);

  ast_release_ptr :
  assert property (@(posedge clk) !rst_n || release_ptr == released_q);

  ast_open_reference :
  assert property (@(posedge clk) !rst_n || open_ahead <= accepted_q - released_q);

  for (genvar tag = 0; tag < TAGS; tag++) begin : g_tag
    logic [TAG_W-1:0] offset;

    assign offset = TAG_W'(tag) - release_tag_now;

    ast_held_window :
    assert property (@(posedge clk) !rst_n ||
        held_q[tag] == (PTR_W'(offset) < accepted_q - released_q));
  end

  ast_line_first :
  assert property (@(posedge clk) !rst_n || (release_ptr - u_tags.release_line_q[0]) <= PTR_W'(1));

  for (genvar stage = 1; stage < DELAY; stage++) begin : g_step
    ast_line_step :
    assert property (@(posedge clk) !rst_n ||
        (u_tags.release_line_q[stage-1] - u_tags.release_line_q[stage]) <= PTR_W'(1));
  end

  for (genvar stage = 0; stage < DELAY; stage++) begin : g_stage
    ast_line_bound :
    assert property (@(posedge clk) !rst_n || ones(held_line_q[stage]) <= TAG_COUNT);

    ast_line_release :
    assert property (@(posedge clk) !rst_n ||
        (alloc_ptr - u_tags.release_line_q[stage]) <= TAG_COUNT);
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  cov_all_held :
  cover property (@(posedge clk) rst_n && held == TAG_COUNT);

  cov_refused :
  cover property (@(posedge clk) rst_n && request && !accept);

  // a trailer taken after the strobe does not free its tag for the decision
  cov_refused_after_release :
  cover property (@(posedge clk) rst_n && request && !accept && held != TAG_COUNT);

  cov_reused :
  cover property (@(posedge clk) rst_n && accept && accepted_q[PTR_W-1]);

endmodule
