// ============================================================================
// vmt_pix_builder.sv
// Event builder: header, paired hit words and trailer
// ============================================================================

module vmt_pix_builder
  import vmt_pix_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  pix_event_t                        trigger_builder_event,
    output logic                              builder_trigger_release,
    input  pix_half_t  [PIX_COLUMNS-1:0][1:0] column_builder_head,
    output logic       [PIX_COLUMNS-1:0][1:0] builder_column_pop,
    output logic                              out_valid,
    input  logic                              out_ready,
    output logic       [  PIX_OUT_W-1:0]      out_data,
    output logic                              out_last,
    output logic                              builder_regs_event_sent
);

endmodule
