// ============================================================================
// vmt_pt_lut.sv
// pT table, two banks in four engine-pair copies
// ============================================================================

module vmt_pt_lut
  import vmt_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES
) (
    input logic clk,
    input logic rst_n,

    // cycle parity, engine 2k looks up in even cycles and 2k+1 in odd ones
    input logic pool_lut_phase,

    // engine lookups
    input logic [ENGINES-1:0]               eng_lut_valid,
    input logic [ENGINES-1:0]               eng_lut_bank,
    input logic [ENGINES-1:0][PT_IDX_W-1:0] eng_lut_index,

    // register file writes, all copies of one bank at once, one cycle later
    input pt_wr_t regs_lut_wr,

    // entry of the lookup taken in the previous cycle, per copy
    output logic [ENGINES/2-1:0][PT_W-1:0] lut_eng_pt
);

  localparam int unsigned COPIES = ENGINES / 2;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned WORD_DEPTH = PT_DEPTH / 4;
  localparam int unsigned WORD_ADDR_W = PT_IDX_W - 2;
  localparam int unsigned NUM_BANKS = 2;

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy

    logic                             copy_valid;
    logic                             copy_bank;
    logic [ PT_IDX_W-1:0]             copy_index;
    logic                             copy_bank_s1;
    logic [          1:0]             copy_byte_s1;
    logic [NUM_BANKS-1:0][WORD_W-1:0] bank_rdata;
    logic [   WORD_W-1:0]             word_s1;

    // engine of this cycle
    always_comb begin
      if (pool_lut_phase) begin
        copy_valid = eng_lut_valid[2*copy+1];
        copy_bank  = eng_lut_bank[2*copy+1];
        copy_index = eng_lut_index[2*copy+1];
      end else begin
        copy_valid = eng_lut_valid[2*copy];
        copy_bank  = eng_lut_bank[2*copy];
        copy_index = eng_lut_index[2*copy];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        copy_bank_s1 <= 1'b0;
        copy_byte_s1 <= '0;
      end else if (copy_valid) begin
        copy_bank_s1 <= copy_bank;
        copy_byte_s1 <= copy_index[1:0];
      end
    end

    // One RAM per bank. A write takes the port, so a lookup of the same bank
    // in that cycle would return stale data. The register file only writes a
    // bank that no crossing in flight uses.
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank

      logic                   ram_write;
      logic                   ram_read;
      logic [WORD_ADDR_W-1:0] ram_addr;
      logic [WORD_ADDR_W-1:0] write_addr;
      logic [     WORD_W-1:0] write_data;

      // Every copy and bank registers its own write one cycle late, to keep
      // the fanout of the register file flops off the macro pins. Synthesis
      // may merge the four copies of a bank into one register, which then
      // drives sixteen macros. All copies write in the same cycle, so no
      // lookup can see one entry in two states.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ram_write <= 1'b0;
        end else begin
          ram_write <= regs_lut_wr.valid && (regs_lut_wr.bank == 1'(bank));
        end
      end

      always_ff @(posedge clk) begin
        if (regs_lut_wr.valid && (regs_lut_wr.bank == 1'(bank))) begin
          write_addr <= regs_lut_wr.addr;
          write_data <= regs_lut_wr.data;
        end
      end

      assign ram_read = copy_valid && (copy_bank == 1'(bank));
      assign ram_addr = ram_write ? write_addr : copy_index[PT_IDX_W-1:2];

      // A lookup takes its entry in the cycle after the read, so the hold
      // register and its select are kept off the path to the engines.
      vmt_ram_sp #(
          .DEPTH(WORD_DEPTH),
          .WIDTH(WORD_W),
          .MACRO("256x32"),
          .HOLD (1'b0)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (ram_write || ram_read),
          .we   (ram_write),
          .addr (ram_addr),
          .wdata(write_data),
          .rdata(bank_rdata[bank])
      );

    end

    // entry select
    assign word_s1 = bank_rdata[copy_bank_s1];
    assign lut_eng_pt[copy] = word_s1[8*copy_byte_s1+:PT_W];

  end

endmodule
