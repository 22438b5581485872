// ============================================================================
// vmt_pix_regs_chk.sv
// APB4, configuration, error and counter assertions
// ============================================================================

module vmt_pix_regs_chk
  import vmt_pix_pkg::*;
#(
    parameter int unsigned NUM_COUNTERS = 4
) (
    input logic clk,
    // The assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic [PIX_APB_ADDR_W-1:0] paddr,
    input logic                      psel,
    input logic                      penable,
    input logic                      pwrite,
    input logic [PIX_APB_DATA_W-1:0] pwdata,
    input logic [PIX_APB_DATA_W-1:0] prdata,
    input logic                      pready,
    input logic                      pslverr,

    input pix_config_t                          regs_bx_config,
    // only the kind and data of a mask command are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input pix_mask_cmd_t                        regs_bx_mask,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                 bx_regs_inj_taken,
    input logic                                 bx_regs_strobe_err,
    input logic          [PIX_LOST_COUNT_W-1:0] bx_regs_hits_lost,
    input logic                                 trigger_regs_received,
    input logic                                 trigger_regs_refused,
    input logic                                 builder_regs_event_sent,
    input logic                                 irq,

    // internal state
    input logic                                      block_idle,
    input logic                                      wr_err,
    input logic [   PIX_NUM_ERRS-1:0]                err_q,
    input logic [   PIX_NUM_ERRS-1:0]                irq_en_q,
    input logic [PIX_MASK_WORD_W-1:0]                mask_word_q,
    input logic [   NUM_COUNTERS-1:0][PIX_CNT_W-1:0] cnt_value,
    input logic [   NUM_COUNTERS-1:0]                cnt_clear
);

  // ==========================================================================
  // Reset gate
  // ==========================================================================
  // Reset loads a key rather than a single bit, so that no random start state
  // passes for a reset and nothing is checked before the first one.
  localparam logic [31:0] RESET_KEY = 32'h6a09_e667;

  logic [31:0] reset_key_q;
  logic        reset_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_key_q <= RESET_KEY;
    end
  end

  assign reset_seen = reset_key_q == RESET_KEY;

  logic done;
  logic write_done;
  logic mask_data;

  assign done       = pready && !pslverr;
  assign write_done = done && pwrite;
  assign mask_data  = paddr == PIX_REG_MASK_DATA;

  // ==========================================================================
  // APB4
  // ==========================================================================
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pready |-> psel && penable)
  else $error("pready outside an access cycle");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pslverr |-> pready)
  else $error("pslverr without pready");

  // Checked through reset on purpose, because no transfer may complete in it.
  a_no_ready_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !pready)
  else $error("transfer completed in reset");

  // Only a MASK_DATA read adds wait states.
  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n && psel && !penable
  ) && psel && penable && !(!pwrite && mask_data) |-> pready)
  else $error("wait state on address %h", $sampled(paddr));

  a_mask_read_waits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n && psel && !penable
  ) && psel && penable && !pwrite && mask_data |-> !pready)
  else $error("mask read answered without the matrix");

  a_write_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pready && (pwrite || pslverr) |-> prdata == '0)
  else $error("read data on a write or a refused read");

  // ==========================================================================
  // Refusals
  // ==========================================================================
  a_read_only :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pready && pwrite && (paddr == PIX_REG_ID || paddr == PIX_REG_STATUS ||
      paddr == PIX_REG_FIFO_LEVEL0 || paddr == PIX_REG_FIFO_LEVEL1) |-> pslverr)
  else $error("write to a read-only register accepted");

  a_write_only :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pready && !pwrite && paddr == PIX_REG_INJ_CMD |-> pslverr)
  else $error("read of INJ_CMD accepted");

  a_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pready && (paddr[1:0] != 2'b00 || paddr > PIX_REG_CNT_HIT_LOST) |-> pslverr)
  else $error("unmapped address %h accepted", $sampled(paddr));

  a_latency_checked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      write_done && paddr == PIX_REG_LATENCY |-> $past(
      !regs_bx_config.enable && block_idle
  ) && pwdata >= 32'(PIX_LAT_MIN) && pwdata <= 32'(PIX_LAT_MAX))
  else $error("LATENCY write accepted against the rule");

  a_arming_checked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      write_done && paddr == PIX_REG_INJ_CMD |-> $past(
      !regs_bx_config.inj_start || bx_regs_inj_taken
  ))
  else $error("INJ_CMD write accepted while an injection waits");

  // ==========================================================================
  // Configuration
  // ==========================================================================
  a_latency_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_bx_config.latency >= PIX_LAT_W'(PIX_LAT_MIN))
  else $error("latency %0d below the minimum", $sampled(regs_bx_config.latency));

  a_width_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_bx_config.inj_width != '0)
  else $error("injection width zero");

  a_config_by_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) && ({regs_bx_config.enable, regs_bx_config.trig_en, regs_bx_config.latency,
         regs_bx_config.inj_width, regs_bx_config.inj_trig} != $past(
      {
        regs_bx_config.enable,
        regs_bx_config.trig_en,
        regs_bx_config.latency,
        regs_bx_config.inj_width,
        regs_bx_config.inj_trig
      }
  )) |-> $past(
      write_done
  ))
  else $error("configuration changed without a write");

  a_arm_by_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $rose(
      regs_bx_config.inj_start
  ) |-> $past(
      write_done && paddr == PIX_REG_INJ_CMD
  ))
  else $error("injection armed without a write");

  a_arm_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $fell(
      regs_bx_config.inj_start
  ) |-> $past(
      bx_regs_inj_taken
  ))
  else $error("injection disarmed without a strobe");

  // ==========================================================================
  // Mask window
  // ==========================================================================
  logic mask_given;

  assign mask_given = regs_bx_mask.write || regs_bx_mask.read;

  a_mask_write_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      write_done && mask_data |=> regs_bx_mask.write && regs_bx_mask.data == $past(
      pwdata
  ))
  else $error("mask write command missing after its transfer");

  a_mask_write_cause :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) regs_bx_mask.write |-> $past(
      write_done && mask_data
  ))
  else $error("mask write command without a transfer");

  a_mask_read_cause :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      regs_bx_mask.read |-> psel && !pwrite && mask_data && !pready)
  else $error("mask read command outside a waiting MASK_DATA read");

  a_mask_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mask_given |=> !mask_given)
  else $error("mask commands in consecutive cycles");

  a_mask_advance :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      done && mask_data |=> mask_word_q == $past(
      mask_word_q
  ) + PIX_MASK_WORD_W'(1))
  else $error("MASK_ADDR word did not advance");

  // ==========================================================================
  // Errors and interrupt
  // ==========================================================================
  logic [PIX_NUM_ERRS-1:0] err_set;

  assign err_set = {bx_regs_hits_lost != '0, trigger_regs_refused, bx_regs_strobe_err};

  a_err_set :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (err_q & $past(
      err_set
  )) == $past(
      err_set
  ))
  else $error("error event not recorded");

  a_err_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (~err_q & $past(
      err_q
  )) != '0 |-> $past(
      wr_err
  ))
  else $error("error bit cleared without a write");

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) irq == |(err_q & irq_en_q))
  else $error("irq differs from ERR and IRQ_EN");

  // ==========================================================================
  // Counters
  // ==========================================================================
  localparam int unsigned WIDE_W = PIX_CNT_W + 1;
  localparam logic [WIDE_W-1:0] COUNT_MAX = {1'b0, {PIX_CNT_W{1'b1}}};

  logic [NUM_COUNTERS-1:0][PIX_LOST_COUNT_W-1:0] cnt_incr;

  assign cnt_incr = {
    bx_regs_hits_lost,
    PIX_LOST_COUNT_W'(builder_regs_event_sent),
    PIX_LOST_COUNT_W'(trigger_regs_refused),
    PIX_LOST_COUNT_W'(trigger_regs_received)
  };

  for (genvar counter = 0; counter < NUM_COUNTERS; counter++) begin : g_counter
    logic [WIDE_W-1:0] sum;
    logic [WIDE_W-1:0] expected;

    assign sum = WIDE_W'(cnt_value[counter]) + WIDE_W'(cnt_incr[counter]);
    assign expected = (sum > COUNT_MAX) ? COUNT_MAX : sum;

    a_count :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
        rst_n
    ) |-> WIDE_W'(cnt_value[counter]) == ($past(
        cnt_clear[counter]
    ) ? '0 : $past(
        expected
    )))
    else $error("counter %0d at %0d", counter, $sampled(cnt_value[counter]));
  end

endmodule

bind vmt_pix_regs vmt_pix_regs_chk #(
    .NUM_COUNTERS(NUM_COUNTERS)
) u_regs_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .paddr                  (paddr),
    .psel                   (psel),
    .penable                (penable),
    .pwrite                 (pwrite),
    .pwdata                 (pwdata),
    .prdata                 (prdata),
    .pready                 (pready),
    .pslverr                (pslverr),
    .regs_bx_config         (regs_bx_config),
    .regs_bx_mask           (regs_bx_mask),
    .bx_regs_inj_taken      (bx_regs_inj_taken),
    .bx_regs_strobe_err     (bx_regs_strobe_err),
    .bx_regs_hits_lost      (bx_regs_hits_lost),
    .trigger_regs_received  (trigger_regs_received),
    .trigger_regs_refused   (trigger_regs_refused),
    .builder_regs_event_sent(builder_regs_event_sent),
    .irq                    (irq),
    .block_idle             (block_idle),
    .wr_err                 (wr_err),
    .err_q                  (err_q),
    .irq_en_q               (irq_en_q),
    .mask_word_q            (mask_word_q),
    .cnt_value              (cnt_value),
    .cnt_clear              (cnt_clear)
);
