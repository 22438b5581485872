// ============================================================================
// vmt_top.sv
// Level-0 muon trigger processor, one detector half
// ============================================================================

module vmt_top
  import vmt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // section lanes
    input logic       [NUM_LANES-1:0] sec_valid,
    input lane_word_t [NUM_LANES-1:0] sec_data,

    // request lanes
    output logic      [NUM_REQ_LANES-1:0] req_valid,
    input  logic      [NUM_REQ_LANES-1:0] req_ready,
    output req_word_t [NUM_REQ_LANES-1:0] req_data,

    // reply lanes
    input logic        [NUM_REQ_LANES-1:0] rep_valid,
    input reply_word_t [NUM_REQ_LANES-1:0] rep_data,

    // decision
    output logic      dec_valid,
    output dec_word_t dec_data,

    output logic irq
);

  // ==========================================================================
  // Reset and time base
  // ==========================================================================
  logic            rst_sync_n;
  logic [TS_W-1:0] now;

  vmt_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      now <= '0;
    end else begin
      now <= now + TS_W'(1);
    end
  end

  // ==========================================================================
  // Interconnect
  // ==========================================================================
  cfg_bank_t     [                  1:0] regs_all_cfg_bank;
  logic                                  regs_all_active_bank;
  logic                                  regs_all_active_lut_bank;
  logic                                  regs_align_enable;
  logic                                  regs_all_half;
  tbl_wr_t                               regs_all_tbl_wr;
  pt_wr_t                                regs_pool_pt_wr;
  logic                                  regs_spy_freeze;
  logic          [        NUM_FLAGS-1:0] regs_spy_freeze_mask;
  spy_req_t                              regs_spy_req;
  spy_resp_t                             spy_regs_resp;
  logic                                  spy_regs_frozen;
  logic                                  spy_regs_busy;

  logic                                  align_all_xing_valid;
  xing_t                                 align_all_xing;
  logic          [           HITS_W-1:0] align_all_hits;
  logic                                  align_regs_commit_ok;
  align_status_t                         align_regs_status;
  logic                                  align_regs_ev_lost;
  logic                                  align_regs_ev_recovery;
  logic                                  align_spy_inj_req;
  logic          [             ID_W-1:0] align_spy_inj_id;
  logic          [           HITS_W-1:0] spy_align_inj_hits;

  logic                                  ident_disp_valid;
  cand_list_t                            ident_disp_list;

  logic                                  disp_gath_wr_valid;
  logic          [$clog2(NUM_SLOTS)-1:0] disp_gath_wr_slot;
  slot_cand_t                            disp_gath_wr_cand;
  logic          [        NUM_SLOTS-1:0] gath_disp_free;
  logic                                  disp_dec_count_valid;
  count_word_t                           disp_dec_count;
  logic                                  disp_regs_idle;

  logic                                  gath_pool_valid;
  eng_cand_t                             gath_pool_cand;
  logic                                  pool_gath_ready;
  logic          [          NUM_IDS-1:0] gath_dec_mismatch;
  logic          [    NUM_REQ_LANES-1:0] gath_all_late;
  logic          [          NUM_IDS-1:0] gath_dec_waiting;

  logic                                  pool_dec_valid;
  result_t                               pool_dec_result;

  logic          [          NUM_IDS-1:0] dec_all_open;
  logic                                  dec_disp_close_valid;
  logic          [             ID_W-1:0] dec_disp_close_id;
  logic                                  dec_all_abort_valid;
  logic          [             ID_W-1:0] dec_all_abort_id;
  logic          [                  1:0] dec_regs_bank_busy;
  logic          [                  1:0] dec_regs_lut_busy;
  logic                                  dec_spy_row_valid;
  logic                                  dec_spy_row_record;
  out_row_t                              dec_spy_row;

  // ==========================================================================
  // Alignment and sync supervisor
  // ==========================================================================
  vmt_align u_align (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .now                       (now),
      .sec_valid                 (sec_valid),
      .sec_data                  (sec_data),
      .regs_align_cfg_bank       (regs_all_cfg_bank),
      .regs_align_active_bank    (regs_all_active_bank),
      .regs_align_active_lut_bank(regs_all_active_lut_bank),
      .regs_align_enable         (regs_align_enable),
      .dec_align_open            (dec_all_open),
      .align_all_xing_valid      (align_all_xing_valid),
      .align_all_xing            (align_all_xing),
      .align_all_hits            (align_all_hits),
      .align_spy_inj_req         (align_spy_inj_req),
      .align_spy_inj_id          (align_spy_inj_id),
      .spy_align_inj_hits        (spy_align_inj_hits),
      .align_regs_commit_ok      (align_regs_commit_ok),
      .align_regs_status         (align_regs_status),
      .align_regs_ev_lost        (align_regs_ev_lost),
      .align_regs_ev_recovery    (align_regs_ev_recovery)
  );

  // ==========================================================================
  // Identification array
  // ==========================================================================
  vmt_ident u_ident (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .align_ident_valid  (align_all_xing_valid),
      .align_ident_xing   (align_all_xing),
      .align_ident_hits   (align_all_hits),
      .regs_ident_cfg_bank(regs_all_cfg_bank),
      .regs_ident_tbl_wr  (regs_all_tbl_wr),
      .ident_disp_valid   (ident_disp_valid),
      .ident_disp_list    (ident_disp_list)
  );

  // ==========================================================================
  // Candidate dispatcher
  // ==========================================================================
  vmt_dispatch u_dispatch (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .ident_disp_valid    (ident_disp_valid),
      .ident_disp_list     (ident_disp_list),
      .regs_disp_tbl_wr    (regs_all_tbl_wr),
      .regs_disp_half      (regs_all_half),
      .dec_disp_open       (dec_all_open),
      .dec_disp_close_valid(dec_disp_close_valid),
      .dec_disp_close_id   (dec_disp_close_id),
      .dec_disp_abort_valid(dec_all_abort_valid),
      .dec_disp_abort_id   (dec_all_abort_id),
      .gath_disp_free      (gath_disp_free),
      .disp_gath_wr_valid  (disp_gath_wr_valid),
      .disp_gath_wr_slot   (disp_gath_wr_slot),
      .disp_gath_wr_cand   (disp_gath_wr_cand),
      .req_valid           (req_valid),
      .req_ready           (req_ready),
      .req_data            (req_data),
      .disp_dec_count_valid(disp_dec_count_valid),
      .disp_dec_count      (disp_dec_count),
      .disp_regs_idle      (disp_regs_idle)
  );

  // ==========================================================================
  // Pad-map gatherer
  // ==========================================================================
  vmt_gather u_gather (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .regs_gath_half      (regs_all_half),
      .disp_gath_wr_valid  (disp_gath_wr_valid),
      .disp_gath_wr_slot   (disp_gath_wr_slot),
      .disp_gath_wr_cand   (disp_gath_wr_cand),
      .gath_disp_free      (gath_disp_free),
      .rep_valid           (rep_valid),
      .rep_data            (rep_data),
      .dec_gath_open       (dec_all_open),
      .dec_gath_abort_valid(dec_all_abort_valid),
      .dec_gath_abort_id   (dec_all_abort_id),
      .gath_pool_valid     (gath_pool_valid),
      .gath_pool_cand      (gath_pool_cand),
      .pool_gath_ready     (pool_gath_ready),
      .gath_dec_mismatch   (gath_dec_mismatch),
      .gath_all_late       (gath_all_late),
      .gath_dec_waiting    (gath_dec_waiting)
  );

  // ==========================================================================
  // Tracking pool
  // ==========================================================================
  vmt_track_pool u_track_pool (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .regs_pool_cfg_bank  (regs_all_cfg_bank),
      .regs_pool_pt_wr     (regs_pool_pt_wr),
      .gath_pool_valid     (gath_pool_valid),
      .gath_pool_cand      (gath_pool_cand),
      .pool_gath_ready     (pool_gath_ready),
      .dec_pool_abort_valid(dec_all_abort_valid),
      .dec_pool_abort_id   (dec_all_abort_id),
      .pool_dec_valid      (pool_dec_valid),
      .pool_dec_result     (pool_dec_result)
  );

  // ==========================================================================
  // Decision builder
  // ==========================================================================
  vmt_decision u_decision (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .now                 (now),
      .regs_dec_cfg_bank   (regs_all_cfg_bank),
      .align_dec_valid     (align_all_xing_valid),
      .align_dec_xing      (align_all_xing),
      .disp_dec_count_valid(disp_dec_count_valid),
      .disp_dec_count      (disp_dec_count),
      .pool_dec_valid      (pool_dec_valid),
      .pool_dec_result     (pool_dec_result),
      .gath_dec_mismatch   (gath_dec_mismatch),
      .gath_dec_late       (gath_all_late),
      .gath_dec_waiting    (gath_dec_waiting),
      .dec_valid           (dec_valid),
      .dec_data            (dec_data),
      .dec_all_open        (dec_all_open),
      .dec_disp_close_valid(dec_disp_close_valid),
      .dec_disp_close_id   (dec_disp_close_id),
      .dec_all_abort_valid (dec_all_abort_valid),
      .dec_all_abort_id    (dec_all_abort_id),
      .dec_regs_bank_busy  (dec_regs_bank_busy),
      .dec_regs_lut_busy   (dec_regs_lut_busy),
      .dec_spy_row_valid   (dec_spy_row_valid),
      .dec_spy_row_record  (dec_spy_row_record),
      .dec_spy_row         (dec_spy_row)
  );

  // ==========================================================================
  // Register file
  // ==========================================================================
  vmt_regs u_regs (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .psel                    (psel),
      .penable                 (penable),
      .pwrite                  (pwrite),
      .paddr                   (paddr),
      .pwdata                  (pwdata),
      .pstrb                   (pstrb),
      .pprot                   (pprot),
      .prdata                  (prdata),
      .pready                  (pready),
      .pslverr                 (pslverr),
      .regs_all_cfg_bank       (regs_all_cfg_bank),
      .regs_all_active_bank    (regs_all_active_bank),
      .regs_all_active_lut_bank(regs_all_active_lut_bank),
      .regs_align_enable       (regs_align_enable),
      .regs_all_half           (regs_all_half),
      .regs_all_tbl_wr         (regs_all_tbl_wr),
      .regs_pool_pt_wr         (regs_pool_pt_wr),
      .regs_spy_freeze         (regs_spy_freeze),
      .regs_spy_freeze_mask    (regs_spy_freeze_mask),
      .regs_spy_req            (regs_spy_req),
      .spy_regs_resp           (spy_regs_resp),
      .spy_regs_frozen         (spy_regs_frozen),
      .spy_regs_busy           (spy_regs_busy),
      .align_regs_commit_ok    (align_regs_commit_ok),
      .align_regs_status       (align_regs_status),
      .align_regs_ev_lost      (align_regs_ev_lost),
      .align_regs_ev_recovery  (align_regs_ev_recovery),
      .disp_regs_idle          (disp_regs_idle),
      .gath_regs_ev_late       (gath_all_late),
      .dec_regs_bank_busy      (dec_regs_bank_busy),
      .dec_regs_lut_busy       (dec_regs_lut_busy),
      .dec_regs_valid          (dec_valid),
      .dec_regs_word           (dec_data),
      .irq                     (irq)
  );

  // ==========================================================================
  // Spy and pattern injection
  // ==========================================================================
  vmt_spy u_spy (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .regs_spy_cfg_bank   (regs_all_cfg_bank),
      .regs_spy_active_bank(regs_all_active_bank),
      .regs_spy_freeze     (regs_spy_freeze),
      .regs_spy_freeze_mask(regs_spy_freeze_mask),
      .regs_spy_req        (regs_spy_req),
      .spy_regs_resp       (spy_regs_resp),
      .spy_regs_frozen     (spy_regs_frozen),
      .spy_regs_busy       (spy_regs_busy),
      .align_spy_valid     (align_all_xing_valid),
      .align_spy_xing      (align_all_xing),
      .align_spy_hits      (align_all_hits),
      .align_spy_inj_req   (align_spy_inj_req),
      .align_spy_inj_id    (align_spy_inj_id),
      .spy_align_inj_hits  (spy_align_inj_hits),
      .dec_spy_row_valid   (dec_spy_row_valid),
      .dec_spy_row_record  (dec_spy_row_record),
      .dec_spy_row         (dec_spy_row)
  );

endmodule
