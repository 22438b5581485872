// ============================================================================
// vmt_pix_core.sv
// Sixteen regions, tag counts and region-ordered grants
// ============================================================================

module vmt_pix_core
  import vmt_pix_pkg::*;
#(
    parameter int unsigned COLUMN   = 0,
    parameter int unsigned CORE_ROW = 0
) (
    input  logic                                                               clk,
    input  logic                                                               rst_n,
    input  logic            [PIX_CORE_PIXEL_SIDE-1:0][PIX_CORE_PIXEL_SIDE-1:0] column_core_sample,
    input  pix_bcast_t                                                         column_core_bcast,
    input  logic            [      PIX_TAG_PTR_W-1:0]                          column_core_open,
    output pix_core_count_t                                                    core_column_count,
    output logic                                                               core_column_busy,
    output pix_core_head_t                                                     core_column_head,
    input  logic                                                               column_core_pop,
    output pix_mask_rd_t                                                       core_column_mask
);

endmodule
