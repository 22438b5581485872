// ============================================================================
// vmt_cal_gl_reset_tb.sv
// Calorimeter netlist leaving reset from X
// ============================================================================

`timescale 1ns / 1ps

module vmt_cal_gl_reset_tb;

  localparam real HalfPeriodNs = 1.25;
  localparam int ResetCycles = 8;
  localparam int CheckCycles = 2000;
  localparam int MaxWaitStates = 8;
  localparam int NumLanes = 36;
  localparam int LaneWordW = 258;
  localparam int BeatW = 64;

  // register map
  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrCtrl = 16'h0004;
  localparam logic [15:0] AddrStatus = 16'h0008;
  localparam logic [15:0] AddrIrqEn = 16'h0010;
  localparam logic [15:0] AddrLaneEn1 = 16'h0034;
  localparam logic [15:0] AddrLatency = 16'h0048;
  localparam logic [15:0] AddrMisaligned = 16'h0002;

  // reset values and fields
  localparam logic [31:0] IdValue = 32'h5643_4A54;
  localparam logic [31:0] StatusIdle = 32'h0000_0010;
  localparam logic [31:0] LaneEn1Reset = 32'h0000_000F;
  localparam logic [31:0] LatencyReset = 32'd200;
  localparam logic [31:0] IrqEnAll = 32'h0000_00FF;
  localparam logic [31:0] CtrlEnable = 32'h0000_0001;

  // ==========================================================================
  // Netlist
  // ==========================================================================
  logic                          clk;
  logic                          rst_n;
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic [                  15:0] paddr;
  logic [                  31:0] pwdata;
  logic [                   3:0] pstrb;
  logic [                   2:0] pprot;
  logic [                  31:0] prdata;
  logic                          pready;
  logic                          pslverr;
  logic [          NumLanes-1:0] lane_valid;
  logic [NumLanes*LaneWordW-1:0] lane_data;
  logic                          frm_valid;
  logic                          frm_first;
  logic [             BeatW-1:0] frm_data;
  logic                          irq;

  vmt_cal_top u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .paddr     (paddr),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .lane_valid(lane_valid),
      .lane_data (lane_data),
      .frm_valid (frm_valid),
      .frm_first (frm_first),
      .frm_data  (frm_data),
      .irq       (irq)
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
    return !$isunknown({frm_valid, frm_first, pready, pslverr, irq});
  endfunction

  // With every lane idle no crossing is popped, so no beat leaves and ERR,
  // and with it irq, stays clear.
  task automatic check_cycle(input bit in_reset);
    if (!controls_known()) begin
      errors++;
      $error(
          "cycle %0d: unknown control output: frm_valid %b frm_first %b pready %b pslverr %b irq %b",
          cycle, frm_valid, frm_first, pready, pslverr, irq);
    end else if (frm_valid || frm_first || irq) begin
      errors++;
      $error("cycle %0d: output active with idle lanes: frm_valid %b frm_first %b irq %b", cycle,
             frm_valid, frm_first, irq);
    end else if (in_reset && pready) begin
      errors++;
      $error("cycle %0d: pready in reset", cycle);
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
                     input logic [3:0] strobes, input logic expect_error, input logic check_data,
                     input logic [31:0] expect_data);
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
    end else if (check_data && prdata !== expect_data) begin
      errors++;
      $error("cycle %0d: read 0x%04h gives 0x%08h, expected 0x%08h", cycle, addr, prdata,
             expect_data);
    end
    transfers++;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_read(input logic [15:0] addr, input logic [31:0] expect_data);
    apb(1'b0, addr, '0, '0, 1'b0, 1'b1, expect_data);
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strobes, input logic expect_error);
    apb(1'b1, addr, data, strobes, expect_error, 1'b0, '0);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    cycle      = 0;
    errors     = 0;
    checked    = 0;
    transfers  = 0;

    // inputs idle in reset
    rst_n      = 1'b0;
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = '0;
    pwdata     = '0;
    pstrb      = '0;
    pprot      = '0;
    lane_valid = '0;
    lane_data  = '0;
    repeat (ResetCycles) next_cycle(1'b1);

    // The release is synchronized, so the first read waits in its access
    // phase until the third cycle after rst_n rises.
    rst_n = 1'b1;
    apb_read(AddrId, IdValue);
    apb_read(AddrStatus, StatusIdle);
    apb_read(AddrLaneEn1, LaneEn1Reset);
    apb_read(AddrLatency, LatencyReset);
    apb_write(AddrCtrl, CtrlEnable, 4'h3, 1'b1);
    apb(1'b0, AddrMisaligned, '0, '0, 1'b1, 1'b0, '0);
    apb_write(AddrId, 32'hFFFF_FFFF, 4'hF, 1'b1);
    apb_write(AddrIrqEn, IrqEnAll, 4'hF, 1'b0);
    apb_read(AddrIrqEn, IrqEnAll);
    apb_write(AddrCtrl, CtrlEnable, 4'hF, 1'b0);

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
