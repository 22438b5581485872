// ============================================================================
// vmt_gather_rx.sv
// Reply lane receiver and half pairing
// ============================================================================

module vmt_gather_rx
  import vmt_pkg::*;
#(
    parameter bit PAIR = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic        rep_valid,
    input reply_word_t rep_data,

    input logic [NUM_IDS-1:0] dec_rx_open,

    // reply event, one cycle after its last beat
    output logic                  rx_gath_done_s1,
    output logic                  rx_gath_split_s1,
    output logic                  rx_gath_open_s1,
    output logic [      ID_W-1:0] rx_gath_id_s1,
    output logic [    ADDR_W-1:0] rx_gath_sector_s1,
    output logic [PADS_LARGE-1:0] rx_gath_pads_s1
);

  logic                  event_done;
  logic                  event_split;
  logic [      ID_W-1:0] event_id;
  logic [    ADDR_W-1:0] event_sector;
  logic [PADS_LARGE-1:0] event_pads;

  if (PAIR) begin : g_pair

    // ========================================================================
    // Low half
    // ========================================================================
    logic        low_valid_q;
    reply_word_t low_q;
    logic        halves_agree;

    assign halves_agree = low_valid_q && (rep_data.id == low_q.id) &&
                          (rep_data.sector == low_q.sector);
    assign event_done = rep_valid && halves_agree;
    assign event_split = rep_valid && low_valid_q && !halves_agree;
    assign event_id = low_q.id;
    assign event_sector = low_q.sector;
    assign event_pads = {rep_data.pads, low_q.pads};

    // A beat that does not complete the pending low half becomes the new one.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        low_valid_q <= 1'b0;
        low_q       <= '0;
      end else if (rep_valid) begin
        low_valid_q <= !halves_agree;
        if (!halves_agree) begin
          low_q <= rep_data;
        end
      end
    end

  end else begin : g_single

    assign event_done   = rep_valid;
    assign event_split  = 1'b0;
    assign event_id     = rep_data.id;
    assign event_sector = rep_data.sector;
    assign event_pads   = {PADS_SMALL'(0), rep_data.pads};

  end

  // ==========================================================================
  // Event register
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_gath_done_s1   <= 1'b0;
      rx_gath_split_s1  <= 1'b0;
      rx_gath_open_s1   <= 1'b0;
      rx_gath_id_s1     <= '0;
      rx_gath_sector_s1 <= '0;
      rx_gath_pads_s1   <= '0;
    end else begin
      rx_gath_done_s1  <= event_done;
      rx_gath_split_s1 <= event_split;
      if (event_done || event_split) begin
        rx_gath_open_s1   <= dec_rx_open[event_id];
        rx_gath_id_s1     <= event_id;
        rx_gath_sector_s1 <= event_sector;
        rx_gath_pads_s1   <= event_pads;
      end
    end
  end

endmodule
