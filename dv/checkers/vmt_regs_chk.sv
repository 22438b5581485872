// ============================================================================
// vmt_regs_chk.sv
// APB4 protocol and register file assertions
// ============================================================================

module vmt_regs_chk
  import vmt_pkg::*;
(
    input logic                  clk,
    // The assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic                  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,
    input logic                  pready,
    input logic                  pslverr,

    input logic                regs_all_active_bank,
    input logic                regs_all_active_lut_bank,
    input logic                regs_align_enable,
    // Only some fields of each record are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input tbl_wr_t             regs_all_tbl_wr,
    input pt_wr_t              regs_pool_pt_wr,
    input spy_req_t            regs_spy_req,
    input spy_resp_t           spy_regs_resp,
    input align_status_t       align_regs_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                align_regs_commit_ok,
    input logic                disp_regs_idle,
    input logic          [1:0] dec_regs_bank_busy,
    input logic          [1:0] dec_regs_lut_busy,
    input logic                commit_pending_q,
    input logic                lut_pending_q
);

  localparam logic [SPY_ADDR_W-1:0] SPY_BUF_WORDS = 6'd29;
  localparam logic [SPY_ADDR_W-1:0] SPY_CMD_WORD = 6'd32;

  logic spy_addr;
  logic spy_word;
  logic standby_busy;
  logic standby_lut_busy;
  logic datapath_idle;

  assign spy_addr = (paddr[15:8] == 8'h80);
  assign spy_word = spy_addr && (paddr[1:0] == 2'b00) &&
      ((paddr[7:2] < SPY_BUF_WORDS) || (paddr[7:2] == SPY_CMD_WORD));
  assign standby_busy = dec_regs_bank_busy[!regs_all_active_bank];
  assign standby_lut_busy = dec_regs_lut_busy[!regs_all_active_lut_bank];
  assign datapath_idle = !regs_align_enable && !align_regs_status.reading &&
      !align_regs_status.hunting && (dec_regs_bank_busy == 2'b00) && disp_regs_idle;

  // ==========================================================================
  // APB4 protocol
  // ==========================================================================
  a_penable_needs_psel :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  a_wait_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable);

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      psel && !penable
  ) && psel && penable && !spy_addr |-> pready);

  // An accepted spy access is answered through the reply flops after the spy.
  a_spy_two_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && !penable && spy_word && !(pwrite && (pstrb != '1)) |=> !pready ##1 !pready);

  // Checked through reset on purpose, because no transfer may complete in it.
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  // ==========================================================================
  // Commit and pT swap
  // ==========================================================================
  a_commit_safe :
  assert property (@(posedge clk) disable iff (!rst_n) regs_all_active_bank != $past(
      regs_all_active_bank
  ) |-> $past(
      commit_pending_q && align_regs_commit_ok && !standby_busy
  ));

  a_commit_clears_on_apply :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      commit_pending_q
  ) |-> regs_all_active_bank != $past(
      regs_all_active_bank
  ));

  a_swap_safe :
  assert property (@(posedge clk) disable iff (!rst_n) regs_all_active_lut_bank != $past(
      regs_all_active_lut_bank
  ) |-> $past(
      lut_pending_q && align_regs_commit_ok && !standby_lut_busy
  ));

  a_swap_clears_on_apply :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      lut_pending_q
  ) |-> regs_all_active_lut_bank != $past(
      regs_all_active_lut_bank
  ));

  // ==========================================================================
  // Table writes
  // ==========================================================================
  a_table_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n) regs_all_tbl_wr.valid |-> datapath_idle);

  a_table_write_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_all_tbl_wr.valid |=> !regs_all_tbl_wr.valid);

  a_pt_write_standby :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_pool_pt_wr.valid |-> regs_pool_pt_wr.bank != regs_all_active_lut_bank &&
      !standby_lut_busy && !lut_pending_q);

  // ==========================================================================
  // Spy window
  // ==========================================================================
  a_spy_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_spy_req.valid && !spy_regs_resp.ready |=> regs_spy_req.valid && $stable(
      regs_spy_req
  ));

  a_spy_response_requested :
  assert property (@(posedge clk) disable iff (!rst_n) spy_regs_resp.ready |-> regs_spy_req.valid);

endmodule
