// ============================================================================
// P28_equiv.sv
// Register file against its mask_wait_q reset mutant
// ============================================================================

module P28_equiv
  import vmt_pix_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [PIX_APB_ADDR_W-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [PIX_APB_DATA_W-1:0] pwdata,
    input logic [PIX_APB_STRB_W-1:0] pstrb,
    input logic [2:0] pprot,
    input logic bx_regs_inj_taken,
    input logic bx_regs_strobe_err,
    input logic [PIX_LOST_COUNT_W-1:0] bx_regs_hits_lost,
    input logic bx_regs_busy,
    input logic trigger_regs_received,
    input logic trigger_regs_refused,
    input logic [PIX_TAG_PTR_W-1:0] trigger_regs_held,
    input logic builder_regs_event_sent,
    input logic [PIX_COLUMNS-1:0][PIX_FIFO_LEVEL_W-1:0] column_regs_level,
    input pix_mask_rd_t [PIX_COLUMNS-1:0] column_regs_mask
);

  // ==========================================================================
  // Original and mutant
  // ==========================================================================
  logic [PIX_APB_DATA_W-1:0] prdata_orig;
  logic [PIX_APB_DATA_W-1:0] prdata_mut;
  logic pready_orig;
  logic pready_mut;
  logic pslverr_orig;
  logic pslverr_mut;
  pix_config_t regs_bx_config_orig;
  pix_config_t regs_bx_config_mut;
  pix_mask_cmd_t regs_bx_mask_orig;
  pix_mask_cmd_t regs_bx_mask_mut;
  logic irq_orig;
  logic irq_mut;

  vmt_pix_regs u_orig (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .bx_regs_inj_taken(bx_regs_inj_taken),
      .bx_regs_strobe_err(bx_regs_strobe_err),
      .bx_regs_hits_lost(bx_regs_hits_lost),
      .bx_regs_busy(bx_regs_busy),
      .trigger_regs_received(trigger_regs_received),
      .trigger_regs_refused(trigger_regs_refused),
      .trigger_regs_held(trigger_regs_held),
      .builder_regs_event_sent(builder_regs_event_sent),
      .column_regs_level(column_regs_level),
      .column_regs_mask(column_regs_mask),
      .prdata(prdata_orig),
      .pready(pready_orig),
      .pslverr(pslverr_orig),
      .regs_bx_config(regs_bx_config_orig),
      .regs_bx_mask(regs_bx_mask_orig),
      .irq(irq_orig)
  );

  vmt_pix_regs_mutant u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .bx_regs_inj_taken(bx_regs_inj_taken),
      .bx_regs_strobe_err(bx_regs_strobe_err),
      .bx_regs_hits_lost(bx_regs_hits_lost),
      .bx_regs_busy(bx_regs_busy),
      .trigger_regs_received(trigger_regs_received),
      .trigger_regs_refused(trigger_regs_refused),
      .trigger_regs_held(trigger_regs_held),
      .builder_regs_event_sent(builder_regs_event_sent),
      .column_regs_level(column_regs_level),
      .column_regs_mask(column_regs_mask),
      .prdata(prdata_mut),
      .pready(pready_mut),
      .pslverr(pslverr_mut),
      .regs_bx_config(regs_bx_config_mut),
      .regs_bx_mask(regs_bx_mask_mut),
      .irq(irq_mut)
  );

  // ==========================================================================
  // Mask words only for a read
  // ==========================================================================
  // The column readers return a mask word only for a read command, which the
  // register file gives only while a MASK_DATA read waits for it.
  logic mask_returned;

  always_comb begin
    mask_returned = 1'b0;
    for (int column = 0; column < PIX_COLUMNS; column++) begin
      mask_returned = mask_returned || column_regs_mask[column].valid;
    end
  end

  always_comb begin
    assume (!mask_returned || u_orig.mask_wait_q);
  end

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
    assert (regs_bx_config_orig == regs_bx_config_mut);
    assert (regs_bx_mask_orig == regs_bx_mask_mut);
    assert (irq_orig == irq_mut);
  end

  // ==========================================================================
  // Induction strengthening
  // ==========================================================================
  // mask_wait_q differs only between a reset and the first transfer, while no
  // read waits.
  logic state_same;
  logic mask_wait_same;

  assign state_same = {
    u_orig.enable_q,
    u_orig.trig_en_q,
    u_orig.latency_q,
    u_orig.inj_width_q,
    u_orig.inj_trig_q,
    u_orig.inj_armed_q,
    u_orig.err_q,
    u_orig.irq_en_q,
    u_orig.mask_word_q,
    u_orig.mask_select_q,
    u_orig.apb_busy_q,
    u_orig.apb_sel_q,
    u_orig.apb_write_q,
    u_orig.apb_wdata_q,
    u_orig.reply_q,
    u_orig.reply_err_q,
    u_orig.reply_rdata_q,
    u_orig.mask_issue_q,
    u_orig.mask_cmd_q,
    u_orig.irq_q,
    u_orig.u_cnt_trig.count,
    u_orig.u_cnt_trig.mid_next_q,
    u_orig.u_cnt_trig.mid_full_q,
    u_orig.u_cnt_trig.high_next_q,
    u_orig.u_cnt_trig.high_full_q,
    u_orig.u_cnt_refused.count,
    u_orig.u_cnt_refused.mid_next_q,
    u_orig.u_cnt_refused.mid_full_q,
    u_orig.u_cnt_refused.high_next_q,
    u_orig.u_cnt_refused.high_full_q,
    u_orig.u_cnt_events.count,
    u_orig.u_cnt_events.mid_next_q,
    u_orig.u_cnt_events.mid_full_q,
    u_orig.u_cnt_events.high_next_q,
    u_orig.u_cnt_events.high_full_q,
    u_orig.u_cnt_hit_lost.count,
    u_orig.u_cnt_hit_lost.mid_next_q,
    u_orig.u_cnt_hit_lost.mid_full_q,
    u_orig.u_cnt_hit_lost.high_next_q,
    u_orig.u_cnt_hit_lost.high_full_q
  } == {
    u_mut.enable_q,
    u_mut.trig_en_q,
    u_mut.latency_q,
    u_mut.inj_width_q,
    u_mut.inj_trig_q,
    u_mut.inj_armed_q,
    u_mut.err_q,
    u_mut.irq_en_q,
    u_mut.mask_word_q,
    u_mut.mask_select_q,
    u_mut.apb_busy_q,
    u_mut.apb_sel_q,
    u_mut.apb_write_q,
    u_mut.apb_wdata_q,
    u_mut.reply_q,
    u_mut.reply_err_q,
    u_mut.reply_rdata_q,
    u_mut.mask_issue_q,
    u_mut.mask_cmd_q,
    u_mut.irq_q,
    u_mut.u_cnt_trig.count,
    u_mut.u_cnt_trig.mid_next_q,
    u_mut.u_cnt_trig.mid_full_q,
    u_mut.u_cnt_trig.high_next_q,
    u_mut.u_cnt_trig.high_full_q,
    u_mut.u_cnt_refused.count,
    u_mut.u_cnt_refused.mid_next_q,
    u_mut.u_cnt_refused.mid_full_q,
    u_mut.u_cnt_refused.high_next_q,
    u_mut.u_cnt_refused.high_full_q,
    u_mut.u_cnt_events.count,
    u_mut.u_cnt_events.mid_next_q,
    u_mut.u_cnt_events.mid_full_q,
    u_mut.u_cnt_events.high_next_q,
    u_mut.u_cnt_events.high_full_q,
    u_mut.u_cnt_hit_lost.count,
    u_mut.u_cnt_hit_lost.mid_next_q,
    u_mut.u_cnt_hit_lost.mid_full_q,
    u_mut.u_cnt_hit_lost.high_next_q,
    u_mut.u_cnt_hit_lost.high_full_q
  };

  assign mask_wait_same = (u_orig.mask_wait_q == u_mut.mask_wait_q) ||
      (!u_orig.apb_busy_q && !u_orig.mask_wait_q);

  always_comb begin
    assert (state_same);
    assert (mask_wait_same);
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    cover (!first_q && rst_n && (u_orig.mask_wait_q != u_mut.mask_wait_q));
    cover (!first_q && rst_n && u_orig.mask_return);
  end

endmodule
