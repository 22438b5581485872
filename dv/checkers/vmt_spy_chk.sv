// ============================================================================
// vmt_spy_chk.sv
// Spy RAM port, injection and recording assertions
// ============================================================================

module vmt_spy_chk
  import vmt_pkg::*;
(
    input logic                   clk,
    // The assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic                   rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only some fields of each record are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input spy_req_t               regs_spy_req,
    input spy_resp_t              spy_regs_resp,
    input xing_t                  align_spy_xing,
    input out_row_t               dec_spy_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   spy_regs_frozen,
    input logic                   align_spy_valid,
    input logic                   align_spy_inj_req,
    input logic      [HITS_W-1:0] spy_align_inj_hits,
    input logic                   dec_spy_row_valid,
    input logic                   inj_read,
    input logic                   inj_active_q,
    input logic                   stage_write,
    input logic                   stage_active_q,
    input logic                   xing_record_in,
    input logic                   cmd_in_grant,
    input logic                   cmd_out_grant,
    input logic                   out_row_write
);

  // ==========================================================================
  // Crossings in flight
  // ==========================================================================
  logic [NUM_IDS-1:0] open_q;
  logic [        3:0] since_inj_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      if (dec_spy_row_valid) begin
        open_q[dec_spy_row.word.id] <= 1'b0;
      end
      if (align_spy_valid) begin
        open_q[align_spy_xing.id] <= 1'b1;
      end
    end
  end

  // cycles since the last injection request, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_inj_q <= '0;
    end else if (align_spy_inj_req) begin
      since_inj_q <= 4'd1;
    end else if ((since_inj_q != '0) && (since_inj_q != '1)) begin
      since_inj_q <= since_inj_q + 4'd1;
    end
  end

  a_one_word_per_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_spy_row_valid |-> open_q[dec_spy_row.word.id]);

  a_crossing_not_reopened :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_spy_valid |-> !open_q[align_spy_xing.id]);

  // ==========================================================================
  // RAM ports
  // ==========================================================================
  a_input_port_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {inj_read, stage_write, cmd_in_grant}
  ));

  a_output_port_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({out_row_write, cmd_out_grant}));

  a_row_not_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) xing_record_in |-> !stage_active_q);

  a_injection_not_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) align_spy_inj_req |-> !inj_active_q);

  // ==========================================================================
  // Injection and recording
  // ==========================================================================
  a_injection_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_inj_q >= 4'd9 && !align_spy_inj_req |-> $stable(
      spy_align_inj_hits
  ));

  a_frozen_writes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      spy_regs_frozen |-> !stage_write && !out_row_write);

  a_response_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      spy_regs_resp.ready |=> !spy_regs_resp.ready);

  a_response_requested :
  assert property (@(posedge clk) disable iff (!rst_n) spy_regs_resp.ready |-> regs_spy_req.valid);

endmodule
