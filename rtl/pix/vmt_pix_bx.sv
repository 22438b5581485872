// ============================================================================
// vmt_pix_bx.sv
// Strobe check, crossing counters, ring and broadcast
// ============================================================================

module vmt_pix_bx
  import vmt_pix_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     bx_strobe,
    input  logic                                     trig,
    input  logic                                     bcr,
    input  logic                                     ecr,
    input  pix_config_t                              regs_bx_config,
    input  pix_mask_cmd_t                            regs_bx_mask,
    output logic                                     bx_regs_inj_taken,
    output logic                                     bx_column_capture,
    output pix_bcast_t                               bx_column_bcast,
    output pix_bx_trig_t                             bx_trigger_req,
    input  pix_trig_grant_t                          trigger_bx_grant,
    input  pix_column_count_t [     PIX_COLUMNS-1:0] column_bx_count,
    input  logic              [     PIX_COLUMNS-1:0] column_bx_busy,
    output logic                                     bx_regs_strobe_err,
    output logic              [PIX_LOST_COUNT_W-1:0] bx_regs_hits_lost,
    output logic                                     bx_regs_busy
);

endmodule
