// ============================================================================
// vmt_pix_region.sv
// Four pixels, their ToT and eight hit slots
// ============================================================================

module vmt_pix_region
  import vmt_pix_pkg::*;
#(
    parameter int unsigned REGION_COL = 0,
    parameter int unsigned REGION_ROW = 0
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic        [PIX_REGION_PIXELS-1:0] core_region_sample,
    input  pix_bcast_t                          core_region_bcast,
    input  logic                                core_region_read_valid,
    input  logic        [        PIX_TAG_W-1:0] core_region_read_tag,
    input  logic                                core_region_grant,
    output logic                                region_core_req,
    output pix_record_t                         region_core_record,
    output logic                                region_core_triggered,
    output logic                                region_core_lost,
    output logic                                region_core_busy,
    output logic        [PIX_REGION_PIXELS-1:0] region_core_mask_enable,
    output logic        [PIX_REGION_PIXELS-1:0] region_core_mask_inject
);

endmodule
