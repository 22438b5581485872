// ============================================================================
// vmt_cal_frame.sv
// Frame builder, frame queue and frame port
// ============================================================================

module vmt_cal_frame
  import vmt_cal_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic [CAL_TS_W-1:0] stamp,

    // crossing headers
    input logic      align_xing_valid,
    // The spy recording request is not part of the frame.
    /* verilator lint_off UNUSEDSIGNAL */
    input cal_xing_t align_xing,
    /* verilator lint_on UNUSEDSIGNAL */

    // results, each held until its next pulse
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

    // frame port
    output logic                  frm_valid,
    output logic                  frm_first,
    output logic [CAL_BEAT_W-1:0] frm_data,

    output logic      frame_done_valid,
    output cal_done_t frame_done
);

  localparam int unsigned HEADER_DEPTH = 4;
  localparam int unsigned CORE_DEPTH = 4;
  localparam int unsigned RESULT_DEPTH = 2;
  localparam int unsigned EG_PAD_W = CAL_SLOT_W - 2 - 2 * CAL_EG_POS_W - CAL_EG_ET_W;
  localparam int unsigned JET_PAD_W = CAL_SLOT_W - 1 - 2 * CAL_JET_POS_W - CAL_JET_ET_W;
  localparam int unsigned HEAD_PAD_W = CAL_BEAT_W - CAL_ID_W - 1 - CAL_NUM_FLAGS - 2 * CAL_COUNT_W;
  localparam logic [CAL_COUNT_W-1:0] COUNT_TOP = CAL_COUNT_W'(CAL_TOP);
  localparam logic [CAL_BEAT_IDX_W-1:0] TAIL_BEATS = CAL_BEAT_IDX_W'(CAL_BEATS - 1);
  localparam logic [CAL_BEAT_IDX_W-1:0] TAIL_LAST = CAL_BEAT_IDX_W'(1);

  // ==========================================================================
  // Records
  // ==========================================================================
  typedef struct packed {
    logic [CAL_TS_W-1:0] release_ts;
    logic [CAL_ID_W-1:0] id;
    logic                bank;
    logic                sync;
    logic                resync;
    logic                injected;
    logic                lane_off;
  } header_t;

  typedef struct packed {
    logic                    valid;
    logic                    iso;
    logic [CAL_EG_POS_W-1:0] phi;
    logic [CAL_EG_POS_W-1:0] eta;
    logic [CAL_EG_ET_W-1:0]  et;
  } eg_slot_t;

  typedef struct packed {
    logic                     valid;
    logic [CAL_JET_POS_W-1:0] phi;
    logic [CAL_JET_POS_W-1:0] eta;
    logic [CAL_JET_ET_W-1:0]  et;
  } jet_slot_t;

  typedef struct packed {
    logic [CAL_COUNT_W-1:0] count;
    logic                   sat;
    eg_slot_t [CAL_TOP-1:0] slots;
  } eg_result_t;

  typedef struct packed {
    logic [CAL_COUNT_W-1:0]  count;
    logic                    sat;
    jet_slot_t [CAL_TOP-1:0] slots;
  } jet_result_t;

  // queue payload, beat 0 fields in frame order at the bottom
  typedef struct packed {
    jet_slot_t [CAL_TOP-1:0]  jet_slots;
    eg_slot_t [CAL_TOP-1:0]   eg_slots;
    logic [CAL_SUM_W-1:0]     ey;
    logic [CAL_SUM_W-1:0]     ex;
    logic [CAL_SUM_W-1:0]     ht;
    logic [CAL_SUM_W-1:0]     et;
    logic [CAL_COUNT_W-1:0]   jet_count;
    logic [CAL_COUNT_W-1:0]   eg_count;
    logic [CAL_NUM_FLAGS-1:0] flags;
    logic                     bank;
    logic [CAL_ID_W-1:0]      id;
  } payload_t;

  localparam int unsigned HEADER_W = $bits(header_t);
  localparam int unsigned EG_RESULT_W = $bits(eg_result_t);
  localparam int unsigned JET_RESULT_W = $bits(jet_result_t);
  localparam int unsigned SUMS_W = $bits(cal_sums_t);
  localparam int unsigned PAYLOAD_W = $bits(payload_t);
  localparam int unsigned LEVEL_W = $clog2(CAL_QUEUE_DEPTH + 1);
  localparam int unsigned HEADER_LEVEL_W = $clog2(HEADER_DEPTH + 1);
  localparam int unsigned CORE_LEVEL_W = $clog2(CORE_DEPTH + 1);
  localparam int unsigned RESULT_LEVEL_W = $clog2(RESULT_DEPTH + 1);

  function automatic logic [CAL_SLOT_W-1:0] eg_word(eg_slot_t slot);
    return {slot.valid, EG_PAD_W'(0), slot.iso, slot.phi, slot.eta, slot.et};
  endfunction

  function automatic logic [CAL_SLOT_W-1:0] jet_word(jet_slot_t slot);
    return {slot.valid, JET_PAD_W'(0), slot.phi, slot.eta, slot.et};
  endfunction

  // ==========================================================================
  // Header FIFO
  // ==========================================================================
  header_t                      header_in;
  header_t                      header_head;
  logic                         header_empty;
  logic                         assemble;

  // Fill state is watched by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         header_full;
  logic    [HEADER_LEVEL_W-1:0] header_level;
  logic                         core_full;
  logic    [  CORE_LEVEL_W-1:0] core_level;
  logic                         eg_full;
  logic    [RESULT_LEVEL_W-1:0] eg_level;
  logic                         jet_full;
  logic    [RESULT_LEVEL_W-1:0] jet_level;
  logic                         sums_full;
  logic    [RESULT_LEVEL_W-1:0] sums_level;
  logic                         queue_fetch;
  logic    [       LEVEL_W-1:0] queue_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign header_in = '{
          release_ts: align_xing.release_ts,
          id: align_xing.id,
          bank: align_xing.bank,
          sync: align_xing.sync,
          resync: align_xing.resync,
          injected: align_xing.injected,
          lane_off: align_xing.lane_off
      };

  vmt_cal_frame_fifo #(
      .WIDTH(HEADER_W),
      .DEPTH(HEADER_DEPTH)
  ) u_header_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (align_xing_valid),
      .push_data(header_in),
      .pop      (assemble),
      .head     (header_head),
      .empty    (header_empty),
      .full     (header_full),
      .count    (header_level)
  );

  // ==========================================================================
  // Result FIFOs
  // ==========================================================================
  // The core saturation bit comes ahead of the other results, by more than a
  // crossing in the worst case, so its FIFO is the deepest.
  eg_result_t  eg_in;
  eg_result_t  eg_head;
  jet_result_t jet_in;
  jet_result_t jet_head;
  cal_sums_t   sums_head;
  logic        core_head;
  logic        core_empty;
  logic        eg_empty;
  logic        jet_empty;
  logic        sums_empty;

  always_comb begin
    eg_in.count = eg_count;
    eg_in.sat   = 1'b0;
    for (int k = 0; k < CAL_TOP; k++) begin
      eg_in.slots[k] = '{
          valid: eg_top[k].valid,
          iso: eg_top[k].iso,
          phi: eg_top[k].phi,
          eta: eg_top[k].eta,
          et: eg_top[k].et
      };
      eg_in.sat = eg_in.sat || (eg_top[k].valid && eg_top[k].sat_any);
    end
  end

  always_comb begin
    jet_in.count = jet_count;
    jet_in.sat   = 1'b0;
    for (int k = 0; k < CAL_TOP; k++) begin
      jet_in.slots[k] = '{
          valid: jet_top[k].valid,
          phi: jet_top[k].phi,
          eta: jet_top[k].eta,
          et: jet_top[k].et
      };
      jet_in.sat = jet_in.sat || (jet_top[k].valid && jet_top[k].sat);
    end
  end

  vmt_cal_frame_fifo #(
      .WIDTH(1),
      .DEPTH(CORE_DEPTH)
  ) u_core_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (grid_core_valid),
      .push_data(grid_core_sat),
      .pop      (assemble),
      .head     (core_head),
      .empty    (core_empty),
      .full     (core_full),
      .count    (core_level)
  );

  vmt_cal_frame_fifo #(
      .WIDTH(EG_RESULT_W),
      .DEPTH(RESULT_DEPTH)
  ) u_eg_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (eg_valid),
      .push_data(eg_in),
      .pop      (assemble),
      .head     (eg_head),
      .empty    (eg_empty),
      .full     (eg_full),
      .count    (eg_level)
  );

  vmt_cal_frame_fifo #(
      .WIDTH(JET_RESULT_W),
      .DEPTH(RESULT_DEPTH)
  ) u_jet_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (jet_valid),
      .push_data(jet_in),
      .pop      (assemble),
      .head     (jet_head),
      .empty    (jet_empty),
      .full     (jet_full),
      .count    (jet_level)
  );

  vmt_cal_frame_fifo #(
      .WIDTH(SUMS_W),
      .DEPTH(RESULT_DEPTH)
  ) u_sums_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (sums_valid),
      .push_data(sums),
      .pop      (assemble),
      .head     (sums_head),
      .empty    (sums_empty),
      .full     (sums_full),
      .count    (sums_level)
  );

  // ==========================================================================
  // Assembly
  // ==========================================================================
  // A SYNC crossing keeps its header flags and loses every result.
  payload_t                     payload;
  payload_t                     payload_q;
  logic     [     CAL_TS_W-1:0] release_q;
  logic                         write_q;
  logic     [CAL_NUM_FLAGS-1:0] flags;
  logic                         keep;

  assign assemble = !header_empty && !core_empty && !eg_empty && !jet_empty && !sums_empty;
  assign keep = !header_head.sync;

  always_comb begin
    flags                     = '0;
    flags[CAL_FLAG_SYNC]      = header_head.sync;
    flags[CAL_FLAG_SATURATED] = keep && (core_head || eg_head.sat || jet_head.sat);
    flags[CAL_FLAG_EG_LOST]   = keep && (eg_head.count > COUNT_TOP);
    flags[CAL_FLAG_JET_LOST]  = keep && (jet_head.count > COUNT_TOP);
    flags[CAL_FLAG_SUM_OVF]   = keep && sums_head.ovf;
    flags[CAL_FLAG_INJECTED]  = header_head.injected;
    flags[CAL_FLAG_LANE_OFF]  = header_head.lane_off;
    flags[CAL_FLAG_RESYNC]    = header_head.resync;
  end

  always_comb begin
    payload       = '0;
    payload.id    = header_head.id;
    payload.bank  = header_head.bank;
    payload.flags = flags;
    if (keep) begin
      payload.eg_count  = eg_head.count;
      payload.jet_count = jet_head.count;
      payload.et        = sums_head.et;
      payload.ht        = sums_head.ht;
      payload.ex        = sums_head.ex;
      payload.ey        = sums_head.ey;
      payload.eg_slots  = eg_head.slots;
      payload.jet_slots = jet_head.slots;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= assemble;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_q <= '0;
      release_q <= '0;
    end else if (assemble) begin
      payload_q <= payload;
      release_q <= header_head.release_ts;
    end
  end

  // ==========================================================================
  // Frame queue
  // ==========================================================================
  payload_t                head_payload;
  logic                    head_start;
  // The head state is watched by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    head_valid;
  logic     [CAL_TS_W-1:0] head_release;
  /* verilator lint_on UNUSEDSIGNAL */

  vmt_cal_frame_queue #(
      .PAYLOAD_W(PAYLOAD_W)
  ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .stamp        (stamp),
      .write        (write_q),
      .write_release(release_q),
      .write_payload(payload_q),
      .head_valid   (head_valid),
      .head_release (head_release),
      .head_payload (head_payload),
      .head_start   (head_start),
      .fetch        (queue_fetch),
      .level        (queue_level)
  );

  // ==========================================================================
  // Frame port
  // ==========================================================================
  // Beat 0 is loaded in the cycle before the release stamp, so every beat
  // leaves from a flop.
  cal_frame_t                                      head_frame;
  logic       [     CAL_BEATS-2:0][CAL_BEAT_W-1:0] tail_q;
  logic       [CAL_BEAT_IDX_W-1:0]                 tail_left_q;
  logic                                            last_beat_q;
  cal_done_t                                       done_info_q;

  assign head_frame[0] = {
    HEAD_PAD_W'(0),
    head_payload.jet_count,
    head_payload.eg_count,
    head_payload.flags,
    head_payload.bank,
    head_payload.id
  };
  assign head_frame[1] = {head_payload.ey, head_payload.ex, head_payload.ht, head_payload.et};
  assign head_frame[2] = {eg_word(head_payload.eg_slots[1]), eg_word(head_payload.eg_slots[0])};
  assign head_frame[3] = {eg_word(head_payload.eg_slots[3]), eg_word(head_payload.eg_slots[2])};
  assign head_frame[4] = {jet_word(head_payload.jet_slots[1]), jet_word(head_payload.jet_slots[0])};
  assign head_frame[5] = {jet_word(head_payload.jet_slots[3]), jet_word(head_payload.jet_slots[2])};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_valid   <= 1'b0;
      frm_first   <= 1'b0;
      tail_left_q <= '0;
      last_beat_q <= 1'b0;
    end else begin
      frm_valid   <= head_start || (tail_left_q != '0);
      frm_first   <= head_start;
      tail_left_q <= head_start ? TAIL_BEATS : (tail_left_q != '0) ? tail_left_q - 1'b1 : '0;
      last_beat_q <= !head_start && (tail_left_q == TAIL_LAST);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_data <= '0;
      tail_q   <= '0;
    end else if (head_start) begin
      frm_data <= head_frame[0];
      tail_q   <= head_frame[CAL_BEATS-1:1];
    end else if (tail_left_q != '0) begin
      frm_data <= tail_q[0];
      tail_q   <= {CAL_BEAT_W'(0), tail_q[CAL_BEATS-2:1]};
    end
  end

  // ==========================================================================
  // Frame done
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_info_q <= '0;
    end else if (head_start) begin
      done_info_q <= '{flags: head_payload.flags, bank: head_payload.bank};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_done_valid <= 1'b0;
    end else begin
      frame_done_valid <= last_beat_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_done <= '0;
    end else if (last_beat_q) begin
      frame_done <= done_info_q;
    end
  end

endmodule
