// ============================================================================
// vmt_track_top_two.sv
// Two highest pT values and track count of a candidate
// ============================================================================

module vmt_track_top_two
  import vmt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            eng_top_clear,
    input logic            eng_top_merge,
    input logic [PT_W-1:0] eng_top_pt,

    // values after this cycle's merge
    output logic [    PT_W-1:0] top_eng_first,
    output logic [    PT_W-1:0] top_eng_second,
    output logic [TRACKS_W-1:0] top_eng_count
);

  logic [    PT_W-1:0] top_first;
  logic [    PT_W-1:0] top_second;
  logic [TRACKS_W-1:0] track_count;
  logic [    PT_W-1:0] next_first;
  logic [    PT_W-1:0] next_second;
  logic [TRACKS_W-1:0] next_count;

  always_comb begin
    next_first  = top_first;
    next_second = top_second;
    next_count  = track_count;
    if (eng_top_merge) begin
      next_count = track_count + TRACKS_W'(1);
      if (eng_top_pt > top_first) begin
        next_first  = eng_top_pt;
        next_second = top_first;
      end else if (eng_top_pt > top_second) begin
        next_second = eng_top_pt;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_first   <= '0;
      top_second  <= '0;
      track_count <= '0;
    end else if (eng_top_clear) begin
      top_first   <= '0;
      top_second  <= '0;
      track_count <= '0;
    end else if (eng_top_merge) begin
      top_first   <= next_first;
      top_second  <= next_second;
      track_count <= next_count;
    end
  end

  assign top_eng_first  = next_first;
  assign top_eng_second = next_second;
  assign top_eng_count  = next_count;

endmodule
