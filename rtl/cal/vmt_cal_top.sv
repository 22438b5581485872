// ============================================================================
// vmt_cal_top.sv
// Calorimeter clustering and jet trigger, one region
// ============================================================================

module vmt_cal_top
  import vmt_cal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic [CAL_APB_ADDR_W-1:0] paddr,
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic [CAL_APB_DATA_W-1:0] pwdata,
    input  logic [CAL_APB_STRB_W-1:0] pstrb,
    input  logic [               2:0] pprot,
    output logic [CAL_APB_DATA_W-1:0] prdata,
    output logic                      pready,
    output logic                      pslverr,

    // tower lanes
    input logic           [CAL_LANES-1:0] lane_valid,
    input cal_lane_word_t [CAL_LANES-1:0] lane_data,

    // frame
    output logic                  frm_valid,
    output logic                  frm_first,
    output logic [CAL_BEAT_W-1:0] frm_data,

    output logic irq
);

  localparam int unsigned EG_POS_W = 2 * CAL_EG_POS_W;
  localparam int unsigned JET_POS_W = 2 * CAL_JET_POS_W;
  localparam int unsigned EG_DATA_W = 2;  // sat_any, iso
  localparam int unsigned JET_DATA_W = 1;  // sat

  // ==========================================================================
  // Reset and time base
  // ==========================================================================
  logic                rst_sync_n;
  logic [CAL_TS_W-1:0] stamp_q;

  vmt_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      stamp_q <= '0;
    end else begin
      stamp_q <= stamp_q + CAL_TS_W'(1);
    end
  end

  // ==========================================================================
  // Interconnect
  // ==========================================================================
  cal_cfg_t          [                   1:0]                   regs_all_cfg;
  logic                                                         regs_all_active_bank;
  logic                                                         regs_align_commit_ready;
  logic                                                         regs_align_enable;
  logic              [         CAL_LANES-1:0]                   regs_all_lane_en;
  logic              [        CAL_TOWERS-1:0]                   regs_grid_tower_mask;
  logic                                                         regs_spy_freeze;
  logic              [     CAL_NUM_FLAGS-1:0]                   regs_spy_freeze_mask;
  cal_spy_req_t                                                 regs_spy_req;
  cal_spy_resp_t                                                spy_regs_resp;
  logic                                                         spy_regs_frozen;

  logic                                                         align_all_xing_valid;
  cal_xing_t                                                    align_all_xing;
  cal_lane_word_t    [         CAL_LANES-1:0]                   align_all_lanes;
  cal_align_status_t                                            align_regs_status;
  cal_align_event_t                                             align_regs_event;
  logic                                                         align_spy_fetch_valid;
  logic              [      CAL_IN_ROW_W-1:0]                   align_spy_fetch_row;
  cal_lane_word_t    [         CAL_LANES-1:0]                   spy_grid_lanes;

  cal_step_t                                                    grid_find_step;
  cal_window_t                                                  grid_find_window;
  logic                                                         grid_sums_colsum_valid;
  logic                                                         grid_sums_colsum_bank;
  logic              [     CAL_CORE_SIZE-1:0][CAL_COLSUM_W-1:0] grid_sums_colsum;
  logic                                                         grid_frame_core_sat;

  cal_step_t                                                    eg_sort_step;
  cal_eg_t           [    CAL_EG_ANCHORS-1:0]                   eg_sort_cand;
  cal_step_t                                                    jet_all_step;
  cal_jet_t          [CAL_JETS_PER_PHASE-1:0]                   jet_all_cand;

  logic              [    CAL_EG_ANCHORS-1:0]                   eg_sort_valid;
  logic              [    CAL_EG_ANCHORS-1:0][ CAL_EG_ET_W-1:0] eg_sort_key;
  logic              [    CAL_EG_ANCHORS-1:0][    EG_POS_W-1:0] eg_sort_pos;
  logic              [    CAL_EG_ANCHORS-1:0][   EG_DATA_W-1:0] eg_sort_data;
  logic              [CAL_JETS_PER_PHASE-1:0]                   jet_sort_valid;
  logic              [CAL_JETS_PER_PHASE-1:0][CAL_JET_ET_W-1:0] jet_sort_key;
  logic              [CAL_JETS_PER_PHASE-1:0][   JET_POS_W-1:0] jet_sort_pos;
  logic              [CAL_JETS_PER_PHASE-1:0][  JET_DATA_W-1:0] jet_sort_data;

  logic                                                         eg_frame_valid;
  logic              [           CAL_TOP-1:0]                   eg_frame_slot_valid;
  logic              [           CAL_TOP-1:0][ CAL_EG_ET_W-1:0] eg_frame_key;
  logic              [           CAL_TOP-1:0][    EG_POS_W-1:0] eg_frame_pos;
  logic              [           CAL_TOP-1:0][   EG_DATA_W-1:0] eg_frame_data;
  logic              [       CAL_COUNT_W-1:0]                   eg_frame_count;
  cal_eg_t           [           CAL_TOP-1:0]                   eg_frame_top;
  logic                                                         jet_frame_valid;
  logic              [           CAL_TOP-1:0]                   jet_frame_slot_valid;
  logic              [           CAL_TOP-1:0][CAL_JET_ET_W-1:0] jet_frame_key;
  logic              [           CAL_TOP-1:0][   JET_POS_W-1:0] jet_frame_pos;
  logic              [           CAL_TOP-1:0][  JET_DATA_W-1:0] jet_frame_data;
  logic              [       CAL_COUNT_W-1:0]                   jet_frame_count;
  cal_jet_t          [           CAL_TOP-1:0]                   jet_frame_top;

  logic                                                         sums_frame_valid;
  cal_sums_t                                                    sums_frame_sums;

  logic                                                         frame_all_done_valid;
  cal_done_t                                                    frame_all_done;

  // ==========================================================================
  // Alignment
  // ==========================================================================
  vmt_cal_align u_align (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .lane_valid             (lane_valid),
      .lane_data              (lane_data),
      .stamp                  (stamp_q),
      .regs_align_enable      (regs_align_enable),
      .regs_align_lane_en     (regs_all_lane_en),
      .regs_align_cfg         (regs_all_cfg),
      .regs_align_active_bank (regs_all_active_bank),
      .regs_align_commit_ready(regs_align_commit_ready),
      .align_xing_valid       (align_all_xing_valid),
      .align_xing             (align_all_xing),
      .align_lanes            (align_all_lanes),
      .align_spy_fetch_valid  (align_spy_fetch_valid),
      .align_spy_fetch_row    (align_spy_fetch_row),
      .align_regs_status      (align_regs_status),
      .align_regs_event       (align_regs_event)
  );

  // ==========================================================================
  // Tower grid
  // ==========================================================================
  vmt_cal_grid u_grid (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .align_grid_valid    (align_all_xing_valid),
      .align_grid_xing     (align_all_xing),
      .align_grid_lanes    (align_all_lanes),
      .spy_grid_lanes      (spy_grid_lanes),
      .regs_grid_lane_en   (regs_all_lane_en),
      .regs_grid_tower_mask(regs_grid_tower_mask),
      .grid_step           (grid_find_step),
      .grid_window         (grid_find_window),
      .grid_colsum_valid   (grid_sums_colsum_valid),
      .grid_colsum_bank    (grid_sums_colsum_bank),
      .grid_colsum         (grid_sums_colsum),
      .grid_core_sat       (grid_frame_core_sat)
  );

  // ==========================================================================
  // Finders
  // ==========================================================================
  vmt_cal_egamma u_egamma (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .grid_step  (grid_find_step),
      .grid_window(grid_find_window),
      .regs_cfg   (regs_all_cfg),
      .eg_step    (eg_sort_step),
      .eg_cand    (eg_sort_cand)
  );

  vmt_cal_jet u_jet (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .grid_step  (grid_find_step),
      .grid_window(grid_find_window),
      .regs_cfg   (regs_all_cfg),
      .jet_step   (jet_all_step),
      .jet_cand   (jet_all_cand)
  );

  // ==========================================================================
  // Sorters
  // ==========================================================================
  for (genvar k = 0; k < CAL_EG_ANCHORS; k++) begin : g_eg_in
    assign eg_sort_valid[k] = eg_sort_cand[k].valid;
    assign eg_sort_key[k]   = eg_sort_cand[k].et;
    assign eg_sort_pos[k]   = {eg_sort_cand[k].eta, eg_sort_cand[k].phi};
    assign eg_sort_data[k]  = {eg_sort_cand[k].sat_any, eg_sort_cand[k].iso};
  end

  for (genvar k = 0; k < CAL_JETS_PER_PHASE; k++) begin : g_jet_in
    assign jet_sort_valid[k] = jet_all_cand[k].valid;
    assign jet_sort_key[k]   = jet_all_cand[k].et;
    assign jet_sort_pos[k]   = {jet_all_cand[k].eta, jet_all_cand[k].phi};
    assign jet_sort_data[k]  = jet_all_cand[k].sat;
  end

  vmt_cal_sort #(
      .INPUTS(CAL_EG_ANCHORS),
      .KEY_W (CAL_EG_ET_W),
      .POS_W (EG_POS_W),
      .DATA_W(EG_DATA_W)
  ) u_eg_sort (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .in_step       (eg_sort_step),
      .in_valid      (eg_sort_valid),
      .in_key        (eg_sort_key),
      .in_pos        (eg_sort_pos),
      .in_data       (eg_sort_data),
      .out_valid     (eg_frame_valid),
      .out_slot_valid(eg_frame_slot_valid),
      .out_key       (eg_frame_key),
      .out_pos       (eg_frame_pos),
      .out_data      (eg_frame_data),
      .out_count     (eg_frame_count)
  );

  vmt_cal_sort #(
      .INPUTS(CAL_JETS_PER_PHASE),
      .KEY_W (CAL_JET_ET_W),
      .POS_W (JET_POS_W),
      .DATA_W(JET_DATA_W)
  ) u_jet_sort (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .in_step       (jet_all_step),
      .in_valid      (jet_sort_valid),
      .in_key        (jet_sort_key),
      .in_pos        (jet_sort_pos),
      .in_data       (jet_sort_data),
      .out_valid     (jet_frame_valid),
      .out_slot_valid(jet_frame_slot_valid),
      .out_key       (jet_frame_key),
      .out_pos       (jet_frame_pos),
      .out_data      (jet_frame_data),
      .out_count     (jet_frame_count)
  );

  for (genvar k = 0; k < CAL_TOP; k++) begin : g_top
    assign eg_frame_top[k].valid = eg_frame_slot_valid[k];
    assign eg_frame_top[k].sat_any = eg_frame_data[k][1];
    assign eg_frame_top[k].iso = eg_frame_data[k][0];
    assign eg_frame_top[k].eta = eg_frame_pos[k][EG_POS_W-1-:CAL_EG_POS_W];
    assign eg_frame_top[k].phi = eg_frame_pos[k][CAL_EG_POS_W-1:0];
    assign eg_frame_top[k].et = eg_frame_key[k];

    assign jet_frame_top[k].valid = jet_frame_slot_valid[k];
    assign jet_frame_top[k].sat = jet_frame_data[k][0];
    assign jet_frame_top[k].eta = jet_frame_pos[k][JET_POS_W-1-:CAL_JET_POS_W];
    assign jet_frame_top[k].phi = jet_frame_pos[k][CAL_JET_POS_W-1:0];
    assign jet_frame_top[k].et = jet_frame_key[k];
  end

  // ==========================================================================
  // Energy sums
  // ==========================================================================
  vmt_cal_sums u_sums (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .grid_colsum_valid(grid_sums_colsum_valid),
      .grid_colsum_bank (grid_sums_colsum_bank),
      .grid_colsum      (grid_sums_colsum),
      .jet_step         (jet_all_step),
      .jet_cand         (jet_all_cand),
      .regs_cfg         (regs_all_cfg),
      .sums_valid       (sums_frame_valid),
      .sums             (sums_frame_sums)
  );

  // ==========================================================================
  // Frame builder
  // ==========================================================================
  vmt_cal_frame u_frame (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .stamp           (stamp_q),
      .align_xing_valid(align_all_xing_valid),
      .align_xing      (align_all_xing),
      .grid_core_sat   (grid_frame_core_sat),
      .grid_core_valid (grid_sums_colsum_valid),
      .eg_valid        (eg_frame_valid),
      .eg_top          (eg_frame_top),
      .eg_count        (eg_frame_count),
      .jet_valid       (jet_frame_valid),
      .jet_top         (jet_frame_top),
      .jet_count       (jet_frame_count),
      .sums_valid      (sums_frame_valid),
      .sums            (sums_frame_sums),
      .frm_valid       (frm_valid),
      .frm_first       (frm_first),
      .frm_data        (frm_data),
      .frame_done_valid(frame_all_done_valid),
      .frame_done      (frame_all_done)
  );

  // ==========================================================================
  // Registers and spy
  // ==========================================================================
  vmt_cal_regs u_regs (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .paddr               (paddr),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .regs_cfg            (regs_all_cfg),
      .regs_active_bank    (regs_all_active_bank),
      .regs_commit_ready   (regs_align_commit_ready),
      .regs_enable         (regs_align_enable),
      .regs_lane_en        (regs_all_lane_en),
      .regs_tower_mask     (regs_grid_tower_mask),
      .align_xing_valid    (align_all_xing_valid),
      .align_xing          (align_all_xing),
      .align_status        (align_regs_status),
      .align_event         (align_regs_event),
      .frame_done_valid    (frame_all_done_valid),
      .frame_done          (frame_all_done),
      .regs_spy_freeze     (regs_spy_freeze),
      .regs_spy_freeze_mask(regs_spy_freeze_mask),
      .regs_spy_req        (regs_spy_req),
      .spy_regs_resp       (spy_regs_resp),
      .spy_regs_frozen     (spy_regs_frozen),
      .irq                 (irq)
  );

  vmt_cal_spy u_spy (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .regs_spy_cfg         (regs_all_cfg),
      .regs_spy_active_bank (regs_all_active_bank),
      .regs_spy_freeze      (regs_spy_freeze),
      .regs_spy_freeze_mask (regs_spy_freeze_mask),
      .regs_spy_req         (regs_spy_req),
      .spy_regs_resp        (spy_regs_resp),
      .spy_regs_frozen      (spy_regs_frozen),
      .align_xing_valid     (align_all_xing_valid),
      .align_xing           (align_all_xing),
      .align_lanes          (align_all_lanes),
      .align_spy_fetch_valid(align_spy_fetch_valid),
      .align_spy_fetch_row  (align_spy_fetch_row),
      .spy_grid_lanes       (spy_grid_lanes),
      .frm_valid            (frm_valid),
      .frm_first            (frm_first),
      .frm_data             (frm_data)
  );

endmodule
