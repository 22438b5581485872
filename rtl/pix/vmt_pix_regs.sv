// ============================================================================
// vmt_pix_regs.sv
// APB4 register file of the pixel readout
// ============================================================================

module vmt_pix_regs
  import vmt_pix_pkg::*;
(
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic          [  PIX_APB_ADDR_W-1:0]                       paddr,
    input  logic                                                       psel,
    /* verilator lint_off UNUSEDSIGNAL */
    // phases are tracked from psel, the checker holds penable to the protocol
    input  logic                                                       penable,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                       pwrite,
    input  logic          [  PIX_APB_DATA_W-1:0]                       pwdata,
    input  logic          [  PIX_APB_STRB_W-1:0]                       pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // protection level carries no meaning in this block
    input  logic          [                 2:0]                       pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    // from flops, one wait state only for a MASK_DATA read
    output logic          [  PIX_APB_DATA_W-1:0]                       prdata,
    output logic                                                       pready,
    output logic                                                       pslverr,
    // from flops, changed at the end of the completing cycle
    output pix_config_t                                                regs_bx_config,
    // from a flop, one cycle: a write in the cycle after its completion, a
    // read two cycles after its setup cycle
    output pix_mask_cmd_t                                              regs_bx_mask,
    input  logic                                                       bx_regs_inj_taken,
    input  logic                                                       bx_regs_strobe_err,
    input  logic          [PIX_LOST_COUNT_W-1:0]                       bx_regs_hits_lost,
    input  logic                                                       bx_regs_busy,
    input  logic                                                       trigger_regs_received,
    input  logic                                                       trigger_regs_refused,
    input  logic          [   PIX_TAG_PTR_W-1:0]                       trigger_regs_held,
    input  logic                                                       builder_regs_event_sent,
    input  logic          [     PIX_COLUMNS-1:0][PIX_FIFO_LEVEL_W-1:0] column_regs_level,
    input  pix_mask_rd_t  [     PIX_COLUMNS-1:0]                       column_regs_mask,
    // from a flop
    output logic                                                       irq
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam int unsigned WORD_W = 4;  // word index within the map
  localparam int unsigned LEVEL_FIELD_W = 8;
  localparam int unsigned LEVEL_FIELDS = 2 * PIX_APB_DATA_W / LEVEL_FIELD_W;
  localparam int unsigned NUM_COUNTERS = 4;
  localparam logic [PIX_APB_DATA_W-1:0] LATENCY_MIN = PIX_APB_DATA_W'(PIX_LAT_MIN);
  localparam logic [PIX_APB_DATA_W-1:0] LATENCY_MAX = PIX_APB_DATA_W'(PIX_LAT_MAX);
  localparam int unsigned INJ_TRIG_BIT = 8;
  localparam int unsigned MASK_SELECT_BIT = 8;

  localparam int unsigned CNT_TRIG = 0;
  localparam int unsigned CNT_REFUSED = 1;
  localparam int unsigned CNT_EVENTS = 2;
  localparam int unsigned CNT_HIT_LOST = 3;

  typedef enum logic [WORD_W-1:0] {
    SEL_ID          = WORD_W'(PIX_REG_ID >> 2),
    SEL_CTRL        = WORD_W'(PIX_REG_CTRL >> 2),
    SEL_LATENCY     = WORD_W'(PIX_REG_LATENCY >> 2),
    SEL_STATUS      = WORD_W'(PIX_REG_STATUS >> 2),
    SEL_FIFO_LEVEL0 = WORD_W'(PIX_REG_FIFO_LEVEL0 >> 2),
    SEL_FIFO_LEVEL1 = WORD_W'(PIX_REG_FIFO_LEVEL1 >> 2),
    SEL_ERR         = WORD_W'(PIX_REG_ERR >> 2),
    SEL_IRQ_EN      = WORD_W'(PIX_REG_IRQ_EN >> 2),
    SEL_INJ_CTRL    = WORD_W'(PIX_REG_INJ_CTRL >> 2),
    SEL_INJ_CMD     = WORD_W'(PIX_REG_INJ_CMD >> 2),
    SEL_MASK_ADDR   = WORD_W'(PIX_REG_MASK_ADDR >> 2),
    SEL_MASK_DATA   = WORD_W'(PIX_REG_MASK_DATA >> 2),
    SEL_CNT_TRIG    = WORD_W'(PIX_REG_CNT_TRIG >> 2),
    SEL_CNT_REFUSED = WORD_W'(PIX_REG_CNT_REFUSED >> 2),
    SEL_CNT_EVENTS  = WORD_W'(PIX_REG_CNT_EVENTS >> 2),
    SEL_CNT_LOST    = WORD_W'(PIX_REG_CNT_HIT_LOST >> 2)
  } reg_sel_e;

  // ==========================================================================
  // State
  // ==========================================================================
  logic                                               enable_q;
  logic                                               trig_en_q;
  logic      [      PIX_LAT_W-1:0]                    latency_q;
  logic      [PIX_INJ_WIDTH_W-1:0]                    inj_width_q;
  logic                                               inj_trig_q;
  logic                                               inj_armed_q;
  logic      [   PIX_NUM_ERRS-1:0]                    err_q;
  logic      [   PIX_NUM_ERRS-1:0]                    irq_en_q;
  logic      [PIX_MASK_WORD_W-1:0]                    mask_word_q;
  pix_mask_e                                          mask_select_q;
  logic      [   NUM_COUNTERS-1:0][    PIX_CNT_W-1:0] cnt_value;

  // transfer captured in its setup cycle
  logic                                               apb_busy_q;
  reg_sel_e                                           apb_sel_q;
  logic                                               apb_write_q;
  logic      [ PIX_APB_DATA_W-1:0]                    apb_wdata_q;
  logic                                               reply_q;
  logic                                               reply_err_q;
  logic      [ PIX_APB_DATA_W-1:0]                    reply_rdata_q;
  logic                                               mask_issue_q;
  logic                                               mask_wait_q;

  // ==========================================================================
  // Status
  // ==========================================================================
  logic                                               block_idle;
  logic      [   LEVEL_FIELDS-1:0][LEVEL_FIELD_W-1:0] level_fields;

  assign block_idle = !bx_regs_busy && (trigger_regs_held == '0);

  always_comb begin
    level_fields = '0;
    for (int column = 0; column < PIX_COLUMNS; column++) begin
      level_fields[column] = LEVEL_FIELD_W'(column_regs_level[column]);
    end
  end

  // ==========================================================================
  // Address decode and refusals
  // ==========================================================================
  // Every word of the map is defined, so the word index is the selection.
  logic     mapped;
  reg_sel_e addr_sel;
  logic     write_err;
  logic     read_err;
  logic     access_err;
  logic     latency_err;
  logic     inj_cmd_err;

  assign mapped = (paddr[1:0] == 2'b00) && (paddr[PIX_APB_ADDR_W-1:WORD_W+2] == '0);
  assign addr_sel = reg_sel_e'(paddr[WORD_W+1:2]);

  assign latency_err = enable_q || !block_idle || (pwdata < LATENCY_MIN) || (pwdata > LATENCY_MAX);

  // An arming taken by a strobe in this cycle is no longer waiting when the
  // write completes.
  assign inj_cmd_err = inj_armed_q && !bx_regs_inj_taken;

  always_comb begin
    unique case (addr_sel)
      SEL_ID, SEL_STATUS, SEL_FIFO_LEVEL0, SEL_FIFO_LEVEL1: write_err = 1'b1;
      SEL_LATENCY: write_err = latency_err;
      SEL_INJ_CTRL: write_err = pwdata[PIX_INJ_WIDTH_W-1:0] == '0;
      SEL_INJ_CMD: write_err = inj_cmd_err;
      default: write_err = 1'b0;
    endcase
  end

  assign read_err   = addr_sel == SEL_INJ_CMD;
  assign access_err = !mapped || (pwrite ? (write_err || (pstrb != '1)) : read_err);

  // ==========================================================================
  // Read data
  // ==========================================================================
  // A read returns the value of its setup cycle. A refused read returns zero.
  logic [PIX_APB_DATA_W-1:0] read_data;

  always_comb begin
    read_data = '0;
    unique case (addr_sel)
      SEL_ID:          read_data = PIX_ID_VALUE;
      SEL_CTRL:        read_data = {30'd0, trig_en_q, enable_q};
      SEL_LATENCY:     read_data = PIX_APB_DATA_W'(latency_q);
      SEL_STATUS:      read_data = {23'd0, block_idle, 2'd0, trigger_regs_held};
      SEL_FIFO_LEVEL0: read_data = level_fields[LEVEL_FIELDS/2-1:0];
      SEL_FIFO_LEVEL1: read_data = level_fields[LEVEL_FIELDS-1:LEVEL_FIELDS/2];
      SEL_ERR:         read_data = PIX_APB_DATA_W'(err_q);
      SEL_IRQ_EN:      read_data = PIX_APB_DATA_W'(irq_en_q);
      SEL_INJ_CTRL:    read_data = {23'd0, inj_trig_q, 4'd0, inj_width_q};
      SEL_MASK_ADDR:   read_data = {23'd0, mask_select_q, 1'b0, mask_word_q};
      SEL_CNT_TRIG:    read_data = cnt_value[CNT_TRIG];
      SEL_CNT_REFUSED: read_data = cnt_value[CNT_REFUSED];
      SEL_CNT_EVENTS:  read_data = cnt_value[CNT_EVENTS];
      SEL_CNT_LOST:    read_data = cnt_value[CNT_HIT_LOST];
      default:         read_data = '0;
    endcase
    if (!mapped || pwrite) begin
      read_data = '0;
    end
  end

  // ==========================================================================
  // APB transfer
  // ==========================================================================
  // A transfer is captured in its setup cycle and answered from flops in its
  // access cycle. A MASK_DATA read sends its command down the broadcast and
  // is answered from flops in the cycle after the columns return the word.
  // One captured in an access cycle (reset released during its setup) is
  // answered one cycle later.
  logic         apb_capture;
  logic         mask_read;
  logic         mask_return;
  pix_mask_rd_t mask_returned;
  logic         wr_en;
  logic         done;

  assign apb_capture = psel && !apb_busy_q;
  assign mask_read = apb_capture && mapped && !pwrite && (addr_sel == SEL_MASK_DATA);
  assign wr_en = reply_q && apb_write_q && !reply_err_q;
  assign done = reply_q && !reply_err_q;

  always_comb begin
    mask_returned = '0;
    for (int column = 0; column < PIX_COLUMNS; column++) begin
      if (column_regs_mask[column].valid) begin
        mask_returned.valid = 1'b1;
        mask_returned.data  = mask_returned.data | column_regs_mask[column].data;
      end
    end
  end

  assign mask_return = mask_wait_q && !mask_issue_q && mask_returned.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_busy_q    <= 1'b0;
      apb_sel_q     <= SEL_ID;
      apb_write_q   <= 1'b0;
      apb_wdata_q   <= '0;
      reply_q       <= 1'b0;
      reply_err_q   <= 1'b0;
      reply_rdata_q <= '0;
      mask_issue_q  <= 1'b0;
      mask_wait_q   <= 1'b0;
    end else begin
      mask_issue_q <= mask_read;
      if (apb_capture) begin
        apb_busy_q    <= 1'b1;
        apb_sel_q     <= addr_sel;
        apb_write_q   <= pwrite;
        apb_wdata_q   <= pwdata;
        reply_q       <= !mask_read;
        reply_err_q   <= access_err;
        reply_rdata_q <= read_data;
        mask_wait_q   <= mask_read;
      end else if (mask_return) begin
        reply_q       <= 1'b1;
        reply_rdata_q <= mask_returned.data;
        mask_wait_q   <= 1'b0;
      end else if (reply_q) begin
        apb_busy_q    <= 1'b0;
        reply_q       <= 1'b0;
        reply_err_q   <= 1'b0;
        reply_rdata_q <= '0;
      end
    end
  end

  assign pready  = reply_q;
  assign pslverr = reply_err_q;
  assign prdata  = reply_rdata_q;

  // ==========================================================================
  // Control registers
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q    <= 1'b0;
      trig_en_q   <= 1'b0;
      latency_q   <= PIX_LAT_W'(PIX_LAT_RESET);
      inj_width_q <= PIX_INJ_WIDTH_W'(1);
      inj_trig_q  <= 1'b0;
      irq_en_q    <= '0;
    end else if (wr_en) begin
      unique case (apb_sel_q)
        SEL_CTRL: begin
          enable_q  <= apb_wdata_q[PIX_CTRL_ENABLE];
          trig_en_q <= apb_wdata_q[PIX_CTRL_TRIG_EN];
        end
        SEL_LATENCY: latency_q <= apb_wdata_q[PIX_LAT_W-1:0];
        SEL_INJ_CTRL: begin
          inj_width_q <= apb_wdata_q[PIX_INJ_WIDTH_W-1:0];
          inj_trig_q  <= apb_wdata_q[INJ_TRIG_BIT];
        end
        SEL_IRQ_EN: irq_en_q <= apb_wdata_q[PIX_NUM_ERRS-1:0];
        default:    ;
      endcase
    end
  end

  // A new arming can only be written once the last one was taken, so the
  // set and the take never meet.
  logic inj_arm;

  assign inj_arm = wr_en && (apb_sel_q == SEL_INJ_CMD) && apb_wdata_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_armed_q <= 1'b0;
    end else if (inj_arm || bx_regs_inj_taken) begin
      inj_armed_q <= inj_arm;
    end
  end

  assign regs_bx_config = '{
          enable: enable_q,
          trig_en: trig_en_q,
          latency: latency_q,
          inj_width: inj_width_q,
          inj_trig: inj_trig_q,
          inj_start: inj_armed_q
      };

  // ==========================================================================
  // Mask window
  // ==========================================================================
  logic mask_data_done;

  assign mask_data_done = done && (apb_sel_q == SEL_MASK_DATA);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_word_q   <= '0;
      mask_select_q <= PIX_MASK_ENABLE;
    end else if (wr_en && (apb_sel_q == SEL_MASK_ADDR)) begin
      mask_word_q   <= apb_wdata_q[PIX_MASK_WORD_W-1:0];
      mask_select_q <= pix_mask_e'(apb_wdata_q[MASK_SELECT_BIT]);
    end else if (mask_data_done) begin
      mask_word_q <= mask_word_q + PIX_MASK_WORD_W'(1);
    end
  end

  pix_mask_cmd_t mask_cmd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_cmd_q <= '0;
    end else begin
      mask_cmd_q <= '0;
      if (wr_en && (apb_sel_q == SEL_MASK_DATA)) begin
        mask_cmd_q <= '{
            write: 1'b1,
            read: 1'b0,
            select: mask_select_q,
            word: mask_word_q,
            data: apb_wdata_q
        };
      end else if (mask_issue_q) begin
        mask_cmd_q <= '{
            write: 1'b0,
            read: 1'b1,
            select: mask_select_q,
            word: mask_word_q,
            data: '0
        };
      end
    end
  end

  assign regs_bx_mask = mask_cmd_q;

  // ==========================================================================
  // Errors and interrupt
  // ==========================================================================
  // A new error wins over its clear in the same cycle.
  logic [PIX_NUM_ERRS-1:0] err_set;
  logic [PIX_NUM_ERRS-1:0] err_clear;
  logic [PIX_NUM_ERRS-1:0] err_next;
  logic [PIX_NUM_ERRS-1:0] irq_en_next;
  logic                    wr_err;
  logic                    wr_irq_en;
  logic                    irq_q;

  assign wr_err    = wr_en && (apb_sel_q == SEL_ERR);
  assign wr_irq_en = wr_en && (apb_sel_q == SEL_IRQ_EN);

  always_comb begin
    err_set                       = '0;
    err_set[PIX_ERR_STROBE]       = bx_regs_strobe_err;
    err_set[PIX_ERR_TRIG_REFUSED] = trigger_regs_refused;
    err_set[PIX_ERR_HIT_LOST]     = bx_regs_hits_lost != '0;
  end

  assign err_clear   = wr_err ? apb_wdata_q[PIX_NUM_ERRS-1:0] : '0;
  assign err_next    = (err_q & ~err_clear) | err_set;
  assign irq_en_next = wr_irq_en ? apb_wdata_q[PIX_NUM_ERRS-1:0] : irq_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else if (wr_err || (err_set != '0)) begin
      err_q <= err_next;
    end
  end

  // registered from the next ERR and IRQ_EN, so it moves with them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(err_next & irq_en_next);
    end
  end

  assign irq = irq_q;

  // ==========================================================================
  // Event counters
  // ==========================================================================
  logic [NUM_COUNTERS-1:0] cnt_clear;

  always_comb begin
    cnt_clear               = '0;
    cnt_clear[CNT_TRIG]     = wr_en && (apb_sel_q == SEL_CNT_TRIG);
    cnt_clear[CNT_REFUSED]  = wr_en && (apb_sel_q == SEL_CNT_REFUSED);
    cnt_clear[CNT_EVENTS]   = wr_en && (apb_sel_q == SEL_CNT_EVENTS);
    cnt_clear[CNT_HIT_LOST] = wr_en && (apb_sel_q == SEL_CNT_LOST);
  end

  vmt_pix_regs_counter #(
      .COUNT_W(PIX_CNT_W),
      .INCR_W (1)
  ) u_cnt_trig (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(cnt_clear[CNT_TRIG]),
      .incr (trigger_regs_received),
      .count(cnt_value[CNT_TRIG])
  );

  vmt_pix_regs_counter #(
      .COUNT_W(PIX_CNT_W),
      .INCR_W (1)
  ) u_cnt_refused (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(cnt_clear[CNT_REFUSED]),
      .incr (trigger_regs_refused),
      .count(cnt_value[CNT_REFUSED])
  );

  vmt_pix_regs_counter #(
      .COUNT_W(PIX_CNT_W),
      .INCR_W (1)
  ) u_cnt_events (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(cnt_clear[CNT_EVENTS]),
      .incr (builder_regs_event_sent),
      .count(cnt_value[CNT_EVENTS])
  );

  vmt_pix_regs_counter #(
      .COUNT_W(PIX_CNT_W),
      .INCR_W (PIX_LOST_COUNT_W)
  ) u_cnt_hit_lost (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(cnt_clear[CNT_HIT_LOST]),
      .incr (bx_regs_hits_lost),
      .count(cnt_value[CNT_HIT_LOST])
  );

endmodule
