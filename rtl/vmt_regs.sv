// ============================================================================
// vmt_regs.sv
// APB4 register file, configuration banks and counters
// ============================================================================

module vmt_regs
  import vmt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                  psel,
    /* verilator lint_off UNUSEDSIGNAL */
    // phases are tracked from psel, the checker holds penable to the protocol
    input  logic                  penable,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // protection level carries no meaning in this block
    input  logic [           2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // configuration
    output cfg_bank_t [1:0] regs_all_cfg_bank,
    output logic            regs_all_active_bank,
    output logic            regs_all_active_lut_bank,
    output logic            regs_align_enable,
    output logic            regs_all_half,
    output tbl_wr_t         regs_all_tbl_wr,
    output pt_wr_t          regs_pool_pt_wr,

    // spy
    output logic                      regs_spy_freeze,
    output logic      [NUM_FLAGS-1:0] regs_spy_freeze_mask,
    output spy_req_t                  regs_spy_req,
    input  spy_resp_t                 spy_regs_resp,
    input  logic                      spy_regs_frozen,
    /* verilator lint_off UNUSEDSIGNAL */
    // spy errors come back on the response, the level is for the checker
    input  logic                      spy_regs_busy,
    /* verilator lint_on UNUSEDSIGNAL */

    // status and events
    input logic                              align_regs_commit_ok,
    input align_status_t                     align_regs_status,
    input logic                              align_regs_ev_lost,
    input logic                              align_regs_ev_recovery,
    input logic                              disp_regs_idle,
    input logic          [NUM_REQ_LANES-1:0] gath_regs_ev_late,
    input logic          [              1:0] dec_regs_bank_busy,
    input logic          [              1:0] dec_regs_lut_busy,
    input logic                              dec_regs_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the flags are counted
    input dec_word_t                         dec_regs_word,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic irq
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h564D_5450;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned COUNT_INCR_W = 4;
  localparam int unsigned NUM_COUNTERS = 4 + NUM_FLAGS;
  localparam int unsigned COUNTER_IDX_W = 4;
  localparam int unsigned CNT_WORDS = 0;
  localparam int unsigned CNT_LOST = 1;
  localparam int unsigned CNT_RECOVERY = 2;
  localparam int unsigned CNT_LATE = 3;
  localparam int unsigned CNT_FLAG0 = 4;
  localparam int unsigned SPY_BUF_WORDS = 29;
  localparam logic [SPY_ADDR_W-1:0] SPY_CMD_ADDR = 6'd32;

  // word index within the first 256-byte page
  localparam int unsigned PAGE_WORDS = 64;
  localparam int unsigned PAGE_IDX_W = 6;
  localparam int unsigned WORD_ID = 0;
  localparam int unsigned WORD_CTRL = 1;
  localparam int unsigned WORD_STATUS = 2;
  localparam int unsigned WORD_ERR = 3;
  localparam int unsigned WORD_IRQ_EN = 4;
  localparam int unsigned WORD_HALF = 5;
  localparam int unsigned WORD_FREEZE_MASK = 6;
  localparam int unsigned WORD_LANE_ERR0 = 8;
  localparam int unsigned WORD_LANE_ERR1 = 9;
  localparam int unsigned WORD_NOT_READY0 = 10;
  localparam int unsigned WORD_NOT_READY1 = 11;
  localparam int unsigned WORD_MODE = 16;
  localparam int unsigned WORD_CAP = 17;
  localparam int unsigned WORD_LATENCY = 18;
  localparam int unsigned WORD_THRESHOLD = 19;
  localparam int unsigned WORD_RESTART_ID = 20;
  localparam int unsigned WORD_FOI_X = 21;
  localparam int unsigned WORD_FOI_Y = 22;

  localparam cfg_bank_t CFG_RESET = '{
      opmode: OP_NORMAL,
      coinc: COINC_FOUR,
      restart_id: '0,
      latency: LAT_W'(200),
      cap: CAP_W'(MAX_CAND),
      threshold: '0,
      foi_y: {3'd1, 3'd1, 3'd1, 3'd1},
      foi_x: {5'd5, 5'd3, 5'd5, 5'd16}
  };

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CTRL,
    SEL_STATUS,
    SEL_ERR,
    SEL_IRQ_EN,
    SEL_HALF,
    SEL_FREEZE_MASK,
    SEL_LANE_ERR0,
    SEL_LANE_ERR1,
    SEL_NOT_READY0,
    SEL_NOT_READY1,
    SEL_MODE,
    SEL_CAP,
    SEL_LATENCY,
    SEL_THRESHOLD,
    SEL_RESTART_ID,
    SEL_FOI_X,
    SEL_FOI_Y,
    SEL_COUNTER,
    SEL_GEO,
    SEL_NBR,
    SEL_M1WIN,
    SEL_PT,
    SEL_SPY
  } reg_sel_e;

  // ==========================================================================
  // State
  // ==========================================================================
  logic                                           enable_q;
  logic                                           freeze_q;
  logic                                           commit_pending_q;
  logic                                           lut_pending_q;
  logic                                           active_bank_q;
  logic                                           active_lut_bank_q;
  logic      [   NUM_FLAGS-1:0]                   err_q;
  logic      [   NUM_FLAGS-1:0]                   irq_en_q;
  logic                                           half_q;
  logic      [   NUM_FLAGS-1:0]                   freeze_mask_q;
  cfg_bank_t                                      shadow_q;
  cfg_bank_t [             1:0]                   bank_q;
  logic                                           idle_cond_q;

  // transfer captured in its setup cycle
  logic                                           apb_busy_q;
  reg_sel_e                                       apb_sel_q;
  logic                                           apb_write_q;
  logic      [ TBL_INDEX_W+1:2]                   apb_index_q;
  logic      [  APB_DATA_W-1:0]                   apb_wdata_q;
  logic                                           reply_q;
  logic                                           reply_err_q;
  logic      [  APB_DATA_W-1:0]                   reply_rdata_q;
  logic                                           spy_wait_q;

  // counters
  logic      [NUM_COUNTERS-1:0]                   cnt_clear;
  logic      [NUM_COUNTERS-1:0][COUNT_INCR_W-1:0] cnt_incr_s1;
  logic      [NUM_COUNTERS-1:0][     COUNT_W-1:0] cnt_value;

  // ==========================================================================
  // Block idle
  // ==========================================================================
  // The condition must hold for two cycles because a crossing popped in cycle
  // t may already have left reading while its bank busy bit rises at t + 2.
  logic                                           idle_cond;
  logic                                           block_idle;

  assign idle_cond = !enable_q && !align_regs_status.reading && !align_regs_status.hunting &&
      (dec_regs_bank_busy == 2'b00) && disp_regs_idle;
  assign block_idle = idle_cond && idle_cond_q;

  // Nothing is in flight out of reset, so the block starts idle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_cond_q <= 1'b1;
    end else begin
      idle_cond_q <= idle_cond;
    end
  end

  // ==========================================================================
  // Address decode
  // ==========================================================================
  // paddr arrives late in the setup cycle, so every region and every control
  // word is decoded from it in parallel, and the reply is built from these
  // one-hot terms rather than from the encoded addr_sel.
  localparam logic [PAGE_WORDS-1:0] PAGE_MAPPED = PAGE_WORDS'(64'h0000_0000_007F_0F7F);
  localparam logic [PAGE_WORDS-1:0] PAGE_READ_ONLY = PAGE_WORDS'(64'h0000_0000_0000_0F05);
  localparam logic [PAGE_WORDS-1:0] PAGE_SHADOW = PAGE_WORDS'(64'h0000_0000_007F_0000);

  logic                  aligned;
  logic                  in_page;
  logic [PAGE_WORDS-1:0] page_word;
  logic                  in_counters;
  logic                  in_geo;
  logic                  in_nbr;
  logic                  in_m1win;
  logic                  in_pt;
  logic                  in_spy;

  assign aligned = (paddr[1:0] == 2'b00);
  assign in_page = aligned && (paddr[15:8] == 8'h00);
  assign in_counters = aligned && (paddr[15:8] == 8'h01) && (paddr[7:2] < 6'(NUM_COUNTERS));
  assign in_geo = aligned && (paddr[15:10] == 6'b0000_01) && (paddr[9:2] < 8'(NUM_SECTORS));
  assign in_nbr = aligned && (paddr[15:12] == 4'h1) && (paddr[11:4] < 8'(NUM_SECTORS));
  assign in_m1win = aligned && (paddr[15:12] == 4'h2) && (paddr[11:10] != 2'd3) &&
      (paddr[9:2] < 8'(NUM_SECTORS));
  assign in_pt = aligned && (paddr[15:12] == 4'h4);
  assign in_spy = aligned && (paddr[15:8] == 8'h80) &&
      ((paddr[7:2] < 6'(SPY_BUF_WORDS)) || (paddr[7:2] == SPY_CMD_ADDR));

  always_comb begin
    for (int word = 0; word < PAGE_WORDS; word++) begin
      page_word[word] = in_page && PAGE_MAPPED[word] && (paddr[PAGE_IDX_W+1:2] == PAGE_IDX_W'(word));
    end
  end

  // selection kept for the access cycle
  function automatic reg_sel_e page_sel(input int unsigned word);
    unique case (word)
      WORD_ID:          return SEL_ID;
      WORD_CTRL:        return SEL_CTRL;
      WORD_STATUS:      return SEL_STATUS;
      WORD_ERR:         return SEL_ERR;
      WORD_IRQ_EN:      return SEL_IRQ_EN;
      WORD_HALF:        return SEL_HALF;
      WORD_FREEZE_MASK: return SEL_FREEZE_MASK;
      WORD_LANE_ERR0:   return SEL_LANE_ERR0;
      WORD_LANE_ERR1:   return SEL_LANE_ERR1;
      WORD_NOT_READY0:  return SEL_NOT_READY0;
      WORD_NOT_READY1:  return SEL_NOT_READY1;
      WORD_MODE:        return SEL_MODE;
      WORD_CAP:         return SEL_CAP;
      WORD_LATENCY:     return SEL_LATENCY;
      WORD_THRESHOLD:   return SEL_THRESHOLD;
      WORD_RESTART_ID:  return SEL_RESTART_ID;
      WORD_FOI_X:       return SEL_FOI_X;
      WORD_FOI_Y:       return SEL_FOI_Y;
      default:          return SEL_NONE;
    endcase
  endfunction

  reg_sel_e addr_sel;

  always_comb begin
    addr_sel = SEL_NONE;
    for (int word = 0; word < PAGE_WORDS; word++) begin
      if (page_word[word]) begin
        addr_sel = page_sel(word);
      end
    end
    if (in_counters) begin
      addr_sel = SEL_COUNTER;
    end
    if (in_geo) begin
      addr_sel = SEL_GEO;
    end
    if (in_nbr) begin
      addr_sel = SEL_NBR;
    end
    if (in_m1win) begin
      addr_sel = SEL_M1WIN;
    end
    if (in_pt) begin
      addr_sel = SEL_PT;
    end
    if (in_spy) begin
      addr_sel = SEL_SPY;
    end
  end

  // ==========================================================================
  // Refusals
  // ==========================================================================
  logic addr_mapped;
  logic addr_write_only;
  logic shadow_range_err;
  logic write_err;
  logic access_err;
  logic spy_accept;

  assign addr_mapped = (|page_word) || in_counters || in_geo || in_nbr || in_m1win || in_pt ||
      in_spy;
  assign addr_write_only = in_geo || in_nbr || in_m1win || in_pt;

  assign shadow_range_err =
      (page_word[WORD_MODE] && (pwdata[5:4] == 2'd3)) ||
      (page_word[WORD_CAP] && ((pwdata < APB_DATA_W'(1)) || (pwdata > APB_DATA_W'(MAX_CAND)))) ||
      (page_word[WORD_LATENCY] &&
       ((pwdata < APB_DATA_W'(LAT_MIN)) || (pwdata > APB_DATA_W'(LAT_MAX))));

  assign write_err = (pstrb != '1) || ((page_word & PAGE_READ_ONLY) != '0) ||
      (page_word[WORD_CTRL] && ((pwdata[1] && commit_pending_q) || (pwdata[2] && lut_pending_q))) ||
      (((page_word & PAGE_SHADOW) != '0) && commit_pending_q) || shadow_range_err ||
      ((page_word[WORD_HALF] || in_geo || in_nbr || in_m1win) && !block_idle) ||
      (in_pt && (lut_pending_q || dec_regs_lut_busy[!active_lut_bank_q]));

  assign access_err = !addr_mapped || (pwrite ? write_err : addr_write_only);

  // A spy window access is refused here only for its strobes.
  assign spy_accept = in_spy && !(pwrite && (pstrb != '1));

  // ==========================================================================
  // Read data
  // ==========================================================================
  // Every refused read selects no word, so it reads as zero without the
  // refusal decode on this path.
  logic [        PAGE_WORDS-1:0][APB_DATA_W-1:0] page_words;
  logic [(1<<COUNTER_IDX_W)-1:0][APB_DATA_W-1:0] counter_words;
  logic [        APB_DATA_W-1:0]                 status_word;
  logic [        APB_DATA_W-1:0]                 read_data;

  assign status_word = {
    17'd0,
    align_regs_status.last_id,
    spy_regs_frozen,
    active_lut_bank_q,
    active_bank_q,
    block_idle,
    lut_pending_q,
    commit_pending_q,
    align_regs_status.hunting,
    align_regs_status.reading
  };

  always_comb begin
    page_words = '0;
    page_words[WORD_ID] = ID_VALUE;
    page_words[WORD_CTRL] = {28'd0, freeze_q, 2'b00, enable_q};
    page_words[WORD_STATUS] = status_word;
    page_words[WORD_ERR] = APB_DATA_W'(err_q);
    page_words[WORD_IRQ_EN] = APB_DATA_W'(irq_en_q);
    page_words[WORD_HALF] = APB_DATA_W'(half_q);
    page_words[WORD_FREEZE_MASK] = APB_DATA_W'(freeze_mask_q);
    page_words[WORD_LANE_ERR0] = align_regs_status.lane_err[APB_DATA_W-1:0];
    page_words[WORD_LANE_ERR1] = APB_DATA_W'(align_regs_status.lane_err[NUM_LANES-1:APB_DATA_W]);
    page_words[WORD_NOT_READY0] = align_regs_status.lane_not_ready[APB_DATA_W-1:0];
    page_words[WORD_NOT_READY1] = APB_DATA_W'(align_regs_status.lane_not_ready[NUM_LANES-1:APB_DATA_W]);
    page_words[WORD_MODE] = {26'd0, shadow_q.opmode, 3'd0, shadow_q.coinc};
    page_words[WORD_CAP] = APB_DATA_W'(shadow_q.cap);
    page_words[WORD_LATENCY] = APB_DATA_W'(shadow_q.latency);
    page_words[WORD_THRESHOLD] = APB_DATA_W'(shadow_q.threshold);
    page_words[WORD_RESTART_ID] = APB_DATA_W'(shadow_q.restart_id);
    page_words[WORD_FOI_X] = {
      3'd0,
      shadow_q.foi_x[FOI_M5],
      3'd0,
      shadow_q.foi_x[FOI_M4],
      3'd0,
      shadow_q.foi_x[FOI_M2],
      3'd0,
      shadow_q.foi_x[FOI_M1]
    };
    page_words[WORD_FOI_Y] = {
      5'd0,
      shadow_q.foi_y[FOI_M5],
      5'd0,
      shadow_q.foi_y[FOI_M4],
      5'd0,
      shadow_q.foi_y[FOI_M2],
      5'd0,
      shadow_q.foi_y[FOI_M1]
    };
  end

  always_comb begin
    counter_words = '0;
    for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
      counter_words[counter] = cnt_value[counter];
    end
  end

  always_comb begin
    read_data = '0;
    for (int word = 0; word < PAGE_WORDS; word++) begin
      if (page_word[word]) begin
        read_data = read_data | page_words[word];
      end
    end
    if (in_counters) begin
      read_data = read_data | counter_words[paddr[COUNTER_IDX_W+1:2]];
    end
    if (pwrite) begin
      read_data = '0;
    end
  end

  // ==========================================================================
  // APB transfer
  // ==========================================================================
  // A transfer is captured in its setup cycle and answered from flops in its
  // access cycle. One captured in an access cycle (reset released during its
  // setup) is answered one cycle later. A spy response is loaded into the same
  // reply flops, so that prdata, pready and pslverr come straight from flops at
  // the cost of one more wait state.
  logic apb_capture;
  logic spy_done;
  logic wr_en;

  assign apb_capture = psel && !apb_busy_q;
  assign spy_done = spy_wait_q && spy_regs_resp.ready;
  assign wr_en = reply_q && apb_write_q && !reply_err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_busy_q    <= 1'b0;
      apb_sel_q     <= SEL_NONE;
      apb_write_q   <= 1'b0;
      apb_index_q   <= '0;
      apb_wdata_q   <= '0;
      reply_q       <= 1'b0;
      reply_err_q   <= 1'b0;
      reply_rdata_q <= '0;
      spy_wait_q    <= 1'b0;
    end else begin
      if (apb_capture) begin
        apb_busy_q    <= 1'b1;
        apb_sel_q     <= addr_sel;
        apb_write_q   <= pwrite;
        apb_index_q   <= paddr[TBL_INDEX_W+1:2];
        apb_wdata_q   <= pwdata;
        reply_q       <= !spy_accept;
        reply_err_q   <= access_err;
        reply_rdata_q <= read_data;
        spy_wait_q    <= spy_accept;
      end else if (spy_done) begin
        reply_q       <= 1'b1;
        reply_err_q   <= spy_regs_resp.err;
        reply_rdata_q <= apb_write_q ? '0 : spy_regs_resp.data;
        spy_wait_q    <= 1'b0;
      end else if (reply_q) begin
        apb_busy_q  <= 1'b0;
        reply_q     <= 1'b0;
        reply_err_q <= 1'b0;
      end
    end
  end

  assign pready = reply_q;
  assign pslverr = reply_err_q;
  assign prdata = reply_rdata_q;

  // spy window, held until the spy answers
  assign regs_spy_req.valid = spy_wait_q;
  assign regs_spy_req.write = apb_write_q;
  assign regs_spy_req.addr = apb_index_q[SPY_ADDR_W+1:2];
  assign regs_spy_req.data = apb_wdata_q;

  // ==========================================================================
  // Control registers
  // ==========================================================================
  logic wr_ctrl;
  logic wr_err;
  logic freeze_hit;
  logic commit_apply;
  logic lut_swap_apply;

  assign wr_ctrl = wr_en && (apb_sel_q == SEL_CTRL);
  assign wr_err = wr_en && (apb_sel_q == SEL_ERR);
  assign freeze_hit = dec_regs_valid && ((dec_regs_word.flags & freeze_mask_q) != '0);

  // A freeze by a masked flag sets CTRL.FREEZE, so software restarts recording
  // by clearing it as for a freeze it wrote itself.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      freeze_q <= 1'b0;
    end else begin
      if (wr_ctrl) begin
        enable_q <= apb_wdata_q[0];
      end
      if (freeze_hit) begin
        freeze_q <= 1'b1;
      end else if (wr_ctrl) begin
        freeze_q <= apb_wdata_q[3];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_en_q      <= '0;
      half_q        <= 1'b0;
      freeze_mask_q <= '0;
    end else begin
      if (wr_en && (apb_sel_q == SEL_IRQ_EN)) begin
        irq_en_q <= apb_wdata_q[NUM_FLAGS-1:0];
      end
      if (wr_en && (apb_sel_q == SEL_HALF)) begin
        half_q <= apb_wdata_q[0];
      end
      if (wr_en && (apb_sel_q == SEL_FREEZE_MASK)) begin
        freeze_mask_q <= apb_wdata_q[NUM_FLAGS-1:0];
      end
    end
  end

  // sticky errors, a new flag wins over its clear
  logic [NUM_FLAGS-1:0] err_set;
  logic [NUM_FLAGS-1:0] err_clear;
  logic [NUM_FLAGS-1:0] err_next;
  logic [NUM_FLAGS-1:0] irq_en_next;
  logic                 irq_q;

  assign err_set   = dec_regs_valid ? dec_regs_word.flags : '0;
  assign err_clear = wr_err ? apb_wdata_q[NUM_FLAGS-1:0] : '0;
  assign err_next  = (err_q & ~err_clear) | err_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else if (wr_err || dec_regs_valid) begin
      err_q <= err_next;
    end
  end

  // The interrupt is registered from the next ERR and IRQ_EN values, so it
  // leaves a flop in the same cycle as the registers it follows.
  assign irq_en_next = (wr_en && (apb_sel_q == SEL_IRQ_EN)) ? apb_wdata_q[NUM_FLAGS-1:0] : irq_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(err_next & irq_en_next);
    end
  end

  assign irq = irq_q;

  // ==========================================================================
  // Shadow registers
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= CFG_RESET;
    end else if (wr_en) begin
      unique case (apb_sel_q)
        SEL_MODE: begin
          shadow_q.coinc  <= coinc_e'(apb_wdata_q[0]);
          shadow_q.opmode <= opmode_e'(apb_wdata_q[5:4]);
        end
        SEL_CAP:        shadow_q.cap <= apb_wdata_q[CAP_W-1:0];
        SEL_LATENCY:    shadow_q.latency <= apb_wdata_q[LAT_W-1:0];
        SEL_THRESHOLD:  shadow_q.threshold <= apb_wdata_q[PT_W-1:0];
        SEL_RESTART_ID: shadow_q.restart_id <= apb_wdata_q[ID_W-1:0];
        SEL_FOI_X: begin
          shadow_q.foi_x[FOI_M1] <= apb_wdata_q[4:0];
          shadow_q.foi_x[FOI_M2] <= apb_wdata_q[12:8];
          shadow_q.foi_x[FOI_M4] <= apb_wdata_q[20:16];
          shadow_q.foi_x[FOI_M5] <= apb_wdata_q[28:24];
        end
        SEL_FOI_Y: begin
          shadow_q.foi_y[FOI_M1] <= apb_wdata_q[2:0];
          shadow_q.foi_y[FOI_M2] <= apb_wdata_q[10:8];
          shadow_q.foi_y[FOI_M4] <= apb_wdata_q[18:16];
          shadow_q.foi_y[FOI_M5] <= apb_wdata_q[26:24];
        end
        default:        ;
      endcase
    end
  end

  // ==========================================================================
  // Commit and pT swap
  // ==========================================================================
  // A pending change is applied in a cycle before a pop (or any cycle while
  // reading is stopped) once the standby bank has no crossing in flight. The
  // flip takes effect from the next cycle.
  assign commit_apply = commit_pending_q && align_regs_commit_ok &&
      !dec_regs_bank_busy[!active_bank_q];
  assign lut_swap_apply = lut_pending_q && align_regs_commit_ok &&
      !dec_regs_lut_busy[!active_lut_bank_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending_q  <= 1'b0;
      lut_pending_q     <= 1'b0;
      active_bank_q     <= 1'b0;
      active_lut_bank_q <= 1'b0;
    end else begin
      if (commit_apply) begin
        commit_pending_q <= 1'b0;
        active_bank_q    <= !active_bank_q;
      end else if (wr_ctrl && apb_wdata_q[1]) begin
        commit_pending_q <= 1'b1;
      end
      if (lut_swap_apply) begin
        lut_pending_q     <= 1'b0;
        active_lut_bank_q <= !active_lut_bank_q;
      end else if (wr_ctrl && apb_wdata_q[2]) begin
        lut_pending_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= {CFG_RESET, CFG_RESET};
    end else if (commit_apply) begin
      bank_q[!active_bank_q] <= shadow_q;
    end
  end

  assign regs_all_cfg_bank        = bank_q;
  assign regs_all_active_bank     = active_bank_q;
  assign regs_all_active_lut_bank = active_lut_bank_q;
  assign regs_align_enable        = enable_q;
  assign regs_all_half            = half_q;
  assign regs_spy_freeze          = freeze_q;
  assign regs_spy_freeze_mask     = freeze_mask_q;

  // ==========================================================================
  // Table writes
  // ==========================================================================
  logic tbl_wr_en;
  logic pt_wr_en;

  assign tbl_wr_en = wr_en &&
      ((apb_sel_q == SEL_GEO) || (apb_sel_q == SEL_NBR) || (apb_sel_q == SEL_M1WIN));
  assign pt_wr_en = wr_en && (apb_sel_q == SEL_PT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_all_tbl_wr <= '0;
      regs_pool_pt_wr <= '0;
    end else begin
      regs_all_tbl_wr.valid <= tbl_wr_en;
      if (tbl_wr_en) begin
        regs_all_tbl_wr.data <= apb_wdata_q;
        unique case (apb_sel_q)
          SEL_GEO: begin
            regs_all_tbl_wr.table_sel <= TBL_GEO;
            regs_all_tbl_wr.index     <= TBL_INDEX_W'(apb_index_q[9:2]);
            regs_all_tbl_wr.word      <= '0;
          end
          SEL_NBR: begin
            regs_all_tbl_wr.table_sel <= TBL_NBR;
            regs_all_tbl_wr.index     <= TBL_INDEX_W'(apb_index_q[TBL_INDEX_W+1:4]);
            regs_all_tbl_wr.word      <= apb_index_q[3:2];
          end
          default: begin
            regs_all_tbl_wr.table_sel <= TBL_M1WIN;
            regs_all_tbl_wr.index     <= apb_index_q[TBL_INDEX_W+1:2];
            regs_all_tbl_wr.word      <= '0;
          end
        endcase
      end
      regs_pool_pt_wr.valid <= pt_wr_en;
      if (pt_wr_en) begin
        regs_pool_pt_wr.bank <= !active_lut_bank_q;
        regs_pool_pt_wr.addr <= apb_index_q[PT_IDX_W-1:2];
        regs_pool_pt_wr.data <= apb_wdata_q;
      end
    end
  end

  // ==========================================================================
  // Event counters
  // ==========================================================================
  // Increments are staged one cycle so that the late popcount and the 32-bit
  // saturating add sit in different cycles.
  logic [COUNT_INCR_W-1:0] late_count;

  always_comb begin
    late_count = '0;
    for (int lane = 0; lane < NUM_REQ_LANES; lane++) begin
      late_count = late_count + COUNT_INCR_W'(gath_regs_ev_late[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_incr_s1 <= '0;
    end else begin
      cnt_incr_s1[CNT_WORDS]    <= COUNT_INCR_W'(dec_regs_valid);
      cnt_incr_s1[CNT_LOST]     <= COUNT_INCR_W'(align_regs_ev_lost);
      cnt_incr_s1[CNT_RECOVERY] <= COUNT_INCR_W'(align_regs_ev_recovery);
      cnt_incr_s1[CNT_LATE]     <= late_count;
      for (int flag = 0; flag < NUM_FLAGS; flag++) begin
        cnt_incr_s1[CNT_FLAG0+flag] <= COUNT_INCR_W'(dec_regs_valid && dec_regs_word.flags[flag]);
      end
    end
  end

  for (genvar counter = 0; counter < NUM_COUNTERS; counter++) begin : g_counter
    assign cnt_clear[counter] = wr_en && (apb_sel_q == SEL_COUNTER) &&
        (apb_index_q[COUNTER_IDX_W+1:2] == COUNTER_IDX_W'(counter));

    vmt_regs_counter #(
        .COUNT_W(COUNT_W),
        .INCR_W (COUNT_INCR_W)
    ) u_counter (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(cnt_clear[counter]),
        .incr (cnt_incr_s1[counter]),
        .count(cnt_value[counter])
    );
  end

endmodule
