// ============================================================================
// vmt_pix_cover.sv
// Functional cover points of the pixel readout
// ============================================================================

module vmt_pix_cover
  import vmt_pix_pkg::*;
(
    input logic clk,
    // The cover points sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic                                                       psel,
    input logic                                                       penable,
    input logic                                                       pready,
    input logic                                                       pslverr,
    input logic                                                       irq,
    input logic                                                       bx_strobe,
    input logic                                                       bcr,
    input logic                                                       bx_column_capture,
    input logic                                                       bx_regs_strobe_err,
    input logic          [PIX_LOST_COUNT_W-1:0]                       bx_regs_hits_lost,
    input logic                                                       trigger_regs_refused,
    input logic          [   PIX_TAG_PTR_W-1:0]                       trigger_regs_held,
    input logic          [     PIX_COLUMNS-1:0][PIX_FIFO_LEVEL_W-1:0] column_regs_level,
    input logic                                                       out_valid,
    input logic                                                       out_ready,
    input logic                                                       out_last,
    // a few fields of each are read
    /* verilator lint_off UNUSEDSIGNAL */
    input pix_bx_trig_t                                               bx_trigger_req,
    input pix_config_t                                                regs_bx_config,
    input pix_mask_cmd_t                                              regs_bx_mask,
    input logic          [       PIX_OUT_W-1:0]                       out_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [PIX_TOT_W-1:0] TOT_MAX = PIX_TOT_W'(PIX_TOT_MAX);
  localparam logic [PIX_TAG_W-1:0] TAG_LAST = '1;
  localparam logic [PIX_TAG_PTR_W-1:0] TAGS_ALL = PIX_TAG_PTR_W'(PIX_TAGS);
  localparam logic [PIX_FIFO_LEVEL_W-1:0] FIFO_FULL = PIX_FIFO_LEVEL_W'(PIX_FIFO_DEPTH);
  localparam logic [PIX_GAP_W-1:0] GAP_NOMINAL = PIX_GAP_W'(PIX_XING_CYCLES);
  localparam logic [PIX_GAP_W-1:0] GAP_MAX = '1;

  // ==========================================================================
  // Reset gate
  // ==========================================================================
  // Reset loads a key rather than a single bit, so that no random start state
  // passes for a reset and nothing is counted before the first one.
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
  // Words taken
  // ==========================================================================
  pix_word_e      kind;
  /* verilator lint_off UNUSEDSIGNAL */
  pix_header_t    header;
  pix_hits_word_t hits;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           taken;
  logic           header_taken;
  logic           hits_taken;
  logic           trailer_taken;

  assign kind          = pix_word_e'(out_data[PIX_OUT_W-1-:2]);
  assign header        = pix_header_t'(out_data);
  assign hits          = pix_hits_word_t'(out_data);
  assign taken         = out_valid && out_ready;
  assign header_taken  = taken && kind == PIX_WORD_HEADER;
  assign hits_taken    = taken && kind == PIX_WORD_HITS;
  assign trailer_taken = taken && kind == PIX_WORD_TRAILER && out_last;

  // records of a hit word
  logic tot_max;
  logic full_map;
  logic two_columns;

  always_comb begin
    tot_max = 1'b0;
    for (int p = 0; p < PIX_REGION_PIXELS; p++) begin
      tot_max = tot_max || (hits.first.record.tot[p] == TOT_MAX) ||
          (hits.second.valid && hits.second.record.tot[p] == TOT_MAX);
    end
    full_map = (&hits.first.record.hit_map) || (hits.second.valid && (&hits.second.record.hit_map));
  end

  // a region's column reader is its region column over the core side
  localparam int unsigned READER_LSB = $clog2(PIX_CORE_SIDE);

  assign two_columns = hits.second.valid && (hits.first.record.col[PIX_COORD_W-1:READER_LSB] !=
      hits.second.record.col[PIX_COORD_W-1:READER_LSB]);

  // ==========================================================================
  // History
  // ==========================================================================
  logic                 trailer_q;
  logic                 last_tag_valid_q;
  logic [PIX_TAG_W-1:0] last_tag_q;
  logic                 started_q;
  logic [PIX_GAP_W-1:0] gap_q;
  logic [PIX_LAT_W-1:0] latency_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trailer_q        <= 1'b0;
      last_tag_valid_q <= 1'b0;
      last_tag_q       <= '0;
      started_q        <= 1'b0;
      gap_q            <= GAP_MAX;
      latency_q        <= PIX_LAT_W'(PIX_LAT_RESET);
    end else begin
      trailer_q <= trailer_taken;
      if (header_taken) begin
        last_tag_valid_q <= 1'b1;
        last_tag_q       <= header.tag;
      end
      if (bx_column_capture) begin
        started_q <= 1'b1;
        gap_q     <= PIX_GAP_W'(1);
      end else if (gap_q != GAP_MAX) begin
        gap_q <= gap_q + PIX_GAP_W'(1);
      end
      latency_q <= regs_bx_config.latency;
    end
  end

  logic fifo_full;

  always_comb begin
    fifo_full = 1'b0;
    for (int column = 0; column < PIX_COLUMNS; column++) begin
      fifo_full = fifo_full || column_regs_level[column] == FIFO_FULL;
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  c_event_empty :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      header_taken && header.count == '0);

  c_event_odd :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      hits_taken && !hits.second.valid);

  c_pair_two_columns :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) hits_taken && two_columns);

  c_tot_max :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) hits_taken && tot_max);

  c_region_full_map :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) hits_taken && full_map);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) header_taken && trailer_q);

  c_tag_wrap :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      header_taken && header.tag == '0 && last_tag_valid_q && last_tag_q == TAG_LAST);

  c_out_stall :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid && !out_ready);

  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) fifo_full);

  // ==========================================================================
  // Event flags
  // ==========================================================================
  c_flag_hit_lost :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      header_taken && header.flags[PIX_FLAG_HIT_LOST]);

  c_flag_trig_lost :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      header_taken && header.flags[PIX_FLAG_TRIG_LOST]);

  c_flag_injected :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      header_taken && header.flags[PIX_FLAG_INJECTED]);

  c_flag_strobe_err :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      header_taken && header.flags[PIX_FLAG_STROBE_ERR]);

  // ==========================================================================
  // Strobes and triggers
  // ==========================================================================
  c_strobe_early :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      bx_strobe && !bx_column_capture);

  c_strobe_late :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      bx_column_capture && started_q && gap_q > GAP_NOMINAL);

  c_strobe_err :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) bx_regs_strobe_err);

  c_bcr :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) bx_column_capture && bcr);

  c_ecr_with_trigger :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      bx_trigger_req.strobe && bx_trigger_req.ecr && bx_trigger_req.trigger);

  c_injection_trigger :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      bx_trigger_req.strobe && bx_trigger_req.ring.inj_trig);

  c_trig_refused :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) trigger_regs_refused);

  c_tags_all_held :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) trigger_regs_held == TAGS_ALL);

  c_hits_lost :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) bx_regs_hits_lost != '0);

  // ==========================================================================
  // Registers
  // ==========================================================================
  c_pslverr :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      psel && penable && pready && pslverr);

  c_latency_change :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_bx_config.latency != latency_q);

  c_mask_write_inject :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_bx_mask.write && regs_bx_mask.select == PIX_MASK_INJECT);

  c_mask_read :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) regs_bx_mask.read);

  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) irq);

endmodule

bind vmt_pix_top vmt_pix_cover u_cover (
    .clk                 (clk),
    .rst_n               (rst_sync_n),
    .psel                (psel),
    .penable             (penable),
    .pready              (pready),
    .pslverr             (pslverr),
    .irq                 (irq),
    .bx_strobe           (bx_strobe),
    .bcr                 (bcr),
    .bx_column_capture   (bx_column_capture),
    .bx_regs_strobe_err  (bx_regs_strobe_err),
    .bx_regs_hits_lost   (bx_regs_hits_lost),
    .trigger_regs_refused(trigger_regs_refused),
    .trigger_regs_held   (trigger_regs_held),
    .column_regs_level   (column_regs_level),
    .out_valid           (out_valid),
    .out_ready           (out_ready),
    .out_last            (out_last),
    .bx_trigger_req      (bx_trigger_req),
    .regs_bx_config      (regs_bx_config),
    .regs_bx_mask        (regs_bx_mask),
    .out_data            (out_data)
);
