// ============================================================================
// vmt_pix_column_fifo_formal.sv
// Credit loop and order proof of the column FIFO
// ============================================================================

module vmt_pix_column_fifo_formal
  import vmt_pix_pkg::*;
#(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1),
    localparam int unsigned SUM_W   = LEVEL_W + 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              take,
    input pix_record_t       take_record,
    input logic        [1:0] pop,
    input logic              track
);

  localparam logic [SUM_W-1:0] SUM_DEPTH = SUM_W'(DEPTH);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic                    credit;
  pix_half_t [        1:0] head;
  logic      [LEVEL_W-1:0] level;

  vmt_pix_column_fifo #(
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .credit     (credit),
      .take       (take),
      .take_record(take_record),
      .head       (head),
      .pop        (pop),
      .level      (level)
  );

  logic        [LEVEL_W-1:0] credit_q;
  logic                      push_q;
  pix_record_t               push_record_q;
  logic        [  PTR_W-1:0] write_ptr;
  logic        [  PTR_W-1:0] read_ptr;

  assign credit_q      = u_fifo.credit_q;
  assign push_q        = u_fifo.push_q;
  assign push_record_q = u_fifo.push_record_q;
  assign write_ptr     = u_fifo.write_ptr_q;
  assign read_ptr      = u_fifo.read_ptr_q;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The proof needs one reset cycle at the start, which only an initial value
  // can give.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // The merge takes a record only with credit, and the builder pops no more
  // than the heads hold. Neither waits for the other.
  always_comb begin
    assume (rst_n == started);
    assume (!take || credit);
    assume (pop != 2'd3);
    assume (SUM_W'(pop) <= SUM_W'(level));
  end

  // ==========================================================================
  // Tracked record
  // ==========================================================================
  // The track input is free, so every record taken can be the tracked one.
  // The checks below then give it exactly its place in the pops, which rules
  // out a lost, duplicated or reordered record.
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
  assign tracked_take = take && track && (!tracked_q || tracked_pop);
  assign ahead_take   = level_q + LEVEL_W'(push_q) - LEVEL_W'(pop);
  assign tracked_slot = u_fifo.mem[PTR_W'(read_ptr+PTR_W'(ahead_q))];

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
  ast_credit_sum :
  assert property (@(posedge clk) !rst_n ||
      SUM_W'(credit_q) + SUM_W'(push_q) + SUM_W'(level) == SUM_DEPTH);

  ast_overflow :
  assert property (@(posedge clk) !rst_n || !push_q || SUM_W'(level) - SUM_W'(pop) < SUM_DEPTH);

  // ==========================================================================
  // Level and heads
  // ==========================================================================
  ast_level :
  assert property (@(posedge clk) !rst_n || level == level_q);

  ast_level_bound :
  assert property (@(posedge clk) !rst_n || SUM_W'(level) <= SUM_DEPTH);

  ast_head_valid :
  assert property (@(posedge clk) !rst_n ||
      (head[0].valid == (level != '0) && head[1].valid == (SUM_W'(level) >= SUM_W'(2))));

  ast_pointers :
  assert property (@(posedge clk) !rst_n || write_ptr == PTR_W'(read_ptr + PTR_W'(level)));

  // ==========================================================================
  // Order and data
  // ==========================================================================
  ast_tracked_flight :
  assert property (@(posedge clk) !rst_n || !tracked_flight_q ||
      (push_q && push_record_q == tracked_record_q));

  ast_tracked_held :
  assert property (@(posedge clk) !rst_n || !tracked_q || tracked_flight_q || ahead_q < level);

  ast_tracked_stored :
  assert property (@(posedge clk) !rst_n || !tracked_q || tracked_flight_q ||
      tracked_slot == tracked_record_q);

  ast_tracked_head :
  assert property (@(posedge clk) !rst_n || !tracked_q || tracked_flight_q || ahead_q != '0 ||
      head[0].record == tracked_record_q);

  ast_tracked_next :
  assert property (@(posedge clk) !rst_n || !tracked_q || tracked_flight_q ||
      ahead_q != LEVEL_W'(1) || head[1].record == tracked_record_q);

  // ==========================================================================
  // Reachability
  // ==========================================================================
  cov_full :
  cover property (@(posedge clk) rst_n && level == LEVEL_W'(DEPTH));

  cov_no_credit_pop_two :
  cover property (@(posedge clk) rst_n && !credit && pop == 2'd2);

  cov_tracked_second :
  cover property (@(posedge clk) rst_n && tracked_pop && ahead_q == LEVEL_W'(1));

  cov_tracked_full :
  cover property (@(posedge clk) rst_n && tracked_pop && level == LEVEL_W'(DEPTH));

endmodule
