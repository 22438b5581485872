// ============================================================================
// vmt_cal_frame_chk.sv
// Frame builder, queue and frame port assertions
// ============================================================================

module vmt_cal_frame_chk
  import vmt_cal_pkg::*;
#(
    parameter int unsigned HEADER_LEVEL_W = 3,
    parameter int unsigned CORE_LEVEL_W   = 3,
    parameter int unsigned RESULT_LEVEL_W = 2,
    parameter int unsigned LEVEL_W        = 7
) (
    input logic                clk,
    // The assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic                rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [CAL_TS_W-1:0] stamp,

    // Only some fields of each record are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                        align_xing_valid,
    input cal_xing_t                   align_xing,
    input logic                        grid_core_sat,
    input logic                        grid_core_valid,
    input logic                        eg_valid,
    input cal_eg_t   [    CAL_TOP-1:0] eg_top,
    input logic      [CAL_COUNT_W-1:0] eg_count,
    input logic                        jet_valid,
    input cal_jet_t  [    CAL_TOP-1:0] jet_top,
    input logic      [CAL_COUNT_W-1:0] jet_count,
    input logic                        sums_valid,
    input cal_sums_t                   sums,
    input logic                        frm_valid,
    input logic                        frm_first,
    input logic      [ CAL_BEAT_W-1:0] frm_data,
    input logic                        frame_done_valid,
    input cal_done_t                   frame_done,
    /* verilator lint_on UNUSEDSIGNAL */

    // internal state
    input logic                      assemble,
    input logic                      header_full,
    input logic [HEADER_LEVEL_W-1:0] header_level,
    input logic                      core_full,
    input logic [  CORE_LEVEL_W-1:0] core_level,
    input logic                      eg_full,
    input logic [RESULT_LEVEL_W-1:0] eg_level,
    input logic                      jet_full,
    input logic [RESULT_LEVEL_W-1:0] jet_level,
    input logic                      sums_full,
    input logic [RESULT_LEVEL_W-1:0] sums_level,
    input logic                      write_q,
    input logic [       LEVEL_W-1:0] queue_level,
    input logic                      queue_fetch,
    input logic                      head_valid,
    input logic [      CAL_TS_W-1:0] head_release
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

  // Crossings are numbered from reset and kept for 128 crossings, twice the
  // queue depth.
  localparam int unsigned SEQ_W = 7;
  localparam int unsigned SEQ_DEPTH = 1 << SEQ_W;
  localparam int unsigned LAST_BEAT = CAL_BEATS - 1;
  localparam logic [CAL_COUNT_W-1:0] COUNT_TOP = CAL_COUNT_W'(CAL_TOP);
  localparam logic [LEVEL_W-1:0] QUEUE_FULL = LEVEL_W'(CAL_QUEUE_DEPTH);

  // ==========================================================================
  // Reference records
  // ==========================================================================
  cal_xing_t [SEQ_DEPTH-1:0]                  header_mem;
  logic      [SEQ_DEPTH-1:0][   CAL_TS_W-1:0] pop_stamp_mem;
  logic      [SEQ_DEPTH-1:0]                  core_mem;
  cal_eg_t   [SEQ_DEPTH-1:0][    CAL_TOP-1:0] eg_mem;
  logic      [SEQ_DEPTH-1:0][CAL_COUNT_W-1:0] eg_count_mem;
  cal_jet_t  [SEQ_DEPTH-1:0][    CAL_TOP-1:0] jet_mem;
  logic      [SEQ_DEPTH-1:0][CAL_COUNT_W-1:0] jet_count_mem;
  cal_sums_t [SEQ_DEPTH-1:0]                  sums_mem;
  logic      [    SEQ_W-1:0]                  header_seq_q;
  logic      [    SEQ_W-1:0]                  core_seq_q;
  logic      [    SEQ_W-1:0]                  eg_seq_q;
  logic      [    SEQ_W-1:0]                  jet_seq_q;
  logic      [    SEQ_W-1:0]                  sums_seq_q;
  logic      [    SEQ_W-1:0]                  sent_seq_q;
  logic      [    SEQ_W-1:0]                  written_seq_q;
  logic      [      SEQ_W:0]                  pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_seq_q  <= '0;
      core_seq_q    <= '0;
      eg_seq_q      <= '0;
      jet_seq_q     <= '0;
      sums_seq_q    <= '0;
      sent_seq_q    <= '0;
      written_seq_q <= '0;
      pending_q     <= '0;
    end else begin
      if (align_xing_valid) begin
        header_mem[header_seq_q]    <= align_xing;
        pop_stamp_mem[header_seq_q] <= stamp;
        header_seq_q                <= header_seq_q + 1'b1;
      end
      if (grid_core_valid) begin
        core_mem[core_seq_q] <= grid_core_sat;
        core_seq_q           <= core_seq_q + 1'b1;
      end
      if (eg_valid) begin
        eg_mem[eg_seq_q]       <= eg_top;
        eg_count_mem[eg_seq_q] <= eg_count;
        eg_seq_q               <= eg_seq_q + 1'b1;
      end
      if (jet_valid) begin
        jet_mem[jet_seq_q]       <= jet_top;
        jet_count_mem[jet_seq_q] <= jet_count;
        jet_seq_q                <= jet_seq_q + 1'b1;
      end
      if (sums_valid) begin
        sums_mem[sums_seq_q] <= sums;
        sums_seq_q           <= sums_seq_q + 1'b1;
      end
      if (write_q) begin
        written_seq_q <= written_seq_q + 1'b1;
      end
      if (frm_first) begin
        sent_seq_q <= sent_seq_q + 1'b1;
      end
      pending_q <= pending_q + (SEQ_W + 1)'(align_xing_valid) - (SEQ_W + 1)'(frm_first);
    end
  end

  // ==========================================================================
  // Expected frame
  // ==========================================================================
  // Saturation bits and the spy request are not part of the frame words.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CAL_SLOT_W-1:0] eg_slot(cal_eg_t eg);
    logic [CAL_SLOT_W-1:0] word;
    word        = '0;
    word[31]    = eg.valid;
    word[18]    = eg.iso;
    word[17:14] = eg.phi;
    word[13:10] = eg.eta;
    word[9:0]   = eg.et;
    return eg.valid ? word : '0;
  endfunction

  function automatic logic [CAL_SLOT_W-1:0] jet_slot(cal_jet_t jet);
    logic [CAL_SLOT_W-1:0] word;
    word        = '0;
    word[31]    = jet.valid;
    word[20:18] = jet.phi;
    word[17:15] = jet.eta;
    word[14:0]  = jet.et;
    return jet.valid ? word : '0;
  endfunction

  logic       [        SEQ_W-1:0] frame_seq;
  /* verilator lint_off UNUSEDSIGNAL */
  cal_xing_t                      expect_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [CAL_NUM_FLAGS-1:0] expect_flags;
  cal_frame_t                     expect_frame;
  logic                           expect_sat;

  // the frame being sent, or the next one at its first beat
  assign frame_seq = frm_first ? sent_seq_q : sent_seq_q - 1'b1;
  assign expect_header = header_mem[frame_seq];

  always_comb begin
    expect_sat = core_mem[frame_seq];
    for (int k = 0; k < CAL_TOP; k++) begin
      expect_sat |= eg_mem[frame_seq][k].valid && eg_mem[frame_seq][k].sat_any;
      expect_sat |= jet_mem[frame_seq][k].valid && jet_mem[frame_seq][k].sat;
    end
    expect_flags                     = '0;
    expect_flags[CAL_FLAG_SYNC]      = expect_header.sync;
    expect_flags[CAL_FLAG_SATURATED] = expect_sat;
    expect_flags[CAL_FLAG_EG_LOST]   = eg_count_mem[frame_seq] > COUNT_TOP;
    expect_flags[CAL_FLAG_JET_LOST]  = jet_count_mem[frame_seq] > COUNT_TOP;
    expect_flags[CAL_FLAG_SUM_OVF]   = sums_mem[frame_seq].ovf;
    expect_frame                     = '0;
    expect_frame[0][23:16]           = eg_count_mem[frame_seq];
    expect_frame[0][31:24]           = jet_count_mem[frame_seq];
    expect_frame[1][15:0]            = sums_mem[frame_seq].et;
    expect_frame[1][31:16]           = sums_mem[frame_seq].ht;
    expect_frame[1][47:32]           = sums_mem[frame_seq].ex;
    expect_frame[1][63:48]           = sums_mem[frame_seq].ey;
    for (int k = 0; k < CAL_TOP; k++) begin
      expect_frame[2+k/2][32*(k%2)+:32] = eg_slot(eg_mem[frame_seq][k]);
      expect_frame[4+k/2][32*(k%2)+:32] = jet_slot(jet_mem[frame_seq][k]);
    end
    if (expect_header.sync) begin
      expect_flags = '0;
      expect_flags[CAL_FLAG_SYNC] = 1'b1;
      expect_frame = '0;
    end
    expect_flags[CAL_FLAG_INJECTED] = expect_header.injected;
    expect_flags[CAL_FLAG_LANE_OFF] = expect_header.lane_off;
    expect_flags[CAL_FLAG_RESYNC]   = expect_header.resync;
    expect_frame[0][6:0]            = expect_header.id;
    expect_frame[0][7]              = expect_header.bank;
    expect_frame[0][15:8]           = expect_flags;
  end

  // ==========================================================================
  // Beat tracking
  // ==========================================================================
  int unsigned                     beat;
  int unsigned                     last_beat_q;
  logic                            last_valid_q;
  logic        [CAL_NUM_FLAGS-1:0] sent_flags_q;
  logic                            sent_bank_q;

  assign beat = frm_first ? 0 : last_beat_q + 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_beat_q  <= 0;
      sent_flags_q <= '0;
      sent_bank_q  <= 1'b0;
    end else begin
      if (frm_first) begin
        sent_flags_q <= frm_data[15:8];
        sent_bank_q  <= frm_data[7];
      end
      last_valid_q <= frm_valid;
      if (frm_valid) begin
        last_beat_q <= beat;
      end
    end
  end

  // ==========================================================================
  // Pop to queue write
  // ==========================================================================
  logic [CAL_TS_W-1:0] write_depth;
  logic [CAL_TS_W-1:0] depth_q;
  logic                depth_seen_q;

  assign write_depth = stamp - pop_stamp_mem[written_seq_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth_q      <= '0;
      depth_seen_q <= 1'b0;
    end else if (write_q && !depth_seen_q) begin
      depth_q      <= write_depth;
      depth_seen_q <= 1'b1;
    end
  end

  // ==========================================================================
  // FIFOs and queue
  // ==========================================================================
  ast_header_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) align_xing_valid && header_full |-> assemble)
  else $error("header FIFO overflow");

  ast_core_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) grid_core_valid && core_full |-> assemble)
  else $error("core saturation FIFO overflow");

  ast_eg_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) eg_valid && eg_full |-> assemble)
  else $error("e/gamma result FIFO overflow");

  ast_jet_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) jet_valid && jet_full |-> assemble)
  else $error("jet result FIFO overflow");

  ast_sums_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sums_valid && sums_full |-> assemble)
  else $error("sums FIFO overflow");

  // A result never comes ahead of the header of its crossing.
  ast_results_behind_header :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      32'(core_level) <= 32'(header_level) && 32'(eg_level) <= 32'(header_level) &&
          32'(jet_level) <= 32'(header_level) && 32'(sums_level) <= 32'(header_level))
  else $error("result pulse without a crossing");

  ast_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) write_q |-> queue_level != QUEUE_FULL)
  else $error("frame queue overflow");

  ast_queue_port :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(write_q && queue_fetch))
  else $error("queue write and head read in one cycle");

  // The results of every crossing are queued the same number of cycles
  // after its pop.
  ast_depth_fixed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      write_q |-> write_depth <= CAL_TS_W'(CAL_DEPTH_MAX) &&
          (!depth_seen_q || write_depth == depth_q))
  else $error("crossing queued %0d cycles after its pop", $sampled(write_depth));

  ast_head_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      head_valid |-> (head_release - stamp) != '0 &&
          (head_release - stamp) <= CAL_TS_W'(CAL_LAT_MAX))
  else
    $error("queue head release %0d passed at stamp %0d", $sampled(head_release), $sampled(stamp));

  // ==========================================================================
  // Release
  // ==========================================================================
  ast_release_due :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pending_q != '0 && stamp == header_mem[sent_seq_q].release_ts |-> frm_first)
  else $error("frame of id %0d missed its release", $sampled(header_mem[sent_seq_q].id));

  ast_release_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frm_first |-> pending_q != '0 && stamp == header_mem[sent_seq_q].release_ts)
  else $error("frame started at stamp %0d outside its release", $sampled(stamp));

  ast_release_not_passed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pending_q != '0 |-> (header_mem[sent_seq_q].release_ts - stamp) <= CAL_TS_W'(CAL_LAT_MAX))
  else $error("release of id %0d passed", $sampled(header_mem[sent_seq_q].id));

  ast_results_in :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) frm_first |-> written_seq_q != sent_seq_q)
  else $error("frame started before it was queued");

  // ==========================================================================
  // Frame shape
  // ==========================================================================
  ast_beat_continues :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frm_valid && !frm_first |-> last_valid_q && last_beat_q < LAST_BEAT)
  else $error("beat without a first beat");

  ast_frame_whole :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      last_valid_q && last_beat_q < LAST_BEAT |-> frm_valid && !frm_first)
  else $error("frame cut short after beat %0d", $sampled(last_beat_q));

  ast_first_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) frm_first |-> frm_valid)
  else $error("first beat without valid");

  ast_done_timing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_done_valid == (last_valid_q && last_beat_q == LAST_BEAT))
  else $error("frame done outside the cycle after the last beat");

  // ==========================================================================
  // Frame contents
  // ==========================================================================
  ast_beat_data :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) frm_valid |-> frm_data == expect_frame[beat])
  else $error("beat %0d is %h", $sampled(beat), $sampled(frm_data));

  ast_done_record :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_done_valid |-> frame_done.flags == sent_flags_q && frame_done.bank == sent_bank_q)
  else $error("frame done record differs from its frame");

endmodule
