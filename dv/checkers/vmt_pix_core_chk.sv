// ============================================================================
// vmt_pix_core_chk.sv
// Grant order, tag count and queue assertions of a core
// ============================================================================

module vmt_pix_core_chk
  import vmt_pix_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH   = 4,
    localparam int unsigned REGIONS       = PIX_CORE_REGIONS,
    localparam int unsigned QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    // The assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // ports of the unit
    input logic           column_core_strobe,
    input logic           column_core_mask_read,
    input logic           core_column_count_valid,
    input pix_core_head_t core_column_head,
    input logic           column_core_pop,
    input logic           core_column_mask_valid,

    // tag counts and read pointer
    input logic                        strobe_s1,
    input logic                        accept_s1,
    input logic [       PIX_TAG_W-1:0] tag_s1,
    input logic [PIX_CORE_COUNT_W-1:0] triggered_sum,
    input logic [   PIX_TAG_PTR_W-1:0] read_ptr_q,
    input logic [   PIX_TAG_PTR_W-1:0] open_q,
    input logic [PIX_CORE_COUNT_W-1:0] remaining,
    input logic                        move,

    // grants and queue
    input logic                               decide,
    input logic           [      REGIONS-1:0] region_req,
    input logic           [      REGIONS-1:0] grant,
    input logic           [      REGIONS-1:0] grant_q,
    input logic                               push,
    input logic           [QUEUE_LEVEL_W-1:0] level_q,
    input pix_core_head_t                     push_head
);

  localparam logic [QUEUE_LEVEL_W-1:0] QUEUE_FULL = QUEUE_LEVEL_W'(QUEUE_DEPTH);
  localparam logic [PIX_TAG_PTR_W-1:0] WINDOW_FULL = PIX_TAG_PTR_W'(PIX_TAGS);
  localparam int unsigned INDEX_W = $clog2(REGIONS);
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);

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

  // ==========================================================================
  // Output timing
  // ==========================================================================
  logic [2:0] strobe_pipe_q;
  logic [1:0] mask_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_pipe_q <= '0;
      mask_pipe_q   <= '0;
    end else begin
      strobe_pipe_q <= {strobe_pipe_q[1:0], column_core_strobe};
      mask_pipe_q   <= {mask_pipe_q[0], column_core_mask_read};
    end
  end

  ast_count_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      core_column_count_valid == strobe_pipe_q[2])
  else $error("count valid out of step with the strobe");

  ast_mask_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      core_column_mask_valid == mask_pipe_q[1])
  else $error("mask read valid out of step with its command");

  // ==========================================================================
  // Read window
  // ==========================================================================
  logic [PIX_TAG_PTR_W-1:0] window;
  logic [PIX_TAG_PTR_W-1:0] fill_offset;
  logic                     fill;

  assign window      = open_q - read_ptr_q;
  assign fill        = strobe_s1 && accept_s1;
  assign fill_offset = PIX_TAG_PTR_W'(tag_s1 - read_ptr_q[PIX_TAG_W-1:0]);

  ast_window :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) window <= WINDOW_FULL)
  else
    $error("read pointer %0d outside the open pointer %0d", $sampled(read_ptr_q), $sampled(open_q));

  ast_fill_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fill |-> fill_offset >= window)
  else $error("count of tag %0d written while it is readable", $sampled(tag_s1));

  // ==========================================================================
  // Requests against counts
  // ==========================================================================
  // A region with a triggered slot of the read tag requests until its grant
  // has been taken, so the requests not in flight match the grants left.
  logic [REGIONS-1:0] pending;

  assign pending = region_req & ~grant_q;

  ast_work_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      window != '0 && remaining != '0 |-> pending != '0)
  else $error("grants left for tag %0d but no request", $sampled(read_ptr_q));

  ast_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      window != '0 && remaining == '0 |-> pending == '0)
  else $error("request for tag %0d past its count", $sampled(read_ptr_q));

  ast_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(grant_q))
  else $error("two grants in flight");

  ast_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (grant_q & ~region_req) == '0)
  else $error("request dropped before its grant");

  // ==========================================================================
  // Grants of a tag
  // ==========================================================================
  // Grants of one tag come in ascending region order, as many as the count
  // of the tag, with the last bit on the last.
  logic [        PIX_TAGS-1:0][PIX_CORE_COUNT_W-1:0] expect_q;
  logic [PIX_CORE_COUNT_W-1:0]                       given_q;
  logic                                              run_q;
  logic [         INDEX_W-1:0]                       index_q;
  logic [         INDEX_W-1:0]                       index;
  logic [       PIX_TAG_W-1:0]                       read_tag;

  assign read_tag = read_ptr_q[PIX_TAG_W-1:0];

  always_comb begin
    index = '0;
    for (int k = 0; k < REGIONS; k++) begin
      if (grant[k]) begin
        index = INDEX_W'(k);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      given_q <= '0;
      run_q   <= 1'b0;
    end else if (move) begin
      given_q <= '0;
      run_q   <= 1'b0;
    end else if (decide) begin
      given_q <= given_q + PIX_CORE_COUNT_W'(1);
      run_q   <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      index_q <= index;
    end
    if (fill) begin
      expect_q[tag_s1] <= triggered_sum;
    end
  end

  ast_grant_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      decide && run_q |-> index > index_q)
  else $error("region %0d granted after region %0d", $sampled(index), $sampled(index_q));

  ast_grant_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      decide |-> given_q < expect_q[read_tag] &&
      (remaining == PIX_CORE_COUNT_W'(1)) == (given_q + PIX_CORE_COUNT_W'(1) == expect_q[read_tag]))
  else $error("grant %0d of tag %0d past its count", $sampled(given_q), $sampled(read_tag));

  ast_tag_complete :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      move |-> given_q == expect_q[read_tag])
  else $error("tag %0d left after %0d grants", $sampled(read_tag), $sampled(given_q));

  // ==========================================================================
  // Skid queue
  // ==========================================================================
  ast_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      push |-> level_q < QUEUE_FULL || column_core_pop)
  else $error("push into a full queue");

  ast_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      column_core_pop |-> core_column_head.valid)
  else $error("pop of an empty queue");

  ast_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      core_column_head.valid && !column_core_pop |=> core_column_head.valid && $stable(
      core_column_head
  ))
  else $error("queue head changed before its pop");

  // A reference copy of the queue gives every pop the record of its push.
  pix_core_head_t [QUEUE_DEPTH-1:0] model_q;
  logic           [QUEUE_PTR_W-1:0] model_write_q;
  logic           [QUEUE_PTR_W-1:0] model_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_write_q <= '0;
      model_read_q  <= '0;
    end else begin
      if (push) begin
        model_write_q <= model_write_q + QUEUE_PTR_W'(1);
      end
      if (column_core_pop) begin
        model_read_q <= model_read_q + QUEUE_PTR_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      model_q[model_write_q] <= push_head;
    end
  end

  ast_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      column_core_pop |-> core_column_head == model_q[model_read_q])
  else $error("queue head differs from the pushed record");

endmodule

bind vmt_pix_core vmt_pix_core_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_core_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .column_core_strobe     (column_core_bcast.strobe.strobe),
    .column_core_mask_read  (column_core_bcast.mask.read),
    .core_column_count_valid(core_column_count.valid),
    .core_column_head       (core_column_head),
    .column_core_pop        (column_core_pop),
    .core_column_mask_valid (core_column_mask.valid),
    .strobe_s1              (strobe_s1),
    .accept_s1              (accept_s1),
    .tag_s1                 (tag_s1),
    .triggered_sum          (triggered_sum),
    .read_ptr_q             (read_ptr_q),
    .open_q                 (open_q),
    .remaining              (remaining),
    .move                   (move),
    .decide                 (decide),
    .region_req             (region_req),
    .grant                  (grant),
    .grant_q                (grant_q),
    .push                   (push),
    .level_q                (level_q),
    .push_head              ({1'b1, push_entry})
);
