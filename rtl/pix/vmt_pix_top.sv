// ============================================================================
// vmt_pix_top.sv
// Pixel readout hit buffering and trigger matching
// ============================================================================

module vmt_pix_top
  import vmt_pix_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // APB4
    input  logic [PIX_APB_ADDR_W-1:0] paddr,
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic [PIX_APB_DATA_W-1:0] pwdata,
    input  logic [PIX_APB_STRB_W-1:0] pstrb,
    input  logic [               2:0] pprot,
    output logic [PIX_APB_DATA_W-1:0] prdata,
    output logic                      pready,
    output logic                      pslverr,
    // front end
    input  logic                      bx_strobe,
    input  logic [    PIX_PIXELS-1:0] pix_hit,
    input  logic                      trig,
    input  logic                      bcr,
    input  logic                      ecr,
    // event stream
    output logic                      out_valid,
    input  logic                      out_ready,
    output logic [     PIX_OUT_W-1:0] out_data,
    output logic                      out_last,
    output logic                      irq
);

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic rst_sync_n;

  vmt_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // ==========================================================================
  // Interconnect
  // ==========================================================================
  pix_config_t                                                    regs_bx_config;
  pix_mask_cmd_t                                                  regs_bx_mask;
  logic                                                           bx_regs_inj_taken;
  logic                                                           bx_regs_strobe_err;
  logic              [PIX_LOST_COUNT_W-1:0]                       bx_regs_hits_lost;
  logic                                                           bx_regs_busy;

  logic                                                           bx_column_capture;
  pix_bcast_t                                                     bx_column_bcast;
  pix_bx_trig_t                                                   bx_trigger_req;
  pix_trig_grant_t                                                trigger_bx_grant;

  logic              [   PIX_TAG_PTR_W-1:0]                       trigger_column_open;
  pix_event_t                                                     trigger_builder_event;
  logic                                                           builder_trigger_release;
  logic                                                           trigger_regs_received;
  logic                                                           trigger_regs_refused;
  logic              [   PIX_TAG_PTR_W-1:0]                       trigger_regs_held;

  pix_column_count_t [     PIX_COLUMNS-1:0]                       column_count;
  logic              [     PIX_COLUMNS-1:0]                       column_bx_busy;
  pix_half_t         [     PIX_COLUMNS-1:0][                 1:0] column_builder_head;
  logic              [     PIX_COLUMNS-1:0][                 1:0] builder_column_pop;
  logic              [     PIX_COLUMNS-1:0][PIX_FIFO_LEVEL_W-1:0] column_regs_level;
  pix_mask_rd_t      [     PIX_COLUMNS-1:0]                       column_regs_mask;
  logic                                                           builder_regs_event_sent;

  // ==========================================================================
  // Control
  // ==========================================================================
  vmt_pix_regs u_regs (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .paddr                  (paddr),
      .psel                   (psel),
      .penable                (penable),
      .pwrite                 (pwrite),
      .pwdata                 (pwdata),
      .pstrb                  (pstrb),
      .pprot                  (pprot),
      .prdata                 (prdata),
      .pready                 (pready),
      .pslverr                (pslverr),
      .regs_bx_config         (regs_bx_config),
      .regs_bx_mask           (regs_bx_mask),
      .bx_regs_inj_taken      (bx_regs_inj_taken),
      .bx_regs_strobe_err     (bx_regs_strobe_err),
      .bx_regs_hits_lost      (bx_regs_hits_lost),
      .bx_regs_busy           (bx_regs_busy),
      .trigger_regs_received  (trigger_regs_received),
      .trigger_regs_refused   (trigger_regs_refused),
      .trigger_regs_held      (trigger_regs_held),
      .builder_regs_event_sent(builder_regs_event_sent),
      .column_regs_level      (column_regs_level),
      .column_regs_mask       (column_regs_mask),
      .irq                    (irq)
  );

  // ==========================================================================
  // Crossing timing
  // ==========================================================================
  vmt_pix_bx u_bx (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .bx_strobe         (bx_strobe),
      .trig              (trig),
      .bcr               (bcr),
      .ecr               (ecr),
      .regs_bx_config    (regs_bx_config),
      .regs_bx_mask      (regs_bx_mask),
      .bx_regs_inj_taken (bx_regs_inj_taken),
      .bx_column_capture (bx_column_capture),
      .bx_column_bcast   (bx_column_bcast),
      .bx_trigger_req    (bx_trigger_req),
      .trigger_bx_grant  (trigger_bx_grant),
      .column_bx_count   (column_count),
      .column_bx_busy    (column_bx_busy),
      .bx_regs_strobe_err(bx_regs_strobe_err),
      .bx_regs_hits_lost (bx_regs_hits_lost),
      .bx_regs_busy      (bx_regs_busy)
  );

  // ==========================================================================
  // Trigger matching
  // ==========================================================================
  vmt_pix_trigger u_trigger (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .bx_trigger_req         (bx_trigger_req),
      .trigger_bx_grant       (trigger_bx_grant),
      .column_trigger_count   (column_count),
      .trigger_column_open    (trigger_column_open),
      .trigger_builder_event  (trigger_builder_event),
      .builder_trigger_release(builder_trigger_release),
      .trigger_regs_received  (trigger_regs_received),
      .trigger_regs_refused   (trigger_regs_refused),
      .trigger_regs_held      (trigger_regs_held)
  );

  // ==========================================================================
  // Column readers, each with its cores and regions
  // ==========================================================================
  for (genvar column = 0; column < PIX_COLUMNS; column++) begin : g_column
    logic [PIX_ROWS-1:0][PIX_CORE_PIXEL_SIDE-1:0] column_hit;

    for (genvar row = 0; row < PIX_ROWS; row++) begin : g_row
      assign column_hit[row] =
          pix_hit[PIX_COLS*row+PIX_CORE_PIXEL_SIDE*column+:PIX_CORE_PIXEL_SIDE];
    end

    vmt_pix_column #(
        .COLUMN(column)
    ) u_column (
        .clk                (clk),
        .rst_n              (rst_sync_n),
        .pix_hit            (column_hit),
        .bx_column_capture  (bx_column_capture),
        .bx_column_bcast    (bx_column_bcast),
        .trigger_column_open(trigger_column_open),
        .column_count       (column_count[column]),
        .column_bx_busy     (column_bx_busy[column]),
        .column_builder_head(column_builder_head[column]),
        .builder_column_pop (builder_column_pop[column]),
        .column_regs_level  (column_regs_level[column]),
        .column_regs_mask   (column_regs_mask[column])
    );
  end

  // ==========================================================================
  // Event builder
  // ==========================================================================
  vmt_pix_builder u_builder (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .trigger_builder_event  (trigger_builder_event),
      .builder_trigger_release(builder_trigger_release),
      .column_builder_head    (column_builder_head),
      .builder_column_pop     (builder_column_pop),
      .out_valid              (out_valid),
      .out_ready              (out_ready),
      .out_data               (out_data),
      .out_last               (out_last),
      .builder_regs_event_sent(builder_regs_event_sent)
  );

endmodule
