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
  // The columns of the event with records still to send are held in order
  // as one-hot selects: first_q is the current column with remain_q records
  // left, second_q and third_q the next two, and beyond_q the rest. The
  // column counts are copied at the header, so that no hit word depends on
  // the trigger table's output, which out_ready steers in a release cycle.
  build_phase_e                              phase_q;
  logic         [PIX_TAG_W-1:0]              tag_q;
  logic         [  COLUMNS-1:0]              first_q;
  logic         [  COLUMNS-1:0]              second_q;
  logic         [  COLUMNS-1:0]              third_q;
  logic         [  COLUMNS-1:0]              beyond_q;
  logic         [  COUNT_W-1:0]              remain_q;
  logic         [  COLUMNS-1:0][COUNT_W-1:0] counts_q;
  logic                                      out_valid_q;
  logic         [PIX_OUT_W-1:0]              out_data_q;
  logic                                      out_last_q;
  logic                                      out_load;

  assign out_load = !out_valid_q || out_ready;

  // ==========================================================================
  // Event
  // ==========================================================================
  pix_event_t               open_event;
  logic                     event_start;
  logic       [COLUMNS-1:0] event_columns;
  logic       [COLUMNS-1:0] event_first;
  logic       [COLUMNS-1:0] event_second;
  logic       [COLUMNS-1:0] event_third;
  logic       [COLUMNS-1:0] event_beyond;
  logic       [COUNT_W-1:0] event_first_count;

  assign open_event  = trigger_builder_event;
  assign event_start = phase_q == BUILD_HEADER && open_event.valid && open_event.tag == tag_q;

  always_comb begin
    for (int column = 0; column < COLUMNS; column++) begin
      event_columns[column] = open_event.column_count[column] != '0;
    end
  end

  // The first three columns with records and the rest are found for every
  // column at once from the columns below it, rather than by three lowest
  // searches in a row, because out_ready reaches these through the trigger
  // table in the cycle of a release.
  always_comb begin
    for (int column = 0; column < COLUMNS; column++) begin
      logic below_one;
      logic below_two;
      logic below_three;
      below_one   = 1'b0;
      below_two   = 1'b0;
      below_three = 1'b0;
      for (int a = 0; a < column; a++) begin
        below_one = below_one || event_columns[a];
        for (int b = a + 1; b < column; b++) begin
          below_two = below_two || (event_columns[a] && event_columns[b]);
          for (int c = b + 1; c < column; c++) begin
            below_three = below_three || (event_columns[a] && event_columns[b] && event_columns[c]);
          end
        end
      end
      event_first[column]  = event_columns[column] && !below_one;
      event_second[column] = event_columns[column] && below_one && !below_two;
      event_third[column]  = event_columns[column] && below_two && !below_three;
      event_beyond[column] = event_columns[column] && below_three;
    end
  end

  always_comb begin
    event_first_count = '0;
    for (int column = 0; column < COLUMNS; column++) begin
      if (event_first[column]) begin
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
  logic      [COLUMNS-1:0] fourth_column;
  logic      [COLUMNS-1:0] fifth_column;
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

  assign first_column  = first_q;
  assign second_column = second_q;
  assign third_column  = third_q;
  assign rest_columns  = second_q | third_q | beyond_q;
  assign fourth_column = lowest(beyond_q);
  assign fifth_column  = lowest(beyond_q & ~fourth_column);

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
        second_count = second_count | counts_q[column];
      end
      if (third_column[column]) begin
        third_count = third_count | counts_q[column];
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
  logic [COLUMNS-1:0] first_next;
  logic [COLUMNS-1:0] second_next;
  logic [COLUMNS-1:0] third_next;
  logic [COLUMNS-1:0] beyond_next;
  logic [COUNT_W-1:0] remain_next;

  always_comb begin
    pending_next = first_column | rest_columns;
    first_next   = first_q;
    second_next  = second_q;
    third_next   = third_q;
    beyond_next  = beyond_q;
    remain_next  = remain_q - COUNT_TWO;
    if (pair_in_first) begin
      if (remain_q == COUNT_TWO) begin
        pending_next = rest_columns;
        remain_next  = second_count;
        first_next   = second_q;
        second_next  = third_q;
        third_next   = fourth_column;
        beyond_next  = beyond_q & ~fourth_column;
      end
    end else if (second_count == COUNT_ONE) begin
      pending_next = rest_columns & ~second_column;
      remain_next  = third_count;
      first_next   = third_q;
      second_next  = fourth_column;
      third_next   = fifth_column;
      beyond_next  = beyond_q & ~fourth_column & ~fifth_column;
    end else begin
      pending_next = rest_columns;
      remain_next  = second_count - COUNT_ONE;
      first_next   = second_q;
      second_next  = third_q;
      third_next   = fourth_column;
      beyond_next  = beyond_q & ~fourth_column;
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
      phase_q <= BUILD_HEADER;
    end else if (state_en) begin
      unique case (phase_q)
        BUILD_HITS: begin
          phase_q <= (pending_next == '0) ? BUILD_TRAILER : BUILD_HITS;
        end
        BUILD_TRAILER: begin
          phase_q <= BUILD_HEADER;
        end
        default: begin
          phase_q <= (open_event.count == '0) ? BUILD_TRAILER : BUILD_HITS;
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

  // The columns and counts load in every header cycle from the event shown,
  // whether it starts or not, so that the header's start decision, which
  // out_ready reaches through the trigger table, enables only the phase.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q  <= '0;
      second_q <= '0;
      third_q  <= '0;
      beyond_q <= '0;
      remain_q <= '0;
    end else if (phase_q == BUILD_HEADER) begin
      first_q  <= event_first;
      second_q <= event_second;
      third_q  <= event_third;
      beyond_q <= event_beyond;
      remain_q <= event_first_count;
    end else if (hits_send) begin
      first_q  <= first_next;
      second_q <= second_next;
      third_q  <= third_next;
      beyond_q <= beyond_next;
      remain_q <= remain_next;
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q == BUILD_HEADER) begin
      counts_q <= open_event.column_count;
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  // The data loads with every free output slot, whether or not a word is
  // ready, which keeps the word's own logic off the enable of 64 flops. It is
  // only read while out_valid is high.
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
    if (out_load) begin
      out_data_q <= word;
    end
  end

  assign out_valid               = out_valid_q;
  assign out_data                = out_data_q;
  assign out_last                = out_last_q;
  assign builder_trigger_release = out_valid_q && out_ready && out_last_q;
  assign builder_regs_event_sent = builder_trigger_release;

endmodule
