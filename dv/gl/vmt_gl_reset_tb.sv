// ============================================================================
// vmt_gl_reset_tb.sv
// Control outputs of the netlist leaving reset from X
// ============================================================================

`timescale 1ns / 1ps

module vmt_gl_reset_tb;

  localparam real HalfPeriodNs = 1.25;
  localparam int ResetCycles = 8;
  localparam int CheckCycles = 2000;
  localparam int MaxWaitStates = 8;
  localparam int NumSecLanes = 56;
  localparam int SecWordW = 18;
  localparam int NumReqLanes = 8;
  localparam int ReqWordW = 16;
  localparam int RepBeatW = 32;

  // register map
  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrCtrl = 16'h0004;
  localparam logic [15:0] AddrStatus = 16'h0008;
  localparam logic [15:0] AddrIrqEn = 16'h0010;
  localparam logic [15:0] AddrUnmapped = 16'h0030;
  localparam logic [31:0] CtrlEnable = 32'h0000_0001;

  // ==========================================================================
  // Netlist
  // ==========================================================================
  logic                            clk;
  logic                            rst_n;
  logic                            psel;
  logic                            penable;
  logic                            pwrite;
  logic [                    15:0] paddr;
  logic [                    31:0] pwdata;
  logic [                     3:0] pstrb;
  logic [                     2:0] pprot;
  logic [                    31:0] prdata;
  logic                            pready;
  logic                            pslverr;
  logic [         NumSecLanes-1:0] sec_valid;
  logic [NumSecLanes*SecWordW-1:0] sec_data;
  logic [         NumReqLanes-1:0] req_valid;
  logic [         NumReqLanes-1:0] req_ready;
  logic [NumReqLanes*ReqWordW-1:0] req_data;
  logic [         NumReqLanes-1:0] rep_valid;
  logic [NumReqLanes*RepBeatW-1:0] rep_data;
  logic                            dec_valid;
  logic [                    31:0] dec_data;
  logic                            irq;

  vmt_top u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .sec_valid(sec_valid),
      .sec_data (sec_data),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_data (req_data),
      .rep_valid(rep_valid),
      .rep_data (rep_data),
      .dec_valid(dec_valid),
      .dec_data (dec_data),
      .irq      (irq)
  );

  initial begin
    clk = 1'b0;
    forever #(HalfPeriodNs) clk = ~clk;
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  int cycle;
  int errors;
  int checked;
  int transfers;

  function automatic logic controls_known();
    return !$isunknown({dec_valid, req_valid, pready, pslverr, irq});
  endfunction

  task automatic check_cycle(input bit in_reset);
    if (!controls_known()) begin
      errors++;
      $error(
          "cycle %0d: unknown control output: dec_valid %b req_valid %b pready %b pslverr %b irq %b",
          cycle, dec_valid, req_valid, pready, pslverr, irq);
    end else if (in_reset && (dec_valid || req_valid != '0 || pready || irq)) begin
      errors++;
      $error("cycle %0d: output active in reset: dec_valid %b req_valid %b pready %b irq %b",
             cycle, dec_valid, req_valid, pready, irq);
    end
    if (!in_reset) begin
      checked++;
    end
  endtask

  // One cycle ends at the falling edge: outputs are sampled, then inputs move.
  task automatic next_cycle(input bit in_reset);
    @(negedge clk);
    cycle++;
    if (cycle > 2 || !in_reset) begin
      check_cycle(in_reset);
    end
  endtask

  // ==========================================================================
  // APB4 master
  // ==========================================================================
  task automatic apb(input logic write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strobes, input logic expect_error);
    int waits;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? data : '0;
    pstrb   = write ? strobes : '0;
    next_cycle(1'b0);
    penable = 1'b1;
    waits   = 0;
    next_cycle(1'b0);
    while (pready !== 1'b1 && waits < MaxWaitStates) begin
      waits++;
      next_cycle(1'b0);
    end
    if (pready !== 1'b1) begin
      errors++;
      $error("cycle %0d: %s 0x%04h not ready after %0d wait states", cycle,
             write ? "write" : "read", addr, waits);
    end else if (pslverr !== expect_error) begin
      errors++;
      $error("cycle %0d: %s 0x%04h ends with pslverr %b, expected %b", cycle,
             write ? "write" : "read", addr, pslverr, expect_error);
    end
    transfers++;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    cycle     = 0;
    errors    = 0;
    checked   = 0;
    transfers = 0;

    // inputs idle in reset
    rst_n     = 1'b0;
    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = 1'b0;
    paddr     = '0;
    pwdata    = '0;
    pstrb     = '0;
    pprot     = '0;
    sec_valid = '0;
    sec_data  = '0;
    req_ready = '0;
    rep_valid = '0;
    rep_data  = '0;
    repeat (ResetCycles) next_cycle(1'b1);

    // first access in the cycle after release
    rst_n = 1'b1;
    apb(1'b0, AddrId, '0, '0, 1'b0);
    apb(1'b0, AddrStatus, '0, '0, 1'b0);
    apb(1'b1, AddrCtrl, CtrlEnable, 4'h3, 1'b1);
    apb(1'b0, AddrUnmapped, '0, '0, 1'b1);
    apb(1'b1, AddrIrqEn, 32'h0000_00FF, 4'hF, 1'b0);
    apb(1'b1, AddrCtrl, CtrlEnable, 4'hF, 1'b0);

    // links idle while the block hunts
    while (checked < CheckCycles) begin
      next_cycle(1'b0);
    end

    $display(
        "reset check: %0d reset cycles, %0d cycles checked after release, %0d transfers, %0d errors",
        ResetCycles, checked, transfers, errors);
    if (errors != 0) begin
      $fatal(1, "control outputs not clean after reset");
    end
    $finish;
  end

endmodule
