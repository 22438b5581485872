// ============================================================================
// vmt_ram_sp.sv
// Single-port RAM wrapper, flops or ASAP7 macros
// ============================================================================

// Read data holds until the next read in both forms. A macro drives its output
// only in the cycle after a read, so a holding register covers the others. A
// user that takes the data only in that cycle can leave the register out
// (HOLD = 0).
module vmt_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    parameter  string       MACRO  = "256x32",
    parameter  bit          HOLD   = 1'b1,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    // flops keep no control state, so only macros use the reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_LIMIT = 4096;

  // macro shapes
  localparam int unsigned MACRO_DEPTH = (MACRO == "128x64")  ? 128 :
                                        (MACRO == "256x256") ? 256 :
                                        (MACRO == "64x256")  ? 64 :
                                        (MACRO == "2048x39") ? 2048 : 256;
  localparam int unsigned MACRO_WIDTH = (MACRO == "128x64")  ? 64 :
                                        (MACRO == "256x256") ? 256 :
                                        (MACRO == "64x256")  ? 256 :
                                        (MACRO == "2048x39") ? 39 : 32;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end

  end else begin : g_macros

    logic [            ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;
    logic [COLS*MACRO_WIDTH-1:0]                       wdata_wide;
    logic [    MACRO_ADDR_W-1:0]                       macro_addr;
    logic [           ROW_W-1:0]                       row_sel;

    assign wdata_wide = (COLS * MACRO_WIDTH)'(wdata);
    assign macro_addr = MACRO_ADDR_W'(addr);

    if (ROWS > 1) begin : g_row_sel
      assign row_sel = ROW_W'(addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_ce;
      assign row_ce = en && (row_sel == ROW_W'(row));
      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO == "128x64") begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == "256x256") begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == "64x256") begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == "2048x39") begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // The macro columns can be wider than the array.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [COLS*MACRO_WIDTH-1:0] macro_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    if (HOLD) begin : g_hold
      logic [WIDTH-1:0] hold_q;
      logic             read_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_q <= 1'b0;
        end else begin
          read_q <= en && !we;
        end
      end

      always_ff @(posedge clk) begin
        if (read_q) begin
          hold_q <= WIDTH'(macro_rdata);
        end
      end

      assign rdata = read_q ? WIDTH'(macro_rdata) : hold_q;

    end else begin : g_direct

      // read data is valid only in the cycle after a read
      assign rdata = WIDTH'(macro_rdata);

    end

    if (ROWS > 1) begin : g_row_mux
      logic [ROW_W-1:0] row_sel_q;

      always_ff @(posedge clk) begin
        if (en && !we) begin
          row_sel_q <= row_sel;
        end
      end

      assign macro_rdata = row_rdata[row_sel_q];
    end else begin : g_row_direct
      assign macro_rdata = row_rdata[0];
    end

  end

endmodule
