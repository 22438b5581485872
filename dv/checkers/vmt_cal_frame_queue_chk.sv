// ============================================================================
// vmt_cal_frame_queue_chk.sv
// Release time and order assertions of the frame queue
// ============================================================================

module vmt_cal_frame_queue_chk
  import vmt_cal_pkg::*;
#(
    parameter  int unsigned PAYLOAD_W = 256,
    parameter  int unsigned DEPTH     = CAL_QUEUE_DEPTH,
    parameter  int unsigned TS_W      = CAL_TS_W,
    localparam int unsigned SEQ_W     = $clog2(DEPTH) + 1,
    localparam int unsigned COUNT_W   = SEQ_W + 1,
    localparam int unsigned LEAD_W    = TS_W + 1
) (
    input logic clk,
    // The assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic [     TS_W-1:0] stamp,
    input logic                 write,
    input logic [     TS_W-1:0] write_release,
    input logic [PAYLOAD_W-1:0] write_payload,
    input logic                 head_start,
    input logic [PAYLOAD_W-1:0] head_payload
);

  localparam int unsigned SEQ_DEPTH = 1 << SEQ_W;
  localparam logic [LEAD_W-1:0] LEAD_MIN = LEAD_W'(4);
  localparam logic [LEAD_W-1:0] LEAD_STEP = LEAD_W'(CAL_FRAME_GAP - 1);
  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(DEPTH);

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
  // Reference queue
  // ==========================================================================
  // A frame is due in the cycle before its release stamp, the cycle in which
  // the queue must raise head_start for it.
  logic [SEQ_DEPTH-1:0][     TS_W-1:0] release_mem;
  logic [SEQ_DEPTH-1:0][PAYLOAD_W-1:0] payload_mem;
  logic [    SEQ_W-1:0]                write_seq_q;
  logic [    SEQ_W-1:0]                start_seq_q;
  logic [  COUNT_W-1:0]                pending_q;
  logic [     TS_W-1:0]                stamp_next;
  logic [     TS_W-1:0]                due_release;
  logic                                due;

  assign stamp_next  = stamp + TS_W'(1);
  assign due_release = release_mem[start_seq_q];
  assign due         = (pending_q != '0) && (due_release == stamp_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_seq_q <= '0;
      start_seq_q <= '0;
      pending_q   <= '0;
    end else begin
      if (write) begin
        release_mem[write_seq_q] <= write_release;
        payload_mem[write_seq_q] <= write_payload;
        write_seq_q              <= write_seq_q + 1'b1;
      end
      if (head_start) begin
        start_seq_q <= start_seq_q + 1'b1;
      end
      pending_q <= pending_q + COUNT_W'(write) - COUNT_W'(head_start);
    end
  end

  // ==========================================================================
  // Writer
  // ==========================================================================
  // The lead of a write is the distance from the stamp to its release, taken
  // at the stamp width so that it wraps. lead_floor_q is the smallest lead
  // that keeps the release six cycles past the last one written.
  logic [  TS_W-1:0] distance;
  logic [LEAD_W-1:0] lead;
  logic [LEAD_W-1:0] lead_floor_q;

  assign distance = write_release - stamp;
  assign lead     = LEAD_W'(distance);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_floor_q <= '0;
    end else if (write) begin
      lead_floor_q <= lead + LEAD_STEP;
    end else if (lead_floor_q != '0) begin
      lead_floor_q <= lead_floor_q - LEAD_W'(1);
    end
  end

  ast_write_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) write |=> !write)
  else $error("frame queue written in two cycles running");

  ast_write_lead :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) write |-> lead >= LEAD_MIN)
  else $error("frame queued %0d cycles before its release", $sampled(lead));

  ast_write_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) write |-> lead >= lead_floor_q)
  else $error("release %0d less than six cycles after the last one", $sampled(write_release));

  ast_write_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      write |-> pending_q < COUNT_FULL)
  else $error("frame queued with %0d frames held", $sampled(pending_q));

  // ==========================================================================
  // Release
  // ==========================================================================
  ast_start_due :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) due |-> head_start)
  else $error("frame of release %0d not started", $sampled(due_release));

  ast_start_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) head_start |-> due)
  else $error("frame started at stamp %0d outside its release", $sampled(stamp));

  ast_start_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      head_start |-> head_payload == payload_mem[start_seq_q])
  else $error("frame %0d started out of write order", $sampled(start_seq_q));

  ast_pending_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pending_q != '0 |-> due_release != stamp)
  else $error("release %0d of a held frame passed", $sampled(due_release));

endmodule
