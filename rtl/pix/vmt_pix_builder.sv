// ============================================================================
// vmt_pix_builder.sv
// Event builder: header, paired hit words and trailer
// ============================================================================

module vmt_pix_builder
  import vmt_pix_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // The builder starts the event whose tag follows the last trailer, so
    // the next open tag may be shown in the cycle of the release already.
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

  localparam int unsigned COLUMNS = PIX_COLUMNS;
  localparam int unsigned COUNT_W = PIX_COLUMN_COUNT_W;
  localparam logic [COUNT_W-1:0] COUNT_ONE = COUNT_W'(1);
  localparam logic [COUNT_W-1:0] COUNT_TWO = COUNT_W'(2);

  typedef enum logic [1:0] {
    BUILD_HEADER  = 2'd0,
    BUILD_HITS    = 2'd1,
    BUILD_TRAILER = 2'd2
  } build_phase_e;

  function automatic logic [COLUMNS-1:0] lowest(input logic [COLUMNS-1:0] columns);
    return columns & (~columns + COLUMNS'(1));
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================
  // pending_q holds the columns of the event with records still to send, the
  // lowest of them being the current column with remain_q records left.
  build_phase_e                 phase_q;
  logic         [PIX_TAG_W-1:0] tag_q;
  logic         [  COLUMNS-1:0] pending_q;
  logic         [  COUNT_W-1:0] remain_q;
  logic                         out_valid_q;
  logic         [PIX_OUT_W-1:0] out_data_q;
  logic                         out_last_q;
  logic                         out_load;

  assign out_load = !out_valid_q || out_ready;

  // ==========================================================================
  // Event
  // ==========================================================================
  pix_event_t               open_event;
  logic                     event_start;
  logic       [COLUMNS-1:0] event_columns;
  logic       [COUNT_W-1:0] event_first_count;

  assign open_event  = trigger_builder_event;
  assign event_start = phase_q == BUILD_HEADER && open_event.valid && open_event.tag == tag_q;

  always_comb begin
    for (int column = 0; column < COLUMNS; column++) begin
      event_columns[column] = open_event.column_count[column] != '0;
    end
  end

  always_comb begin
    logic [COLUMNS-1:0] first;
    first = lowest(event_columns);
    event_first_count = '0;
    for (int column = 0; column < COLUMNS; column++) begin
      if (first[column]) begin
        event_first_count = event_first_count | open_event.column_count[column];
      end
    end
  end

  // ==========================================================================
  // Record pairing
  // ==========================================================================
  // A hit word takes the current column's two heads, or its last record and
  // the first head of the next pending column. The column after that is
  // looked up too, for a next column that the word empties at once.
  logic      [COLUMNS-1:0] first_column;
  logic      [COLUMNS-1:0] rest_columns;
  logic      [COLUMNS-1:0] second_column;
  logic      [COLUMNS-1:0] third_column;
  pix_half_t               first_head;
  pix_half_t               first_next_head;
  pix_half_t               second_head;
  logic      [COUNT_W-1:0] second_count;
  logic      [COUNT_W-1:0] third_count;
  logic                    pair_in_first;
  logic                    has_second;
  pix_half_t               second_half;
  logic                    hits_ready;
  logic                    hits_send;

  assign first_column  = lowest(pending_q);
  assign rest_columns  = pending_q & ~first_column;
  assign second_column = lowest(rest_columns);
  assign third_column  = lowest(rest_columns & ~second_column);

  always_comb begin
    first_head      = '0;
    first_next_head = '0;
    second_head     = '0;
    second_count    = '0;
    third_count     = '0;
    for (int column = 0; column < COLUMNS; column++) begin
      if (first_column[column]) begin
        first_head      = first_head | column_builder_head[column][0];
        first_next_head = first_next_head | column_builder_head[column][1];
      end
      if (second_column[column]) begin
        second_head  = second_head | column_builder_head[column][0];
        second_count = second_count | open_event.column_count[column];
      end
      if (third_column[column]) begin
        third_count = third_count | open_event.column_count[column];
      end
    end
  end

  assign pair_in_first = remain_q != COUNT_ONE;
  assign has_second = rest_columns != '0;
  assign second_half = pair_in_first ? first_next_head : (has_second ? second_head : '0);
  assign hits_ready    = first_head.valid && (pair_in_first ? first_next_head.valid :
                                              (!has_second || second_head.valid));
  assign hits_send = out_load && phase_q == BUILD_HITS && hits_ready;

  always_comb begin
    for (int column = 0; column < COLUMNS; column++) begin
      builder_column_pop[column] = 2'd0;
      if (hits_send && first_column[column]) begin
        builder_column_pop[column] = pair_in_first ? 2'd2 : 2'd1;
      end
      if (hits_send && second_column[column] && !pair_in_first) begin
        builder_column_pop[column] = 2'd1;
      end
    end
  end

  // columns and count left after this hit word
  logic [COLUMNS-1:0] pending_next;
  logic [COUNT_W-1:0] remain_next;

  always_comb begin
    pending_next = pending_q;
    remain_next  = remain_q - COUNT_TWO;
    if (pair_in_first) begin
      if (remain_q == COUNT_TWO) begin
        pending_next = rest_columns;
        remain_next  = second_count;
      end
    end else if (second_count == COUNT_ONE) begin
      pending_next = rest_columns & ~second_column;
      remain_next  = third_count;
    end else begin
      pending_next = rest_columns;
      remain_next  = second_count - COUNT_ONE;
    end
  end

  // ==========================================================================
  // Words
  // ==========================================================================
  pix_header_t                    header_word;
  pix_hits_word_t                 hits_word;
  pix_trailer_t                   trailer_word;
  logic                           word_valid;
  logic                           word_last;
  logic           [PIX_OUT_W-1:0] word;

  assign header_word.kind      = PIX_WORD_HEADER;
  assign header_word.tag       = open_event.tag;
  assign header_word.l1id      = open_event.l1id;
  assign header_word.bcid      = open_event.bcid;
  assign header_word.count     = open_event.count;
  assign header_word.zero      = '0;
  assign header_word.flags     = open_event.flags;

  assign hits_word.kind        = PIX_WORD_HITS;
  assign hits_word.first       = first_head;
  assign hits_word.second      = second_half;

  assign trailer_word.kind     = PIX_WORD_TRAILER;
  assign trailer_word.tag      = open_event.tag;
  assign trailer_word.l1id_low = open_event.l1id[7:0];
  assign trailer_word.count    = open_event.count;
  assign trailer_word.zero     = '0;
  assign trailer_word.flags    = open_event.flags;

  always_comb begin
    unique case (phase_q)
      BUILD_HITS: begin
        word_valid = hits_ready;
        word_last  = 1'b0;
        word       = hits_word;
      end
      BUILD_TRAILER: begin
        word_valid = 1'b1;
        word_last  = 1'b1;
        word       = trailer_word;
      end
      default: begin
        word_valid = event_start;
        word_last  = 1'b0;
        word       = header_word;
      end
    endcase
  end

  // ==========================================================================
  // Phase and columns
  // ==========================================================================
  logic state_en;

  assign state_en = out_load && word_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q   <= BUILD_HEADER;
      pending_q <= '0;
      remain_q  <= '0;
    end else if (state_en) begin
      unique case (phase_q)
        BUILD_HITS: begin
          phase_q   <= (pending_next == '0) ? BUILD_TRAILER : BUILD_HITS;
          pending_q <= pending_next;
          remain_q  <= remain_next;
        end
        BUILD_TRAILER: begin
          phase_q <= BUILD_HEADER;
        end
        default: begin
          phase_q   <= (event_columns == '0) ? BUILD_TRAILER : BUILD_HITS;
          pending_q <= event_columns;
          remain_q  <= event_first_count;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else if (state_en && phase_q == BUILD_TRAILER) begin
      tag_q <= tag_q + PIX_TAG_W'(1);
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= word_valid;
      out_last_q  <= word_valid && word_last;
    end
  end

  always_ff @(posedge clk) begin
    if (state_en) begin
      out_data_q <= word;
    end
  end

  assign out_valid               = out_valid_q;
  assign out_data                = out_data_q;
  assign out_last                = out_last_q;
  assign builder_trigger_release = out_valid_q && out_ready && out_last_q;
  assign builder_regs_event_sent = builder_trigger_release;

endmodule
