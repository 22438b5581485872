// ============================================================================
// vmt_pix_bx.sv
// Strobe check, crossing counters, ring and broadcast
// ============================================================================

module vmt_pix_bx
  import vmt_pix_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    // sampled in the strobe cycle S
    input  logic                                     bx_strobe,
    input  logic                                     trig,
    input  logic                                     bcr,
    input  logic                                     ecr,
    input  pix_config_t                              regs_bx_config,
    // one cycle a command, commands at least two cycles apart
    input  pix_mask_cmd_t                            regs_bx_mask,
    // S, combinational: the applied strobe takes inj_start
    output logic                                     bx_regs_inj_taken,
    // S, combinational: bx_strobe of a strobe that is applied
    output logic                                     bx_column_capture,
    // S + 5 for the strobe fields, accept and tag included. A mask command
    // given in cycle M leaves in M + 4, or in M + 5 when the strobe of M - 1
    // was applied, so that it never shares an entry with an applied strobe.
    output pix_bcast_t                               bx_column_bcast,
    // S + 3, one cycle per applied strobe, from flops
    output pix_bx_trig_t                             bx_trigger_req,
    // expected in S + 4
    input  pix_trig_grant_t                          trigger_bx_grant,
    input  pix_column_count_t [     PIX_COLUMNS-1:0] column_bx_count,
    input  logic              [     PIX_COLUMNS-1:0] column_bx_busy,
    // S + 1, one cycle for an early or a late strobe
    output logic                                     bx_regs_strobe_err,
    // two cycles after the column counts of an applied strobe, one cycle
    output logic              [PIX_LOST_COUNT_W-1:0] bx_regs_hits_lost,
    // from a flop, high from S + 1 after a strobe with ENABLE for at least
    // BUSY_HOLD cycles, and while a column is busy
    output logic                                     bx_regs_busy
);

  localparam int unsigned RING_W = $bits(pix_ring_t);
  localparam int unsigned PENDING_DEPTH = 4;
  localparam int unsigned PENDING_PTR_W = $clog2(PENDING_DEPTH);
  localparam int unsigned PENDING_COUNT_W = $clog2(PENDING_DEPTH + 1);
  localparam int unsigned BUSY_HOLD = 16;
  localparam int unsigned HOLD_W = $clog2(BUSY_HOLD + 1);
  localparam logic [PIX_GAP_W-1:0] GAP_NOMINAL = PIX_GAP_W'(PIX_XING_CYCLES);
  localparam logic [PIX_GAP_W-1:0] GAP_MAX = '1;

  // ==========================================================================
  // Strobe spacing
  // ==========================================================================
  // gap_q counts the cycles since the last applied strobe and rests at its
  // maximum, where reset leaves it, because the first strobe is unchecked.
  // apply_ok_q is registered so that the capture is one gate from bx_strobe.
  logic                 started_q;
  logic [PIX_GAP_W-1:0] gap_q;
  logic [PIX_GAP_W-1:0] gap_next;
  logic                 apply_ok_q;
  logic                 early_seen_q;
  logic                 apply;
  logic                 early;
  logic                 late;

  assign apply = bx_strobe && apply_ok_q;
  assign early = bx_strobe && !apply_ok_q;
  assign late  = apply && started_q && (gap_q > GAP_NOMINAL);

  always_comb begin
    if (apply) begin
      gap_next = PIX_GAP_W'(1);
    end else if (gap_q == GAP_MAX) begin
      gap_next = GAP_MAX;
    end else begin
      gap_next = gap_q + PIX_GAP_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q  <= 1'b0;
      gap_q      <= GAP_MAX;
      apply_ok_q <= 1'b1;
    end else begin
      if (apply) begin
        started_q <= 1'b1;
      end
      gap_q      <= gap_next;
      apply_ok_q <= gap_next >= GAP_NOMINAL;
    end
  end

  // an early strobe is reported with the next applied one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_seen_q <= 1'b0;
    end else if (apply || early) begin
      early_seen_q <= early;
    end
  end

  logic strobe_err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_err_q <= 1'b0;
    end else begin
      strobe_err_q <= early || late;
    end
  end

  assign bx_column_capture  = apply;
  assign bx_regs_inj_taken  = apply && regs_bx_config.inj_start;
  assign bx_regs_strobe_err = strobe_err_q;

  // ==========================================================================
  // Tick and stage 1
  // ==========================================================================
  logic [PIX_TICK_W-1:0] tick_q;
  logic [PIX_BCID_W-1:0] bcid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q <= '0;
    end else if (apply) begin
      tick_q <= tick_q + PIX_TICK_W'(1);
    end
  end

  logic                       strobe_s1;
  logic                       trig_s1;
  logic                       ecr_s1;
  logic                       err_s1;
  logic                       enable_s1;
  logic                       inj_start_s1;
  logic                       inj_trig_s1;
  logic [PIX_INJ_WIDTH_W-1:0] inj_width_s1;
  logic [     PIX_TICK_W-1:0] tick_s1;
  logic [     PIX_TICK_W-1:0] expiry_s1;
  logic [     PIX_BCID_W-1:0] bcid_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_s1 <= 1'b0;
      trig_s1   <= 1'b0;
      ecr_s1    <= 1'b0;
      err_s1    <= 1'b0;
      enable_s1 <= 1'b0;
      inj_start_s1 <= 1'b0;
      inj_trig_s1 <= 1'b0;
      inj_width_s1 <= '0;
      tick_s1   <= '0;
      expiry_s1 <= '0;
      bcid_s1   <= '0;
    end else begin
      strobe_s1 <= apply;
      if (apply) begin
        trig_s1   <= trig && regs_bx_config.trig_en;
        ecr_s1    <= ecr;
        err_s1    <= late || early_seen_q;
        enable_s1 <= regs_bx_config.enable;
        inj_start_s1 <= regs_bx_config.inj_start;
        inj_trig_s1 <= regs_bx_config.inj_trig;
        inj_width_s1 <= regs_bx_config.inj_width;
        tick_s1   <= tick_q;
        expiry_s1 <= tick_q - regs_bx_config.latency;
        bcid_s1   <= bcr ? '0 : bcid_q;
      end
    end
  end

  // the next crossing's BCID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcid_q <= '0;
    end else if (strobe_s1) begin
      bcid_q <= bcid_s1 + PIX_BCID_W'(1);
    end
  end

  // ==========================================================================
  // Injection sequencer
  // ==========================================================================
  // inj_left_q holds the pulse crossings still to come after this one. A
  // start while a pulse runs loads the width again.
  logic [PIX_INJ_WIDTH_W-1:0] inj_left_q;
  logic inject_s1;

  assign inject_s1 = strobe_s1 && (inj_start_s1 || (inj_left_q != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_left_q <= '0;
    end else if (strobe_s1) begin
      if (inj_start_s1) begin
        inj_left_q <= inj_width_s1 - PIX_INJ_WIDTH_W'(1);
      end else if (inj_left_q != '0) begin
        inj_left_q <= inj_left_q - PIX_INJ_WIDTH_W'(1);
      end
    end
  end

  // ==========================================================================
  // Crossing ring
  // ==========================================================================
  // The single port reads entry t - L in stage 1 of each applied strobe and
  // writes entry t once the crossing's lost bit is back from the columns. A
  // write waits one cycle where it meets a read, which comes at most once
  // in ten cycles.
  logic                           ring_en;
  logic                           ring_we;
  logic      [    PIX_TICK_W-1:0] ring_addr;
  pix_ring_t                      ring_wdata;
  logic      [        RING_W-1:0] ring_rdata;
  logic      [PIX_RING_DEPTH-1:0] ring_valid_q;
  logic                           ring_read_valid_s2;

  logic                           write_pending_q;
  logic      [    PIX_TICK_W-1:0] write_addr_q;
  pix_ring_t                      write_data_q;
  logic                           write_go;

  assign write_go   = write_pending_q && !strobe_s1;
  assign ring_en    = strobe_s1 || write_pending_q;
  assign ring_we    = !strobe_s1;
  assign ring_addr  = strobe_s1 ? expiry_s1 : write_addr_q;
  assign ring_wdata = write_data_q;

  vmt_ram_sp #(
      .DEPTH(PIX_RING_DEPTH),
      .WIDTH(RING_W),
      .MACRO("256x32"),
      .HOLD (1'b0)
  ) u_ring (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ring_en),
      .we   (ring_we),
      .addr (ring_addr),
      .wdata(ring_wdata),
      .rdata(ring_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_valid_q <= '0;
    end else if (write_go) begin
      ring_valid_q[write_addr_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_read_valid_s2 <= 1'b0;
    end else if (strobe_s1) begin
      ring_read_valid_s2 <= ring_valid_q[expiry_s1];
    end
  end

  // ==========================================================================
  // Crossings waiting for their lost bit
  // ==========================================================================
  typedef struct packed {
    logic [PIX_TICK_W-1:0] tick;
    logic [PIX_BCID_W-1:0] bcid;
    logic                  injected;
    logic                  inj_trig;
  } waiting_t;

  waiting_t [  PENDING_DEPTH-1:0] waiting_mem;
  logic     [  PENDING_PTR_W-1:0] waiting_write_q;
  logic     [  PENDING_PTR_W-1:0] waiting_read_q;
  logic     [PENDING_COUNT_W-1:0] waiting_count_q;
  waiting_t                       waiting_head;
  logic                           waiting_push;
  logic                           waiting_pop;
  logic                           lost_valid_s2;
  logic                           lost_any_s2;

  assign waiting_push = strobe_s1 && (waiting_count_q != PENDING_COUNT_W'(PENDING_DEPTH));
  assign waiting_pop  = lost_valid_s2 && (waiting_count_q != '0);
  assign waiting_head = waiting_mem[waiting_read_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_write_q <= '0;
      waiting_read_q  <= '0;
      waiting_count_q <= '0;
    end else begin
      if (waiting_push) begin
        waiting_write_q <= waiting_write_q + PENDING_PTR_W'(1);
      end
      if (waiting_pop) begin
        waiting_read_q <= waiting_read_q + PENDING_PTR_W'(1);
      end
      if (waiting_push != waiting_pop) begin
        waiting_count_q <= waiting_push ? waiting_count_q + PENDING_COUNT_W'(1) :
            waiting_count_q - PENDING_COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (waiting_push) begin
      waiting_mem[waiting_write_q] <= '{
          tick: tick_s1,
          bcid: bcid_s1,
          injected: inj_start_s1,
          inj_trig: inj_start_s1 && inj_trig_s1
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pending_q <= 1'b0;
      write_addr_q    <= '0;
      write_data_q    <= '0;
    end else begin
      if (waiting_pop) begin
        write_pending_q <= 1'b1;
        write_addr_q <= waiting_head.tick;
        write_data_q <= '{
            bcid: waiting_head.bcid,
            lost: lost_any_s2,
            injected: waiting_head.injected,
            inj_trig: waiting_head.inj_trig
        };
      end else if (write_go) begin
        write_pending_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Lost hits of the columns
  // ==========================================================================
  logic                                                lost_valid_s1;
  logic [     PIX_COLUMNS-1:0][PIX_COLUMN_COUNT_W-1:0] lost_s1;
  logic [PIX_LOST_COUNT_W-1:0]                         lost_sum;
  logic [PIX_LOST_COUNT_W-1:0]                         hits_lost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_valid_s1 <= 1'b0;
      lost_s1       <= '0;
    end else begin
      lost_valid_s1 <= column_bx_count[0].valid;
      if (column_bx_count[0].valid) begin
        for (int column = 0; column < PIX_COLUMNS; column++) begin
          lost_s1[column] <= column_bx_count[column].lost;
        end
      end
    end
  end

  always_comb begin
    lost_sum = '0;
    for (int column = 0; column < PIX_COLUMNS; column++) begin
      lost_sum = lost_sum + PIX_LOST_COUNT_W'(lost_s1[column]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_valid_s2 <= 1'b0;
      lost_any_s2   <= 1'b0;
      hits_lost_q   <= '0;
    end else begin
      lost_valid_s2 <= lost_valid_s1;
      lost_any_s2   <= lost_valid_s1 && (lost_s1 != '0);
      hits_lost_q   <= lost_valid_s1 ? lost_sum : '0;
    end
  end

  assign bx_regs_hits_lost = hits_lost_q;

  // ==========================================================================
  // Stages 2 to 4
  // ==========================================================================
  typedef struct packed {
    logic                  strobe;
    logic [PIX_TICK_W-1:0] tick;
    logic [PIX_TICK_W-1:0] expiry;
    logic                  enable;
    logic                  inject;
  } xing_t;

  xing_t xing_s2;
  xing_t xing_s3;
  xing_t xing_s4;
  logic  trig_s2;
  logic  ecr_s2;
  logic  err_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xing_s2 <= '0;
      trig_s2 <= 1'b0;
      ecr_s2  <= 1'b0;
      err_s2  <= 1'b0;
    end else begin
      xing_s2.strobe <= strobe_s1;
      if (strobe_s1) begin
        xing_s2.tick   <= tick_s1;
        xing_s2.expiry <= expiry_s1;
        xing_s2.enable <= enable_s1;
        xing_s2.inject <= inject_s1;
        trig_s2        <= trig_s1;
        ecr_s2         <= ecr_s1;
        err_s2         <= err_s1;
      end
    end
  end

  // trigger request, with the ring entry of crossing t - L
  pix_ring_t    ring_entry;
  pix_bx_trig_t req_q;

  assign ring_entry = ring_read_valid_s2 ? pix_ring_t'(ring_rdata) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else if (xing_s2.strobe) begin
      req_q <= '{
          strobe: 1'b1,
          trigger: trig_s2 || ring_entry.inj_trig,
          ecr: ecr_s2,
          strobe_err: err_s2,
          ring: ring_entry
      };
    end else begin
      req_q <= '0;
    end
  end

  assign bx_trigger_req = req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xing_s3 <= '0;
      xing_s4 <= '0;
    end else begin
      xing_s3.strobe <= xing_s2.strobe;
      xing_s4.strobe <= xing_s3.strobe;
      if (xing_s2.strobe) begin
        xing_s3 <= xing_s2;
      end
      if (xing_s3.strobe) begin
        xing_s4 <= xing_s3;
      end
    end
  end

  // ==========================================================================
  // Mask commands
  // ==========================================================================
  // A command joins stage 2, beside the strobe sampled in the cycle before
  // it, unless that strobe was applied. It then joins stage 1, beside a
  // strobe that is early for certain. Either way it reaches the regions
  // after every strobe sampled up to its transfer and before the next one.
  pix_mask_cmd_t mask_s1;
  pix_mask_cmd_t mask_s2;
  pix_mask_cmd_t mask_s3;
  pix_mask_cmd_t mask_s4;
  logic          mask_given;
  logic          mask_early;

  assign mask_given = regs_bx_mask.write || regs_bx_mask.read;
  assign mask_early = mask_given && strobe_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_s1 <= '0;
      mask_s2 <= '0;
      mask_s3 <= '0;
      mask_s4 <= '0;
    end else begin
      mask_s1 <= mask_early ? regs_bx_mask : '0;
      mask_s2 <= (mask_given && !mask_early) ? regs_bx_mask : mask_s1;
      mask_s3 <= mask_s2;
      mask_s4 <= mask_s3;
    end
  end

  // ==========================================================================
  // Broadcast
  // ==========================================================================
  pix_bcast_t bcast_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcast_q <= '0;
    end else begin
      bcast_q.mask          <= mask_s4;
      bcast_q.strobe.strobe <= xing_s4.strobe;
      if (xing_s4.strobe) begin
        bcast_q.strobe <= '{
            strobe: 1'b1,
            tick: xing_s4.tick,
            expiry: xing_s4.expiry,
            accept: trigger_bx_grant.accept,
            tag: trigger_bx_grant.tag,
            enable: xing_s4.enable,
            inject: xing_s4.inject
        };
      end
    end
  end

  assign bx_column_bcast = bcast_q;

  // ==========================================================================
  // Busy
  // ==========================================================================
  // A strobe with ENABLE set holds busy until its allocations show in the
  // columns' busy bits, which come back about ten cycles after the strobe.
  logic [HOLD_W-1:0] hold_q;
  logic [HOLD_W-1:0] hold_next;
  logic              busy_q;

  always_comb begin
    if (apply && regs_bx_config.enable) begin
      hold_next = HOLD_W'(BUSY_HOLD);
    end else if (hold_q != '0) begin
      hold_next = hold_q - HOLD_W'(1);
    end else begin
      hold_next = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
      busy_q <= 1'b0;
    end else begin
      hold_q <= hold_next;
      busy_q <= (hold_next != '0) || (column_bx_busy != '0);
    end
  end

  assign bx_regs_busy = busy_q;

endmodule
