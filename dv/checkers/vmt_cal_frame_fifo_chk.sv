// ============================================================================
// vmt_cal_frame_fifo_chk.sv
// Order and count assertions of the frame FIFO
// ============================================================================

module vmt_cal_frame_fifo_chk #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    // The assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic               push,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop,
    input logic [  WIDTH-1:0] head,
    input logic               empty,
    input logic               full,
    input logic [COUNT_W-1:0] count,

    // internal state
    input logic [WIDTH-1:0] mem      [DEPTH],
    input logic [PTR_W-1:0] write_ptr,
    input logic [PTR_W-1:0] read_ptr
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

  localparam int unsigned SUM_W = COUNT_W + 1;
  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(DEPTH);
  localparam logic [SUM_W-1:0] SUM_DEPTH = SUM_W'(DEPTH);

  function automatic logic [PTR_W-1:0] ring(logic [SUM_W-1:0] position);
    return PTR_W'((position >= SUM_DEPTH) ? position - SUM_DEPTH : position);
  endfunction

  // ==========================================================================
  // Tracked word
  // ==========================================================================
  // The next pushed word is tracked as soon as the last one has left.
  logic               tracked_q;
  logic [  WIDTH-1:0] tracked_data_q;
  logic [COUNT_W-1:0] ahead_q;
  logic [COUNT_W-1:0] level_q;
  logic               tracked_pop;
  logic               tracked_push;
  logic [  WIDTH-1:0] tracked_slot;

  assign tracked_pop  = pop && tracked_q && ahead_q == '0;
  assign tracked_push = push && (!tracked_q || tracked_pop);
  assign tracked_slot = mem[ring(SUM_W'(read_ptr)+SUM_W'(ahead_q))];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q   <= '0;
      tracked_q <= 1'b0;
      ahead_q   <= '0;
    end else begin
      level_q <= level_q + COUNT_W'(push) - COUNT_W'(pop);
      if (tracked_push) begin
        tracked_q <= 1'b1;
        ahead_q   <= level_q - COUNT_W'(pop);
      end else if (tracked_pop) begin
        tracked_q <= 1'b0;
      end else if (tracked_q && pop) begin
        ahead_q <= ahead_q - COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tracked_push) begin
      tracked_data_q <= push_data;
    end
  end

  // ==========================================================================
  // Use by the frame builder
  // ==========================================================================
  ast_push_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) push && full |-> pop)
  else $error("push into a full FIFO");

  ast_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop |-> !empty)
  else $error("pop of an empty FIFO");

  // ==========================================================================
  // Count and flags
  // ==========================================================================
  ast_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) count == level_q)
  else $error("count %0d after %0d words in", $sampled(count), $sampled(level_q));

  ast_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) count <= COUNT_FULL)
  else $error("count %0d past the depth", $sampled(count));

  ast_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) empty == (count == '0))
  else $error("empty flag differs from count %0d", $sampled(count));

  ast_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) full == (count == COUNT_FULL))
  else $error("full flag differs from count %0d", $sampled(count));

  // ==========================================================================
  // Order and data
  // ==========================================================================
  ast_tracked_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tracked_q |-> ahead_q < count)
  else $error("tracked word lost with %0d ahead", $sampled(ahead_q));

  ast_tracked_head :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tracked_q && ahead_q == '0 |-> head == tracked_data_q)
  else $error("head %h where %h was pushed", $sampled(head), $sampled(tracked_data_q));

  // ==========================================================================
  // Storage
  // ==========================================================================
  ast_pointer_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      SUM_W'(read_ptr) < SUM_DEPTH && SUM_W'(write_ptr) < SUM_DEPTH)
  else $error("pointer past the depth");

  ast_pointers :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) write_ptr == ring(
      SUM_W'(read_ptr) + SUM_W'(count)
  ))
  else $error("write pointer %0d, read pointer %0d", $sampled(write_ptr), $sampled(read_ptr));

  ast_tracked_stored :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tracked_q |-> tracked_slot == tracked_data_q)
  else $error("tracked word overwritten");

endmodule
