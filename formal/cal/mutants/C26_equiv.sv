// ============================================================================
// C26_equiv.sv
// Register file against its standby_empty_q reset mutant
// ============================================================================

module C26_equiv
  import vmt_cal_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic              [CAL_APB_ADDR_W-1:0] paddr,
    input logic                                   psel,
    input logic                                   penable,
    input logic                                   pwrite,
    input logic              [CAL_APB_DATA_W-1:0] pwdata,
    input logic              [CAL_APB_STRB_W-1:0] pstrb,
    input logic              [               2:0] pprot,
    input logic                                   align_xing_valid,
    input cal_xing_t                              align_xing,
    input cal_align_status_t                      align_status,
    input cal_align_event_t                       align_event,
    input logic                                   frame_done_valid,
    input cal_done_t                              frame_done,
    input cal_spy_resp_t                          spy_regs_resp,
    input logic                                   spy_regs_frozen
);

  // ==========================================================================
  // Original and mutant
  // ==========================================================================
  logic [CAL_APB_DATA_W-1:0] prdata_orig;
  logic [CAL_APB_DATA_W-1:0] prdata_mut;
  logic pready_orig;
  logic pready_mut;
  logic pslverr_orig;
  logic pslverr_mut;
  cal_cfg_t [1:0] regs_cfg_orig;
  cal_cfg_t [1:0] regs_cfg_mut;
  logic regs_active_bank_orig;
  logic regs_active_bank_mut;
  logic regs_commit_ready_orig;
  logic regs_commit_ready_mut;
  logic regs_enable_orig;
  logic regs_enable_mut;
  logic [CAL_LANES-1:0] regs_lane_en_orig;
  logic [CAL_LANES-1:0] regs_lane_en_mut;
  logic [CAL_TOWERS-1:0] regs_tower_mask_orig;
  logic [CAL_TOWERS-1:0] regs_tower_mask_mut;
  logic regs_spy_freeze_orig;
  logic regs_spy_freeze_mut;
  logic [CAL_NUM_FLAGS-1:0] regs_spy_freeze_mask_orig;
  logic [CAL_NUM_FLAGS-1:0] regs_spy_freeze_mask_mut;
  cal_spy_req_t regs_spy_req_orig;
  cal_spy_req_t regs_spy_req_mut;
  logic irq_orig;
  logic irq_mut;

  vmt_cal_regs u_orig (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .align_xing_valid(align_xing_valid),
      .align_xing(align_xing),
      .align_status(align_status),
      .align_event(align_event),
      .frame_done_valid(frame_done_valid),
      .frame_done(frame_done),
      .spy_regs_resp(spy_regs_resp),
      .spy_regs_frozen(spy_regs_frozen),
      .prdata(prdata_orig),
      .pready(pready_orig),
      .pslverr(pslverr_orig),
      .regs_cfg(regs_cfg_orig),
      .regs_active_bank(regs_active_bank_orig),
      .regs_commit_ready(regs_commit_ready_orig),
      .regs_enable(regs_enable_orig),
      .regs_lane_en(regs_lane_en_orig),
      .regs_tower_mask(regs_tower_mask_orig),
      .regs_spy_freeze(regs_spy_freeze_orig),
      .regs_spy_freeze_mask(regs_spy_freeze_mask_orig),
      .regs_spy_req(regs_spy_req_orig),
      .irq(irq_orig)
  );

  vmt_cal_regs_mutant u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .align_xing_valid(align_xing_valid),
      .align_xing(align_xing),
      .align_status(align_status),
      .align_event(align_event),
      .frame_done_valid(frame_done_valid),
      .frame_done(frame_done),
      .spy_regs_resp(spy_regs_resp),
      .spy_regs_frozen(spy_regs_frozen),
      .prdata(prdata_mut),
      .pready(pready_mut),
      .pslverr(pslverr_mut),
      .regs_cfg(regs_cfg_mut),
      .regs_active_bank(regs_active_bank_mut),
      .regs_commit_ready(regs_commit_ready_mut),
      .regs_enable(regs_enable_mut),
      .regs_lane_en(regs_lane_en_mut),
      .regs_tower_mask(regs_tower_mask_mut),
      .regs_spy_freeze(regs_spy_freeze_mut),
      .regs_spy_freeze_mask(regs_spy_freeze_mask_mut),
      .regs_spy_req(regs_spy_req_mut),
      .irq(irq_mut)
  );

  // ==========================================================================
  // Register pairs
  // ==========================================================================
  logic state_same;
  logic standby_empty_q_same;

  assign state_same = {
    u_orig.active_bank_q,
    u_orig.apb_busy_q,
    u_orig.apb_index_q,
    u_orig.apb_sel_q,
    u_orig.apb_spy_q,
    u_orig.apb_static_q,
    u_orig.apb_wdata_q,
    u_orig.apb_write_q,
    u_orig.bank_q,
    u_orig.cnt_clear_q,
    u_orig.commit_pending_q,
    u_orig.commit_ready_q,
    u_orig.discard_q,
    u_orig.enable_q,
    u_orig.err_q,
    u_orig.freeze_mask_q,
    u_orig.freeze_q,
    u_orig.inflight_one_q,
    u_orig.inflight_q,
    u_orig.inflight_zero_q,
    u_orig.irq_en_q,
    u_orig.irq_q,
    u_orig.lane_en_q,
    u_orig.mask_q,
    u_orig.recovery_q,
    u_orig.reply_err_q,
    u_orig.reply_q,
    u_orig.shadow_q,
    u_orig.g_counter[0].u_counter.count,
    u_orig.g_counter[1].u_counter.count,
    u_orig.g_counter[2].u_counter.count,
    u_orig.g_counter[3].u_counter.count,
    u_orig.g_counter[4].u_counter.count,
    u_orig.g_counter[5].u_counter.count,
    u_orig.g_counter[6].u_counter.count,
    u_orig.g_counter[0].u_counter.low_ones_q,
    u_orig.g_counter[1].u_counter.low_ones_q,
    u_orig.g_counter[2].u_counter.low_ones_q,
    u_orig.g_counter[3].u_counter.low_ones_q,
    u_orig.g_counter[4].u_counter.low_ones_q,
    u_orig.g_counter[5].u_counter.low_ones_q,
    u_orig.g_counter[6].u_counter.low_ones_q
  } == {
    u_mut.active_bank_q,
    u_mut.apb_busy_q,
    u_mut.apb_index_q,
    u_mut.apb_sel_q,
    u_mut.apb_spy_q,
    u_mut.apb_static_q,
    u_mut.apb_wdata_q,
    u_mut.apb_write_q,
    u_mut.bank_q,
    u_mut.cnt_clear_q,
    u_mut.commit_pending_q,
    u_mut.commit_ready_q,
    u_mut.discard_q,
    u_mut.enable_q,
    u_mut.err_q,
    u_mut.freeze_mask_q,
    u_mut.freeze_q,
    u_mut.inflight_one_q,
    u_mut.inflight_q,
    u_mut.inflight_zero_q,
    u_mut.irq_en_q,
    u_mut.irq_q,
    u_mut.lane_en_q,
    u_mut.mask_q,
    u_mut.recovery_q,
    u_mut.reply_err_q,
    u_mut.reply_q,
    u_mut.shadow_q,
    u_mut.g_counter[0].u_counter.count,
    u_mut.g_counter[1].u_counter.count,
    u_mut.g_counter[2].u_counter.count,
    u_mut.g_counter[3].u_counter.count,
    u_mut.g_counter[4].u_counter.count,
    u_mut.g_counter[5].u_counter.count,
    u_mut.g_counter[6].u_counter.count,
    u_mut.g_counter[0].u_counter.low_ones_q,
    u_mut.g_counter[1].u_counter.low_ones_q,
    u_mut.g_counter[2].u_counter.low_ones_q,
    u_mut.g_counter[3].u_counter.low_ones_q,
    u_mut.g_counter[4].u_counter.low_ones_q,
    u_mut.g_counter[5].u_counter.low_ones_q,
    u_mut.g_counter[6].u_counter.low_ones_q
  };

  // standby_empty_q is read only beside a pending commit
  assign standby_empty_q_same = (u_orig.standby_empty_q == u_mut.standby_empty_q) ||
      !u_orig.commit_pending_q;

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Equal ports
  // ==========================================================================
  always_comb begin
    assert (prdata_orig == prdata_mut);
    assert (pready_orig == pready_mut);
    assert (pslverr_orig == pslverr_mut);
    assert (regs_cfg_orig == regs_cfg_mut);
    assert (regs_active_bank_orig == regs_active_bank_mut);
    assert (regs_commit_ready_orig == regs_commit_ready_mut);
    assert (regs_enable_orig == regs_enable_mut);
    assert (regs_lane_en_orig == regs_lane_en_mut);
    assert (regs_tower_mask_orig == regs_tower_mask_mut);
    assert (regs_spy_freeze_orig == regs_spy_freeze_mut);
    assert (regs_spy_freeze_mask_orig == regs_spy_freeze_mask_mut);
    assert (regs_spy_req_orig == regs_spy_req_mut);
    assert (irq_orig == irq_mut);
  end

  // ==========================================================================
  // Induction strengthening
  // ==========================================================================
  always_comb begin
    assert (state_same);
    assert (standby_empty_q_same);
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    cover (!first_q && rst_n && (u_orig.standby_empty_q != u_mut.standby_empty_q));
    cover (!first_q && pready_orig && !pslverr_orig && u_orig.apb_write_q);
  end

endmodule
