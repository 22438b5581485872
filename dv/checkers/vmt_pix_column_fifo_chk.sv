// ============================================================================
// vmt_pix_column_fifo_chk.sv
// Credit, order and count assertions of the column FIFO
// ============================================================================

module vmt_pix_column_fifo_chk
  import vmt_pix_pkg::*;
#(
    parameter  int unsigned DEPTH   = PIX_FIFO_DEPTH,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    // The assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic                      credit,
    input logic                      take,
    input pix_record_t               take_record,
    input pix_half_t   [        1:0] head,
    input logic        [        1:0] pop,
    input logic        [LEVEL_W-1:0] level,

    // internal state
    input logic        [LEVEL_W-1:0] credit_q,
    input logic                      push_q,
    input pix_record_t               push_record_q,
    input pix_record_t               mem          [DEPTH],
    input logic        [  PTR_W-1:0] write_ptr_q,
    input logic        [  PTR_W-1:0] read_ptr_q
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

  localparam int unsigned SUM_W = LEVEL_W + 1;
  localparam logic [SUM_W-1:0] SUM_DEPTH = SUM_W'(DEPTH);

  // ==========================================================================
  // Tracked record
  // ==========================================================================
  // The next record taken is tracked as soon as the last one has left.
  // ahead_q counts the records in front of it, in flight or stored.
  logic                      tracked_q;
  logic                      tracked_flight_q;
  pix_record_t               tracked_record_q;
  logic        [LEVEL_W-1:0] ahead_q;
  logic        [LEVEL_W-1:0] level_q;
  logic                      tracked_pop;
  logic                      tracked_take;
  logic        [LEVEL_W-1:0] ahead_take;
  pix_record_t               tracked_slot;

  assign tracked_pop  = tracked_q && !tracked_flight_q && SUM_W'(ahead_q) < SUM_W'(pop);
  assign tracked_take = take && (!tracked_q || tracked_pop);
  assign ahead_take   = level_q + LEVEL_W'(push_q) - LEVEL_W'(pop);
  assign tracked_slot = mem[PTR_W'(read_ptr_q+PTR_W'(ahead_q))];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q          <= '0;
      tracked_q        <= 1'b0;
      tracked_flight_q <= 1'b0;
      ahead_q          <= '0;
    end else begin
      level_q          <= level_q + LEVEL_W'(push_q) - LEVEL_W'(pop);
      tracked_flight_q <= tracked_take;
      if (tracked_take) begin
        tracked_q <= 1'b1;
        ahead_q   <= ahead_take;
      end else if (tracked_pop) begin
        tracked_q <= 1'b0;
      end else if (tracked_q) begin
        ahead_q <= ahead_q - LEVEL_W'(pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tracked_take) begin
      tracked_record_q <= take_record;
    end
  end

  // ==========================================================================
  // Credit loop
  // ==========================================================================
  ast_take_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) take |-> credit)
  else $error("record taken without credit");

  ast_credit_sum :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      SUM_W'(credit_q) + SUM_W'(push_q) + SUM_W'(level) == SUM_DEPTH)
  else
    $error(
        "credits %0d, in flight %0d, level %0d",
        $sampled(
            credit_q
        ),
        $sampled(
            push_q
        ),
        $sampled(
            level
        )
    );

  ast_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      push_q |-> SUM_W'(level) - SUM_W'(pop) < SUM_DEPTH)
  else $error("write into a full column FIFO");

  ast_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pop != 2'd3 && SUM_W'(pop) <= SUM_W'(level))
  else $error("pop of %0d with %0d stored", $sampled(pop), $sampled(level));

  // ==========================================================================
  // Level and heads
  // ==========================================================================
  ast_level :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) level == level_q)
  else $error("level %0d after %0d records in", $sampled(level), $sampled(level_q));

  ast_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) SUM_W'(level) <= SUM_DEPTH)
  else $error("level %0d past the depth", $sampled(level));

  ast_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      head[0].valid == (level != '0) && head[1].valid == (SUM_W'(level) >= SUM_W'(2)))
  else $error("head valid bits differ from level %0d", $sampled(level));

  ast_pointers :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      write_ptr_q == PTR_W'(read_ptr_q + PTR_W'(level)))
  else $error("write pointer %0d, read pointer %0d", $sampled(write_ptr_q), $sampled(read_ptr_q));

  // ==========================================================================
  // Order and data
  // ==========================================================================
  ast_tracked_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tracked_flight_q |-> push_q && push_record_q == tracked_record_q)
  else $error("tracked record not in the write stage");

  ast_tracked_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tracked_q && !tracked_flight_q |-> ahead_q < level)
  else $error("tracked record lost with %0d ahead", $sampled(ahead_q));

  ast_tracked_stored :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tracked_q && !tracked_flight_q |-> tracked_slot == tracked_record_q)
  else $error("tracked record overwritten");

  ast_tracked_head :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tracked_q && !tracked_flight_q && ahead_q == '0 |-> head[0].record == tracked_record_q)
  else $error("head %h where %h was taken", $sampled(head[0].record), $sampled(tracked_record_q));

  ast_tracked_next :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tracked_q && !tracked_flight_q && ahead_q == LEVEL_W'(1) |-> head[1].record == tracked_record_q)
  else
    $error(
        "second head %h where %h was taken", $sampled(head[1].record), $sampled(tracked_record_q)
    );

endmodule

bind vmt_pix_column_fifo vmt_pix_column_fifo_chk #(
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .credit       (credit),
    .take         (take),
    .take_record  (take_record),
    .head         (head),
    .pop          (pop),
    .level        (level),
    .credit_q     (credit_q),
    .push_q       (push_q),
    .push_record_q(push_record_q),
    .mem          (mem),
    .write_ptr_q  (write_ptr_q),
    .read_ptr_q   (read_ptr_q)
);
