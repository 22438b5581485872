// ============================================================================
// vmt_cal_regs.sv
// APB4 register file, configuration banks and counters
// ============================================================================

module vmt_cal_regs
  import vmt_cal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic [CAL_APB_ADDR_W-1:0] paddr,
    input  logic                      psel,
    /* verilator lint_off UNUSEDSIGNAL */
    // the access phase always follows the captured setup cycle
    input  logic                      penable,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      pwrite,
    input  logic [CAL_APB_DATA_W-1:0] pwdata,
    input  logic [CAL_APB_STRB_W-1:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // protection level carries no meaning in this block
    input  logic [               2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [CAL_APB_DATA_W-1:0] prdata,
    output logic                      pready,
    output logic                      pslverr,

    // configuration
    output cal_cfg_t [           1:0] regs_cfg,
    output logic                      regs_active_bank,
    output logic                      regs_commit_ready,
    output logic                      regs_enable,
    output logic     [ CAL_LANES-1:0] regs_lane_en,
    output logic     [CAL_TOWERS-1:0] regs_tower_mask,

    // status and events
    input logic              align_xing_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the bank tag is used here
    input cal_xing_t         align_xing,
    /* verilator lint_on UNUSEDSIGNAL */
    input cal_align_status_t align_status,
    input cal_align_event_t  align_event,
    input logic              frame_done_valid,
    input cal_done_t         frame_done,

    // spy
    output logic                              regs_spy_freeze,
    output logic          [CAL_NUM_FLAGS-1:0] regs_spy_freeze_mask,
    output cal_spy_req_t                      regs_spy_req,
    /* verilator lint_off UNUSEDSIGNAL */
    // the spy answers in the cycle it is shown a request, so ready is not read
    input  cal_spy_resp_t                     spy_regs_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              spy_regs_frozen,

    output logic irq
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam logic [CAL_APB_DATA_W-1:0] ID_VALUE = 32'h5643_4A54;
  localparam int unsigned WORD_IDX_W = 7;  // word within a 512-byte page
  localparam int unsigned INFLIGHT_W = 7;
  localparam int unsigned COEF_IDX_W = 4;
  localparam int unsigned INDEX_W = 5;  // coefficient, counter or mask word
  localparam int unsigned NUM_COUNTERS = 7;
  localparam int unsigned LANE_EN0_W = CAL_APB_DATA_W;
  localparam int unsigned LANE_EN1_W = CAL_LANES - LANE_EN0_W;

  localparam int unsigned WORD_ID = 0;
  localparam int unsigned WORD_CTRL = 1;
  localparam int unsigned WORD_STATUS = 2;
  localparam int unsigned WORD_ERR = 3;
  localparam int unsigned WORD_IRQ_EN = 4;
  localparam int unsigned WORD_FREEZE_MASK = 6;
  localparam int unsigned WORD_LANE_ERR0 = 8;
  localparam int unsigned WORD_LANE_ERR1 = 9;
  localparam int unsigned WORD_NOT_READY0 = 10;
  localparam int unsigned WORD_NOT_READY1 = 11;
  localparam int unsigned WORD_LANE_EN0 = 12;
  localparam int unsigned WORD_LANE_EN1 = 13;
  localparam int unsigned WORD_MODE = 16;
  localparam int unsigned WORD_LATENCY = 18;
  localparam int unsigned WORD_RESTART_ID = 20;
  localparam int unsigned WORD_EG_SEED = 24;
  localparam int unsigned WORD_EG_HOE = 25;
  localparam int unsigned WORD_EG_ISO = 26;
  localparam int unsigned WORD_JET_SEED = 27;
  localparam int unsigned WORD_HT_THR = 28;
  localparam int unsigned WORD_COS = 32;
  localparam int unsigned WORD_SIN = 48;
  localparam int unsigned WORD_COUNTER = 64;

  localparam int unsigned CNT_FRAMES = 0;
  localparam int unsigned CNT_SYNC = 1;
  localparam int unsigned CNT_RECOVERY = 2;
  localparam int unsigned CNT_SATURATED = 3;
  localparam int unsigned CNT_EG_LOST = 4;
  localparam int unsigned CNT_JET_LOST = 5;
  localparam int unsigned CNT_DISCARD = 6;

  localparam logic [CAL_SPY_ADDR_W-1:0] SPY_CMD_WORD = 5'd16;

  localparam cal_cfg_t CFG_RESET = '{
      sin: '0,
      cos: '0,
      ht_thr: CAL_HT_THR_W'(60),
      jet_seed: CAL_BLOCK_W'(10),
      eg_iso: CAL_EG_ISO_W'(8),
      eg_hoe: CAL_EG_HOE_W'(4),
      eg_seed: CAL_EG_ET_W'(8),
      restart_id: '0,
      latency: CAL_LAT_W'(200),
      opmode: CAL_OP_NORMAL
  };

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CTRL,
    SEL_STATUS,
    SEL_ERR,
    SEL_IRQ_EN,
    SEL_FREEZE_MASK,
    SEL_LANE_ERR0,
    SEL_LANE_ERR1,
    SEL_NOT_READY0,
    SEL_NOT_READY1,
    SEL_LANE_EN0,
    SEL_LANE_EN1,
    SEL_MODE,
    SEL_LATENCY,
    SEL_RESTART_ID,
    SEL_EG_SEED,
    SEL_EG_HOE,
    SEL_EG_ISO,
    SEL_JET_SEED,
    SEL_HT_THR,
    SEL_COS,
    SEL_SIN,
    SEL_COUNTER,
    SEL_MASK,
    SEL_SPY
  } reg_sel_e;

  // ==========================================================================
  // State
  // ==========================================================================
  logic                                              enable_q;
  logic                                              freeze_q;
  logic                                              commit_pending_q;
  logic                                              commit_ready_q;
  logic                                              standby_empty_q;
  logic                                              active_bank_q;
  logic     [ CAL_NUM_FLAGS-1:0]                     err_q;
  logic     [ CAL_NUM_FLAGS-1:0]                     irq_en_q;
  logic     [ CAL_NUM_FLAGS-1:0]                     freeze_mask_q;
  logic     [     CAL_LANES-1:0]                     lane_en_q;
  logic     [CAL_MASK_WORDS-1:0][CAL_APB_DATA_W-1:0] mask_q;
  cal_cfg_t                                          shadow_q;
  cal_cfg_t [               1:0]                     bank_q;
  logic     [               1:0][    INFLIGHT_W-1:0] inflight_q;

  // transfer captured in its setup cycle
  logic                                              apb_busy_q;
  reg_sel_e                                          apb_sel_q;
  logic                                              apb_write_q;
  logic     [       INDEX_W-1:0]                     apb_index_q;
  logic     [CAL_APB_DATA_W-1:0]                     apb_wdata_q;
  logic                                              apb_spy_q;
  logic                                              reply_q;
  logic                                              reply_err_q;
  logic     [CAL_APB_DATA_W-1:0]                     spy_rdata_q;

  // ==========================================================================
  // Crossings in flight
  // ==========================================================================
  // A count of zero in cycle x means that every crossing of the bank had its
  // frame_done in x - 1 or earlier, so its last beat left by x - 2.
  logic     [               1:0][    INFLIGHT_W-1:0] inflight_next;
  logic                                              block_idle;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      inflight_next[bank] = inflight_q[bank] +
          INFLIGHT_W'(align_xing_valid && (align_xing.bank == 1'(bank))) -
          INFLIGHT_W'(frame_done_valid && (frame_done.bank == 1'(bank)));
    end
  end

  logic [1:0] inflight_zero_q;
  logic [1:0] inflight_one_q;
  logic [1:0] bank_drained;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q      <= '0;
      inflight_zero_q <= '1;
      inflight_one_q  <= '0;
    end else begin
      inflight_q <= inflight_next;
      for (int bank = 0; bank < 2; bank++) begin
        inflight_zero_q[bank] <= (inflight_next[bank] == '0);
        inflight_one_q[bank]  <= (inflight_next[bank] == INFLIGHT_W'(1));
      end
    end
  end

  // IDLE counts from the frame_done of the last crossing, the cycle after its
  // last beat, so it looks at the count after that cycle. The next count is
  // zero when it is zero now or one with a frame_done of the bank, because
  // IDLE already excludes a pop and a frame_done needs a crossing in flight.
  // This keeps the count adder off the static register enables.
  for (genvar bank = 0; bank < 2; bank++) begin : g_drained
    assign bank_drained[bank] = inflight_zero_q[bank] ||
        (inflight_one_q[bank] && frame_done_valid && (frame_done.bank == 1'(bank)));
  end

  assign block_idle = !enable_q && align_status.idle && !align_xing_valid && (&bank_drained);

  // ==========================================================================
  // Address decode
  // ==========================================================================
  logic                      aligned;
  logic                      in_page;
  logic                      in_mask;
  logic                      in_spy;
  logic     [WORD_IDX_W-1:0] word_index;
  reg_sel_e                  addr_sel;

  assign aligned = (paddr[1:0] == 2'b00);
  assign word_index = paddr[WORD_IDX_W+1:2];
  assign in_page = aligned && (paddr[15:9] == 7'd0);
  assign in_mask = aligned && (paddr[15:9] == 7'd1) && (word_index < WORD_IDX_W'(CAL_MASK_WORDS));
  assign in_spy = aligned && (paddr[15:7] == 9'h100) &&
      ((paddr[6:2] < 5'(CAL_SPY_BUF_WORDS)) || (paddr[6:2] == SPY_CMD_WORD));

  always_comb begin
    addr_sel = SEL_NONE;
    if (in_page) begin
      unique case (word_index)
        7'(WORD_ID):          addr_sel = SEL_ID;
        7'(WORD_CTRL):        addr_sel = SEL_CTRL;
        7'(WORD_STATUS):      addr_sel = SEL_STATUS;
        7'(WORD_ERR):         addr_sel = SEL_ERR;
        7'(WORD_IRQ_EN):      addr_sel = SEL_IRQ_EN;
        7'(WORD_FREEZE_MASK): addr_sel = SEL_FREEZE_MASK;
        7'(WORD_LANE_ERR0):   addr_sel = SEL_LANE_ERR0;
        7'(WORD_LANE_ERR1):   addr_sel = SEL_LANE_ERR1;
        7'(WORD_NOT_READY0):  addr_sel = SEL_NOT_READY0;
        7'(WORD_NOT_READY1):  addr_sel = SEL_NOT_READY1;
        7'(WORD_LANE_EN0):    addr_sel = SEL_LANE_EN0;
        7'(WORD_LANE_EN1):    addr_sel = SEL_LANE_EN1;
        7'(WORD_MODE):        addr_sel = SEL_MODE;
        7'(WORD_LATENCY):     addr_sel = SEL_LATENCY;
        7'(WORD_RESTART_ID):  addr_sel = SEL_RESTART_ID;
        7'(WORD_EG_SEED):     addr_sel = SEL_EG_SEED;
        7'(WORD_EG_HOE):      addr_sel = SEL_EG_HOE;
        7'(WORD_EG_ISO):      addr_sel = SEL_EG_ISO;
        7'(WORD_JET_SEED):    addr_sel = SEL_JET_SEED;
        7'(WORD_HT_THR):      addr_sel = SEL_HT_THR;
        default: begin
          if (word_index[6:4] == 3'(WORD_COS >> 4)) begin
            addr_sel = SEL_COS;
          end else if (word_index[6:4] == 3'(WORD_SIN >> 4)) begin
            addr_sel = SEL_SIN;
          end else if ((word_index >= 7'(WORD_COUNTER)) &&
                       (word_index < 7'(WORD_COUNTER + NUM_COUNTERS))) begin
            addr_sel = SEL_COUNTER;
          end
        end
      endcase
    end
    if (in_mask) begin
      addr_sel = SEL_MASK;
    end
    if (in_spy) begin
      addr_sel = SEL_SPY;
    end
  end

  // ==========================================================================
  // Refusals
  // ==========================================================================
  // The checks see the pending state that the access cycle will see, because
  // a commit applied in the setup cycle clears it before the write lands.
  logic commit_apply;
  logic commit_pending_next;
  logic read_only;
  logic shadow_sel;
  logic static_sel;
  logic range_err;
  logic write_err;
  logic access_err;
  logic spy_accept;

  assign commit_pending_next = commit_pending_q && !commit_apply;

  assign read_only = (addr_sel == SEL_ID) || (addr_sel == SEL_STATUS) ||
      (addr_sel == SEL_LANE_ERR0) || (addr_sel == SEL_LANE_ERR1) ||
      (addr_sel == SEL_NOT_READY0) || (addr_sel == SEL_NOT_READY1);
  assign shadow_sel = (addr_sel >= SEL_MODE) && (addr_sel <= SEL_SIN);
  assign static_sel = (addr_sel == SEL_LANE_EN0) || (addr_sel == SEL_LANE_EN1) ||
      (addr_sel == SEL_MASK);

  assign range_err = ((addr_sel == SEL_MODE) && (pwdata[5:4] == 2'd3)) ||
      ((addr_sel == SEL_LATENCY) &&
       ((pwdata < CAL_APB_DATA_W'(CAL_LAT_MIN)) || (pwdata > CAL_APB_DATA_W'(CAL_LAT_MAX))));

  // A static write is judged against IDLE in its access cycle (static_err).
  assign write_err = (pstrb != '1) || read_only || range_err ||
      ((addr_sel == SEL_CTRL) && pwdata[1] && commit_pending_next) ||
      (shadow_sel && commit_pending_next);

  assign access_err = (addr_sel == SEL_NONE) || (pwrite && write_err);

  // The spy judges its own window, except for the strobes.
  assign spy_accept = in_spy && !(pwrite && (pstrb != '1));

  // ==========================================================================
  // Read data
  // ==========================================================================
  logic [  NUM_COUNTERS-1:0][CAL_APB_DATA_W-1:0] cnt_value;
  logic [CAL_APB_DATA_W-1:0]                     status_word;
  logic [CAL_APB_DATA_W-1:0]                     read_data;
  logic [    COEF_IDX_W-1:0]                     coef_index;
  logic [               1:0][CAL_APB_DATA_W-1:0] lane_err_words;
  logic [               1:0][CAL_APB_DATA_W-1:0] not_ready_words;
  logic [               1:0][CAL_APB_DATA_W-1:0] lane_en_words;

  assign status_word = {
    17'd0,
    align_status.last_id,
    spy_regs_frozen,
    align_status.injecting,
    active_bank_q,
    block_idle,
    1'b0,
    commit_pending_q,
    align_status.hunting,
    align_status.reading
  };

  assign coef_index = apb_index_q[COEF_IDX_W-1:0];
  assign lane_err_words = (2 * CAL_APB_DATA_W)'(align_status.lane_err);
  assign not_ready_words = (2 * CAL_APB_DATA_W)'(align_status.lane_not_ready);
  assign lane_en_words = (2 * CAL_APB_DATA_W)'(lane_en_q);

  // The mux selects with the captured address in the access cycle, so that a
  // read returns the value of that cycle.
  always_comb begin
    read_data = '0;
    unique case (apb_sel_q)
      SEL_ID:          read_data = ID_VALUE;
      SEL_CTRL:        read_data = {28'd0, freeze_q, 2'b00, enable_q};
      SEL_STATUS:      read_data = status_word;
      SEL_ERR:         read_data = CAL_APB_DATA_W'(err_q);
      SEL_IRQ_EN:      read_data = CAL_APB_DATA_W'(irq_en_q);
      SEL_FREEZE_MASK: read_data = CAL_APB_DATA_W'(freeze_mask_q);
      SEL_LANE_ERR0:   read_data = lane_err_words[0];
      SEL_LANE_ERR1:   read_data = lane_err_words[1];
      SEL_NOT_READY0:  read_data = not_ready_words[0];
      SEL_NOT_READY1:  read_data = not_ready_words[1];
      SEL_LANE_EN0:    read_data = lane_en_words[0];
      SEL_LANE_EN1:    read_data = lane_en_words[1];
      SEL_MODE:        read_data = {26'd0, shadow_q.opmode, 4'd0};
      SEL_LATENCY:     read_data = CAL_APB_DATA_W'(shadow_q.latency);
      SEL_RESTART_ID:  read_data = CAL_APB_DATA_W'(shadow_q.restart_id);
      SEL_EG_SEED:     read_data = CAL_APB_DATA_W'(shadow_q.eg_seed);
      SEL_EG_HOE:      read_data = CAL_APB_DATA_W'(shadow_q.eg_hoe);
      SEL_EG_ISO:      read_data = CAL_APB_DATA_W'(shadow_q.eg_iso);
      SEL_JET_SEED:    read_data = CAL_APB_DATA_W'(shadow_q.jet_seed);
      SEL_HT_THR:      read_data = CAL_APB_DATA_W'(shadow_q.ht_thr);
      SEL_COS:         read_data = CAL_APB_DATA_W'(shadow_q.cos[coef_index]);
      SEL_SIN:         read_data = CAL_APB_DATA_W'(shadow_q.sin[coef_index]);
      default:         read_data = '0;
    endcase
    for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
      if ((apb_sel_q == SEL_COUNTER) && (apb_index_q[2:0] == 3'(counter))) begin
        read_data = cnt_value[counter];
      end
    end
    for (int word = 0; word < CAL_MASK_WORDS; word++) begin
      if ((apb_sel_q == SEL_MASK) && (apb_index_q == INDEX_W'(word))) begin
        read_data = mask_q[word];
      end
    end
    if (!reply_q || apb_write_q || apb_spy_q) begin
      read_data = '0;
    end
  end

  // ==========================================================================
  // APB transfer
  // ==========================================================================
  // A transfer is captured in its setup cycle. A register transfer is answered
  // in the next cycle, which is its access cycle, with read data and the IDLE
  // check of a static write formed there from flops. A spy window access takes
  // one wait state: the spy answers from the captured fields in the first
  // cycle of the access phase, the answer is loaded into reply flops, and the
  // access is taken in the next cycle, its access cycle. No APB output then
  // depends on psel or penable.
  logic apb_start;
  logic spy_look;
  logic spy_refused;
  logic wr_en;

  assign apb_start = psel && !apb_busy_q;
  assign spy_look = apb_spy_q && !reply_q;
  // A register reply is only ever high in the access phase of its transfer,
  // so the late psel and penable are kept off the register enables. The IDLE
  // refusal of a static write is left to the static registers, so that the
  // late block_idle stays off the enables of every other register.
  assign wr_en = reply_q && apb_write_q && !reply_err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_busy_q  <= 1'b0;
      apb_spy_q   <= 1'b0;
      apb_sel_q   <= SEL_NONE;
      apb_write_q <= 1'b0;
      apb_index_q <= '0;
      apb_wdata_q <= '0;
      reply_q     <= 1'b0;
      reply_err_q <= 1'b0;
    end else begin
      if (apb_start) begin
        apb_busy_q  <= 1'b1;
        apb_spy_q   <= spy_accept;
        apb_sel_q   <= addr_sel;
        apb_write_q <= pwrite;
        apb_index_q <= word_index[INDEX_W-1:0];
        apb_wdata_q <= pwdata;
        reply_q     <= !spy_accept;
        reply_err_q <= !spy_accept && access_err;
      end else if (spy_look) begin
        reply_q     <= 1'b1;
        reply_err_q <= spy_refused;
      end else if (reply_q) begin
        apb_busy_q  <= 1'b0;
        apb_spy_q   <= 1'b0;
        reply_q     <= 1'b0;
        reply_err_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spy_rdata_q <= '0;
    end else if (spy_look || reply_q) begin
      spy_rdata_q <= (spy_look && !apb_write_q) ? spy_regs_resp.data : '0;
    end
  end

  logic apb_static_q;
  logic static_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_static_q <= 1'b0;
    end else if (apb_start) begin
      apb_static_q <= pwrite && static_sel;
    end
  end

  assign static_err = reply_q && apb_static_q && !block_idle;

  assign pready = reply_q;
  assign pslverr = reply_err_q || static_err;
  assign prdata = read_data | spy_rdata_q;

  // The spy is shown the captured fields for the whole transfer and takes the
  // access when valid is high, in the access cycle.
  assign regs_spy_req.valid = apb_spy_q && reply_q;
  assign regs_spy_req.write = apb_write_q;
  assign regs_spy_req.addr = CAL_SPY_ADDR_W'(apb_index_q);
  assign regs_spy_req.data = apb_wdata_q;

  // ==========================================================================
  // Control registers
  // ==========================================================================
  // The register file owns CTRL.FREEZE and sets it when a finished frame
  // carries a flag of FREEZE_MASK. The spy follows regs_spy_freeze alone, so
  // a pop is recorded exactly when FREEZE reads clear in its cycle.
  logic wr_ctrl;
  logic wr_err;
  logic wr_irq_en;
  logic freeze_hit;

  assign wr_ctrl = wr_en && (apb_sel_q == SEL_CTRL);
  assign wr_err = wr_en && (apb_sel_q == SEL_ERR);
  assign wr_irq_en = wr_en && (apb_sel_q == SEL_IRQ_EN);
  assign freeze_hit = frame_done_valid && ((frame_done.flags & freeze_mask_q) != '0);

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
      freeze_mask_q <= '0;
    end else begin
      if (wr_irq_en) begin
        irq_en_q <= apb_wdata_q[CAL_NUM_FLAGS-1:0];
      end
      if (wr_en && (apb_sel_q == SEL_FREEZE_MASK)) begin
        freeze_mask_q <= apb_wdata_q[CAL_NUM_FLAGS-1:0];
      end
    end
  end

  // sticky errors
  logic [CAL_NUM_FLAGS-1:0] err_set;
  logic [CAL_NUM_FLAGS-1:0] err_clear;
  logic [CAL_NUM_FLAGS-1:0] err_next;
  logic [CAL_NUM_FLAGS-1:0] irq_en_next;
  logic                     irq_q;

  assign err_set     = frame_done_valid ? frame_done.flags : '0;
  assign err_clear   = wr_err ? apb_wdata_q[CAL_NUM_FLAGS-1:0] : '0;
  assign err_next    = (err_q & ~err_clear) | err_set;
  assign irq_en_next = wr_irq_en ? apb_wdata_q[CAL_NUM_FLAGS-1:0] : irq_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else if (wr_err || frame_done_valid) begin
      err_q <= err_next;
    end
  end

  // The interrupt follows the next ERR and IRQ_EN, so that it changes in the
  // same cycle as the registers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(err_next & irq_en_next);
    end
  end

  assign irq = irq_q;

  // ==========================================================================
  // Static registers
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_en_q <= '1;
      mask_q    <= '0;
    end else if (wr_en && !static_err) begin
      if (apb_sel_q == SEL_LANE_EN0) begin
        lane_en_q[LANE_EN0_W-1:0] <= apb_wdata_q;
      end
      if (apb_sel_q == SEL_LANE_EN1) begin
        lane_en_q[CAL_LANES-1:LANE_EN0_W] <= apb_wdata_q[LANE_EN1_W-1:0];
      end
      for (int word = 0; word < CAL_MASK_WORDS; word++) begin
        if ((apb_sel_q == SEL_MASK) && (apb_index_q == INDEX_W'(word))) begin
          mask_q[word] <= apb_wdata_q;
        end
      end
    end
  end

  // ==========================================================================
  // Shadow registers
  // ==========================================================================
  logic [COEF_IDX_W-1:0] wr_coef_index;

  assign wr_coef_index = apb_index_q[COEF_IDX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= CFG_RESET;
    end else if (wr_en) begin
      unique case (apb_sel_q)
        SEL_MODE:       shadow_q.opmode <= cal_opmode_e'(apb_wdata_q[5:4]);
        SEL_LATENCY:    shadow_q.latency <= apb_wdata_q[CAL_LAT_W-1:0];
        SEL_RESTART_ID: shadow_q.restart_id <= apb_wdata_q[CAL_ID_W-1:0];
        SEL_EG_SEED:    shadow_q.eg_seed <= apb_wdata_q[CAL_EG_ET_W-1:0];
        SEL_EG_HOE:     shadow_q.eg_hoe <= apb_wdata_q[CAL_EG_HOE_W-1:0];
        SEL_EG_ISO:     shadow_q.eg_iso <= apb_wdata_q[CAL_EG_ISO_W-1:0];
        SEL_JET_SEED:   shadow_q.jet_seed <= apb_wdata_q[CAL_BLOCK_W-1:0];
        SEL_HT_THR:     shadow_q.ht_thr <= apb_wdata_q[CAL_HT_THR_W-1:0];
        SEL_COS:        shadow_q.cos[wr_coef_index] <= apb_wdata_q[CAL_COEF_W-1:0];
        SEL_SIN:        shadow_q.sin[wr_coef_index] <= apb_wdata_q[CAL_COEF_W-1:0];
        default:        ;
      endcase
    end
  end

  // ==========================================================================
  // Commit
  // ==========================================================================
  // The shadow is copied into the standby bank as soon as that bank is empty,
  // so that regs_cfg leaves flops and already holds the shadow values in the
  // pop cycle that takes the commit. Nothing reads an empty bank. While
  // enable_q is clear no pop can happen, so a commit without a pop does not
  // wait for the alignment unit's idle flag, which rises a cycle after
  // enable_q clears.
  logic self_apply;
  logic pop;
  logic active_bank_next;
  logic standby_copy;
  logic standby_empty_next;
  logic commit_armed_next;

  assign pop = align_xing_valid || align_event.discard;
  assign self_apply = commit_pending_q && standby_empty_q && !pop && !align_event.commit &&
      (!enable_q || align_status.idle || align_status.hunting);
  assign commit_apply = align_event.commit || self_apply;

  assign active_bank_next = active_bank_q ^ commit_apply;
  assign standby_copy = commit_pending_q && (inflight_next[!active_bank_q] == '0);
  assign standby_empty_next = (inflight_next[!active_bank_next] == '0);
  assign commit_armed_next = commit_pending_q && !commit_apply;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending_q <= 1'b0;
      commit_ready_q   <= 1'b0;
      standby_empty_q  <= 1'b1;
      active_bank_q    <= 1'b0;
    end else begin
      if (commit_apply) begin
        commit_pending_q <= 1'b0;
      end else if (wr_ctrl && apb_wdata_q[1]) begin
        commit_pending_q <= 1'b1;
      end
      commit_ready_q  <= commit_armed_next && standby_empty_next;
      standby_empty_q <= standby_empty_next;
      active_bank_q   <= active_bank_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= {CFG_RESET, CFG_RESET};
    end else if (standby_copy) begin
      bank_q[!active_bank_q] <= shadow_q;
    end
  end

  assign regs_cfg             = bank_q;
  assign regs_active_bank     = active_bank_q;
  assign regs_commit_ready    = commit_ready_q;
  assign regs_enable          = enable_q;
  assign regs_lane_en         = lane_en_q;
  assign regs_tower_mask      = mask_q;
  assign regs_spy_freeze      = freeze_q;
  assign regs_spy_freeze_mask = freeze_mask_q;

  // ==========================================================================
  // Spy command check
  // ==========================================================================
  // The reply of a command write is loaded one cycle before its access cycle,
  // so the busy state of that cycle is formed here from the next values of
  // the flops behind it. The spy forecasts its own row write, fetch and
  // frame state in spy_regs_resp.err, and the register file adds the mode of
  // the active bank and FREEZE. A commit that applies now makes the standby
  // bank active in the next cycle, holding the shadow if it is copied now.
  cal_opmode_e opmode_next;
  logic        freeze_next;
  logic        spy_mode_next;
  logic        inject_mode_next;
  logic        in_mode_busy_next;
  logic        out_mode_busy_next;
  logic        spy_cmd_write;

  always_comb begin
    opmode_next = bank_q[active_bank_q].opmode;
    if (commit_apply) begin
      opmode_next = standby_copy ? shadow_q.opmode : bank_q[!active_bank_q].opmode;
    end
  end

  assign freeze_next = freeze_hit || (wr_ctrl ? apb_wdata_q[3] : freeze_q);
  assign spy_mode_next = (opmode_next == CAL_OP_SPY);
  assign inject_mode_next = (opmode_next == CAL_OP_INJECT);
  assign in_mode_busy_next = (spy_mode_next && !freeze_next) || inject_mode_next;
  assign out_mode_busy_next = (spy_mode_next || inject_mode_next) && !freeze_next;

  assign spy_cmd_write = apb_write_q && (apb_index_q == INDEX_W'(SPY_CMD_WORD));
  assign spy_refused = spy_regs_resp.err || (spy_cmd_write &&
      (apb_wdata_q[16] ? out_mode_busy_next : in_mode_busy_next));

  // ==========================================================================
  // Event counters
  // ==========================================================================
  // frame_done already comes in the cycle after the last beat, where frames
  // are counted. Pop events are registered once to land in the cycle after
  // the pop. A clear in that cycle wins over the event. An error pop in the
  // access cycle that clears ENABLE starts no hunting, so it is no recovery.
  logic [NUM_COUNTERS-1:0] cnt_incr;
  logic [NUM_COUNTERS-1:0] cnt_clear;
  logic                    recovery_q;
  logic                    discard_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recovery_q <= 1'b0;
      discard_q  <= 1'b0;
    end else begin
      recovery_q <= align_event.recovery;
      discard_q  <= align_event.discard;
    end
  end

  assign cnt_incr[CNT_FRAMES] = frame_done_valid;
  assign cnt_incr[CNT_SYNC] = frame_done_valid && frame_done.flags[CAL_FLAG_SYNC];
  assign cnt_incr[CNT_RECOVERY] = recovery_q && enable_q;
  assign cnt_incr[CNT_SATURATED] = frame_done_valid && frame_done.flags[CAL_FLAG_SATURATED];
  assign cnt_incr[CNT_EG_LOST] = frame_done_valid && frame_done.flags[CAL_FLAG_EG_LOST];
  assign cnt_incr[CNT_JET_LOST] = frame_done_valid && frame_done.flags[CAL_FLAG_JET_LOST];
  assign cnt_incr[CNT_DISCARD] = discard_q;

  // A counter write is decoded in the setup cycle into a clear flop that is
  // high in the access cycle only, because the clear reaches every bit of
  // the counter.
  logic [NUM_COUNTERS-1:0] cnt_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_clear_q <= '0;
    end else if (apb_start || reply_q) begin
      for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
        cnt_clear_q[counter] <= apb_start && pwrite && !access_err &&
            (addr_sel == SEL_COUNTER) && (word_index[2:0] == 3'(counter));
      end
    end
  end

  assign cnt_clear = cnt_clear_q;

  for (genvar counter = 0; counter < NUM_COUNTERS; counter++) begin : g_counter
    vmt_cal_regs_counter #(
        .COUNT_W(CAL_CNT_W)
    ) u_counter (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(cnt_clear[counter]),
        .incr (cnt_incr[counter]),
        .count(cnt_value[counter])
    );
  end

endmodule
