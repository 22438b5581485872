// ============================================================================
// vmt_decision_queue.sv
// Release queue of open crossings
// ============================================================================

module vmt_decision_queue #(
    parameter  int unsigned DEPTH   = 64,
    parameter  int unsigned SLOT_W  = 7,
    parameter  int unsigned TIME_W  = 12,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // push at the tail
    input logic              push_valid,
    input logic [SLOT_W-1:0] push_slot,
    input logic [TIME_W-1:0] push_time,

    // head and pop
    input  logic              pop,
    input  logic [TIME_W-1:0] now,
    output logic              head_valid,
    output logic [SLOT_W-1:0] head_slot,
    output logic [TIME_W-1:0] head_time,
    output logic              head_due,

    output logic               full,
    output logic [LEVEL_W-1:0] level
);

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [TIME_W-1:0] time_key;
  } entry_t;

  if (DEPTH != (1 << PTR_W)) begin : g_depth_check
    $error("vmt_decision_queue: DEPTH must be a power of two");
  end

  entry_t [DEPTH-1:0] entries;
  logic   [PTR_W-1:0] write_ptr;
  logic   [PTR_W-1:0] read_ptr;
  logic               push_take;
  logic               pop_take;

  assign head_valid = (level != '0);
  assign full       = (level == LEVEL_W'(DEPTH));
  assign push_take  = push_valid && !full;
  assign pop_take   = pop && head_valid;
  assign head_slot  = entries[read_ptr].slot;
  assign head_time  = entries[read_ptr].time_key;

  // ==========================================================================
  // Storage
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (push_take) begin
      entries[write_ptr] <= '{slot: push_slot, time_key: push_time};
    end
  end

  // ==========================================================================
  // Pointers
  // ==========================================================================
  logic [PTR_W-1:0] read_ptr_after;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
    end else if (push_take) begin
      write_ptr <= write_ptr + PTR_W'(1);
    end
  end

  assign read_ptr_after = read_ptr + PTR_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr <= '0;
    end else if (pop_take) begin
      read_ptr <= read_ptr_after;
    end
  end

  // ==========================================================================
  // Head due
  // ==========================================================================
  // head_due is set in every cycle in which the head time equals now. It is
  // worked out a cycle ahead for the head that follows this cycle's pop and
  // push. Every entry is compared with now + 1 in parallel, so only one bit
  // per entry goes through the head multiplexers.
  logic [TIME_W-1:0] now_next;
  logic [ DEPTH-1:0] entry_due;
  logic              due_same;
  logic              due_after;
  logic              due_push;
  logic              due_next;

  assign now_next = now + TIME_W'(1);

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_due
    assign entry_due[entry] = (entries[entry].time_key == now_next);
  end

  assign due_same  = (level != '0) && entry_due[read_ptr];
  assign due_after = (level > LEVEL_W'(1)) && entry_due[read_ptr_after];
  assign due_push  = push_take && (push_time == now_next);

  always_comb begin
    if (pop_take) begin
      due_next = (level > LEVEL_W'(1)) ? due_after : due_push;
    end else begin
      due_next = (level != '0) ? due_same : due_push;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_due <= 1'b0;
    end else begin
      head_due <= due_next;
    end
  end

  // ==========================================================================
  // Level
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level <= '0;
    end else if (push_take != pop_take) begin
      level <= push_take ? level + LEVEL_W'(1) : level - LEVEL_W'(1);
    end
  end

endmodule
