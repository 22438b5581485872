// ============================================================================
// vmt_pix_regs.sv
// APB4 register file of the pixel readout
// ============================================================================

module vmt_pix_regs
  import vmt_pix_pkg::*;
(
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic          [  PIX_APB_ADDR_W-1:0]                       paddr,
    input  logic                                                       psel,
    input  logic                                                       penable,
    input  logic                                                       pwrite,
    input  logic          [  PIX_APB_DATA_W-1:0]                       pwdata,
    input  logic          [  PIX_APB_STRB_W-1:0]                       pstrb,
    input  logic          [                 2:0]                       pprot,
    output logic          [  PIX_APB_DATA_W-1:0]                       prdata,
    output logic                                                       pready,
    output logic                                                       pslverr,
    output pix_config_t                                                regs_bx_config,
    output pix_mask_cmd_t                                              regs_bx_mask,
    input  logic                                                       bx_regs_inj_taken,
    input  logic                                                       bx_regs_strobe_err,
    input  logic          [PIX_LOST_COUNT_W-1:0]                       bx_regs_hits_lost,
    input  logic                                                       bx_regs_busy,
    input  logic                                                       trigger_regs_received,
    input  logic                                                       trigger_regs_refused,
    input  logic          [   PIX_TAG_PTR_W-1:0]                       trigger_regs_held,
    input  logic                                                       builder_regs_event_sent,
    input  logic          [     PIX_COLUMNS-1:0][PIX_FIFO_LEVEL_W-1:0] column_regs_level,
    input  pix_mask_rd_t  [     PIX_COLUMNS-1:0]                       column_regs_mask,
    output logic                                                       irq
);

endmodule
