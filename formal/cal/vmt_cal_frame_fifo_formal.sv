// ============================================================================
// vmt_cal_frame_fifo_formal.sv
// Order and count proof of the frame FIFO
// ============================================================================

module vmt_cal_frame_fifo_formal #(
    parameter  int unsigned WIDTH   = 4,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned SUM_W   = COUNT_W + 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic             track
);

  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(DEPTH);
  localparam logic [SUM_W-1:0] SUM_DEPTH = SUM_W'(DEPTH);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic [  WIDTH-1:0] head;
  logic               empty;
  logic               full;
  logic [COUNT_W-1:0] count;

  vmt_cal_frame_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .head     (head),
      .empty    (empty),
      .full     (full),
      .count    (count)
  );

  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;

  assign write_ptr = u_fifo.write_ptr_q;
  assign read_ptr  = u_fifo.read_ptr_q;

  function automatic logic [PTR_W-1:0] ring(logic [SUM_W-1:0] position);
    return PTR_W'((position >= SUM_DEPTH) ? position - SUM_DEPTH : position);
  endfunction

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The proof needs one reset cycle at the start, which only an initial value
  // can give.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // The frame builder pushes into a full FIFO only in a cycle that pops it.
  always_comb begin
    assume (rst_n == started);
    assume (!push || !full || pop);
    assume (!pop || !empty);
  end

  // ==========================================================================
  // Tracked word
  // ==========================================================================
  // The track input is free, so every pushed word can be the tracked one.
  // The checks below then give each pop the word of its own push number,
  // which rules out a lost, duplicated or reordered word.
  logic               tracked_q;
  logic [  WIDTH-1:0] tracked_data_q;
  logic [COUNT_W-1:0] ahead_q;
  logic [COUNT_W-1:0] level_q;
  logic               tracked_pop;
  logic               tracked_push;
  logic [  WIDTH-1:0] tracked_slot;

  assign tracked_pop  = pop && tracked_q && ahead_q == '0;
  assign tracked_push = push && track && (!tracked_q || tracked_pop);
  assign tracked_slot = u_fifo.mem[ring(SUM_W'(read_ptr)+SUM_W'(ahead_q))];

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
  // Count and flags
  // ==========================================================================
  ast_count :
  assert property (@(posedge clk) !rst_n || count == level_q);

  ast_count_bound :
  assert property (@(posedge clk) !rst_n || count <= COUNT_FULL);

  ast_empty :
  assert property (@(posedge clk) !rst_n || empty == (count == '0));

  ast_full :
  assert property (@(posedge clk) !rst_n || full == (count == COUNT_FULL));

  // ==========================================================================
  // Order and data
  // ==========================================================================
  ast_tracked_held :
  assert property (@(posedge clk) !rst_n || !tracked_q || ahead_q < count);

  ast_tracked_head :
  assert property (@(posedge clk) !rst_n || !tracked_q || ahead_q != '0 || head == tracked_data_q);

  // ==========================================================================
  // Storage
  // ==========================================================================
  // These hold the pointers and the stored word to the model, so that the
  // proof closes by induction.
  ast_pointer_range :
  assert property (@(posedge clk) !rst_n ||
      (SUM_W'(read_ptr) < SUM_DEPTH && SUM_W'(write_ptr) < SUM_DEPTH));

  ast_pointers :
  assert property (@(posedge clk) !rst_n || write_ptr == ring(SUM_W'(read_ptr) + SUM_W'(count)));

  ast_tracked_stored :
  assert property (@(posedge clk) !rst_n || !tracked_q || tracked_slot == tracked_data_q);

  // ==========================================================================
  // Reachability
  // ==========================================================================
  cov_full :
  cover property (@(posedge clk) rst_n && full);

  cov_push_full :
  cover property (@(posedge clk) rst_n && push && pop && full);

  cov_tracked_pop :
  cover property (@(posedge clk) rst_n && tracked_pop);

  cov_tracked_pop_full :
  cover property (@(posedge clk) rst_n && tracked_pop && full);

endmodule
