// ============================================================================
// vmt_pix_column.sv
// Column reader: eight cores, count tree, merge and FIFO
// ============================================================================

module vmt_pix_column
  import vmt_pix_pkg::*;
#(
    parameter int unsigned COLUMN = 0
) (
    input  logic                                                              clk,
    input  logic                                                              rst_n,
    input  logic              [        PIX_ROWS-1:0][PIX_CORE_PIXEL_SIDE-1:0] pix_hit,
    input  logic                                                              bx_column_capture,
    input  pix_bcast_t                                                        bx_column_bcast,
    input  logic              [   PIX_TAG_PTR_W-1:0]                          trigger_column_open,
    output pix_column_count_t                                                 column_count,
    output logic                                                              column_bx_busy,
    output pix_half_t         [                 1:0]                          column_builder_head,
    input  logic              [                 1:0]                          builder_column_pop,
    output logic              [PIX_FIFO_LEVEL_W-1:0]                          column_regs_level,
    output pix_mask_rd_t                                                      column_regs_mask
);

endmodule
