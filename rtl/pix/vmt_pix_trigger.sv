// ============================================================================
// vmt_pix_trigger.sv
// Trigger acceptance, tag pointers and trigger table
// ============================================================================

module vmt_pix_trigger
  import vmt_pix_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  pix_bx_trig_t                          bx_trigger_req,
    output pix_trig_grant_t                       trigger_bx_grant,
    input  pix_column_count_t [  PIX_COLUMNS-1:0] column_trigger_count,
    output logic              [PIX_TAG_PTR_W-1:0] trigger_column_open,
    output pix_event_t                            trigger_builder_event,
    input  logic                                  builder_trigger_release,
    output logic                                  trigger_regs_received,
    output logic                                  trigger_regs_refused,
    output logic              [PIX_TAG_PTR_W-1:0] trigger_regs_held
);

endmodule
