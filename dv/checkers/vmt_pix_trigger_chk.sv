// ============================================================================
// vmt_pix_trigger_chk.sv
// Tag, acceptance and trigger table assertions
// ============================================================================

module vmt_pix_trigger_chk
  import vmt_pix_pkg::*;
(
    input logic clk,
    // The assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input pix_bx_trig_t                          bx_trigger_req,
    input pix_trig_grant_t                       trigger_bx_grant,
    input pix_column_count_t [  PIX_COLUMNS-1:0] column_trigger_count,
    input logic              [PIX_TAG_PTR_W-1:0] trigger_column_open,
    input pix_event_t                            trigger_builder_event,
    input logic                                  builder_trigger_release,
    input logic                                  trigger_regs_received,
    input logic                                  trigger_regs_refused,
    input logic              [PIX_TAG_PTR_W-1:0] trigger_regs_held,

    // internal state
    input logic                     accept,
    input logic [    PIX_TAG_W-1:0] accept_tag,
    input logic [PIX_TAG_PTR_W-1:0] alloc_ptr,
    input logic [PIX_TAG_PTR_W-1:0] release_ptr
);

  // ==========================================================================
  // Reset gate
  // ==========================================================================
  // Reset loads a key rather than a single bit, so that no random start state
  // passes for a reset and nothing is checked before the first one.
  localparam logic [31:0] RESET_KEY = 32'h6a09_e667;

  logic [31:0] reset_key_q;
  logic        reset_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_key_q <= RESET_KEY;
    end
  end

  assign reset_seen = reset_key_q == RESET_KEY;

  // Checks that look back wait out the stages after each reset, because the
  // cycle in which reset falls can be sampled before it.
  logic [3:0] settle_q;
  logic       settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (settle_q != '1) begin
      settle_q <= settle_q + 4'd1;
    end
  end

  assign settled = settle_q > 4'(PIX_BX_REQ_STAGES);

  localparam int unsigned DELAY = PIX_BX_REQ_STAGES;
  localparam int unsigned COUNT_W = PIX_TAG_PTR_W;
  localparam logic [COUNT_W-1:0] TAGS = COUNT_W'(PIX_TAGS);

  // ==========================================================================
  // Reference tags and table
  // ==========================================================================
  // A tag is held from its acceptance to the end of its trailer's cycle.
  // Counts go to the oldest accepted tag still without them, and the tag
  // opens two cycles after they arrive.
  logic                               request;
  logic                               refuse;
  logic                               count_in;
  logic                               count_in_q;
  logic       [         PIX_TAGS-1:0] held_q;
  logic       [          COUNT_W-1:0] held_count;
  logic       [        PIX_TAG_W-1:0] next_alloc_q;
  logic       [        PIX_TAG_W-1:0] next_count_q;
  logic       [        PIX_TAG_W-1:0] next_release_q;
  logic       [          COUNT_W-1:0] due_q;
  logic       [          COUNT_W-1:0] opened_q;
  logic       [       PIX_L1ID_W-1:0] l1id_q;
  logic                               trig_lost_q;
  logic                               strobe_err_q;
  logic       [       PIX_L1ID_W-1:0] l1id;
  pix_event_t [         PIX_TAGS-1:0] table_q;
  logic       [PIX_EVENT_COUNT_W-1:0] count_total;

  assign request = bx_trigger_req.strobe && bx_trigger_req.trigger;
  assign refuse = request && !accept;
  assign count_in = column_trigger_count[0].valid && column_trigger_count[0].accept;
  assign l1id = bx_trigger_req.ecr ? '0 : l1id_q;

  always_comb begin
    held_count = '0;
    for (int tag = 0; tag < PIX_TAGS; tag++) begin
      held_count = held_count + COUNT_W'(held_q[tag]);
    end
    count_total = '0;
    for (int column = 0; column < PIX_COLUMNS; column++) begin
      count_total = count_total + PIX_EVENT_COUNT_W'(column_trigger_count[column].triggered);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q         <= '0;
      next_alloc_q   <= '0;
      next_count_q   <= '0;
      next_release_q <= '0;
      due_q          <= '0;
      count_in_q     <= 1'b0;
      opened_q       <= '0;
      l1id_q         <= '0;
      trig_lost_q    <= 1'b0;
      strobe_err_q   <= 1'b0;
    end else begin
      if (accept) begin
        held_q[accept_tag] <= 1'b1;
        next_alloc_q       <= next_alloc_q + PIX_TAG_W'(1);
      end
      if (builder_trigger_release) begin
        held_q[next_release_q] <= 1'b0;
        next_release_q         <= next_release_q + PIX_TAG_W'(1);
      end
      if (count_in) begin
        next_count_q <= next_count_q + PIX_TAG_W'(1);
      end
      due_q    <= due_q + COUNT_W'(accept) - COUNT_W'(count_in);
      count_in_q <= count_in;
      opened_q <= opened_q + COUNT_W'(count_in_q) - COUNT_W'(builder_trigger_release);
      if (bx_trigger_req.strobe) begin
        l1id_q <= l1id + PIX_L1ID_W'(request);
      end
      if (request) begin
        trig_lost_q <= !accept;
      end
      if (accept) begin
        strobe_err_q <= 1'b0;
      end else if (bx_trigger_req.strobe && bx_trigger_req.strobe_err) begin
        strobe_err_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      table_q[accept_tag].tag <= accept_tag;
      table_q[accept_tag].l1id <= l1id;
      table_q[accept_tag].bcid <= bx_trigger_req.ring.bcid;
      table_q[accept_tag].flags <= {
        strobe_err_q || bx_trigger_req.strobe_err,
        bx_trigger_req.ring.injected,
        trig_lost_q,
        bx_trigger_req.ring.lost
      };
    end
    if (count_in) begin
      table_q[next_count_q].count <= count_total;
      for (int column = 0; column < PIX_COLUMNS; column++) begin
        table_q[next_count_q].column_count[column] <= column_trigger_count[column].triggered;
      end
    end
  end

  // ==========================================================================
  // Acceptance
  // ==========================================================================
  ast_request_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
      bx_trigger_req.strobe |=> !bx_trigger_req.strobe [* (PIX_XING_CYCLES - 1)])
  else $error("requests closer than a crossing");

  // Requests are a crossing apart, so no acceptance falls between a strobe
  // and its decision.
  ast_accept_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled) accept == (request && $past(
      held_count, DELAY
  ) < TAGS))
  else $error("acceptance against %0d tags held at the strobe", $past(held_count, DELAY));

  ast_no_reuse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
      accept |-> !held_q[accept_tag])
  else $error("tag %0d reused while held", $sampled(accept_tag));

  ast_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
      accept |-> accept_tag == next_alloc_q)
  else $error("tag %0d out of order", $sampled(accept_tag));

  ast_grant :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
      trigger_bx_grant.accept == $past(
      accept
  ) && (!trigger_bx_grant.accept || trigger_bx_grant.tag == $past(
      accept_tag
  )))
  else $error("grant differs from the decision");

  ast_counter_events :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
      trigger_regs_received == $past(
      request
  ) && trigger_regs_refused == $past(
      refuse
  ))
  else $error("received or refused pulse differs from the decision");

  // ==========================================================================
  // Pointers
  // ==========================================================================
  logic [COUNT_W-1:0] alloc_ahead;
  logic [COUNT_W-1:0] open_ahead;

  assign alloc_ahead = alloc_ptr - release_ptr;
  assign open_ahead  = trigger_column_open - release_ptr;

  ast_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
      trigger_regs_held == held_count && alloc_ahead == held_count)
  else $error("%0d tags held, %0d expected", $sampled(trigger_regs_held), $sampled(held_count));

  ast_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled) held_count <= TAGS)
  else $error("more tags held than exist");

  ast_open_behind_alloc :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled) open_ahead <= alloc_ahead)
  else $error("open pointer ahead of allocation");

  ast_open_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled) trigger_column_open == $past(
      trigger_column_open
  ) + COUNT_W'($past(
      count_in, 2
  )))
  else $error("open pointer moved without its counts");

  ast_count_due :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled) count_in |-> due_q != '0)
  else $error("counts arrived for no accepted tag");

  ast_release_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
      builder_trigger_release |-> release_ptr[PIX_TAG_W-1:0] == next_release_q &&
      held_q[next_release_q] && open_ahead != '0 && opened_q != '0)
  else $error("release of tag %0d out of order or not open", $sampled(next_release_q));

  // ==========================================================================
  // Oldest open tag
  // ==========================================================================
  logic [PIX_TAG_W-1:0] shown_tag;

  assign shown_tag = next_release_q + PIX_TAG_W'(builder_trigger_release);

  ast_event_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
      trigger_builder_event.valid |-> trigger_builder_event.tag == shown_tag &&
      opened_q > COUNT_W'(builder_trigger_release))
  else
    $error(
        "event of tag %0d shown, oldest open is %0d",
        $sampled(
            trigger_builder_event.tag
        ),
        $sampled(
            shown_tag
        )
    );

  pix_event_t expected_event;

  always_comb begin
    expected_event       = table_q[shown_tag];
    expected_event.valid = 1'b1;
  end

  ast_event_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
      trigger_builder_event.valid |-> trigger_builder_event == expected_event)
  else $error("event of tag %0d differs from its trigger and counts", $sampled(shown_tag));

  ast_event_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
      trigger_builder_event.valid && !builder_trigger_release |=>
      trigger_builder_event.valid || builder_trigger_release)
  else $error("open event withdrawn before its release");

  ast_event_prompt :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !settled)
      opened_q != '0 && !builder_trigger_release |=>
      trigger_builder_event.valid || builder_trigger_release)
  else $error("open tag not shown within a cycle");

endmodule

bind vmt_pix_trigger vmt_pix_trigger_chk u_trigger_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .bx_trigger_req         (bx_trigger_req),
    .trigger_bx_grant       (trigger_bx_grant),
    .column_trigger_count   (column_trigger_count),
    .trigger_column_open    (trigger_column_open),
    .trigger_builder_event  (trigger_builder_event),
    .builder_trigger_release(builder_trigger_release),
    .trigger_regs_received  (trigger_regs_received),
    .trigger_regs_refused   (trigger_regs_refused),
    .trigger_regs_held      (trigger_regs_held),
    .accept                 (accept),
    .accept_tag             (accept_tag),
    .alloc_ptr              (alloc_ptr),
    .release_ptr            (release_ptr)
);
