// ============================================================================
// vmt_pix_builder_chk.sv
// Event builder word, order and rate assertions
// ============================================================================

module vmt_pix_builder_chk
  import vmt_pix_pkg::*;
#(
    localparam int unsigned COLUMNS = PIX_COLUMNS
) (
    input logic clk,
    // The assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input pix_event_t                      trigger_builder_event,
    input logic                            builder_trigger_release,
    input pix_half_t  [  COLUMNS-1:0][1:0] column_builder_head,
    input logic       [  COLUMNS-1:0][1:0] builder_column_pop,
    input logic                            out_valid,
    input logic                            out_ready,
    input logic       [PIX_OUT_W-1:0]      out_data,
    input logic                            out_last,
    input logic                            builder_regs_event_sent
);

  // ==========================================================================
  // Reset gate
  // ==========================================================================
  // Reset loads a key rather than a single bit, so that no random start state
  // passes for a reset and nothing is checked before the first one.
  localparam logic [31:0] RESET_KEY = 32'h6a09_e667;

  logic [31:0] reset_key_q;
  logic        reset_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_key_q <= RESET_KEY;
    end
  end

  assign reset_seen = reset_key_q == RESET_KEY;

  localparam int unsigned COUNT_W = PIX_EVENT_COUNT_W;
  localparam int unsigned KEY_W = PIX_COLUMN_IDX_W + PIX_CORE_ROW_W + PIX_CORE_INDEX_W;

  function automatic logic [KEY_W-1:0] order_key(input logic [PIX_COORD_W-1:0] col_field,
                                                 input logic [PIX_COORD_W-1:0] row_field);
    int unsigned col;
    int unsigned row;
    col = 32'(col_field);
    row = 32'(row_field);
    return {
      PIX_COLUMN_IDX_W'(col / PIX_CORE_SIDE),
      PIX_CORE_ROW_W'(row / PIX_CORE_SIDE),
      PIX_CORE_INDEX_W'(PIX_CORE_SIDE * (row % PIX_CORE_SIDE) + col % PIX_CORE_SIDE)
    };
  endfunction

  function automatic logic tot_clean(input logic [PIX_REGION_PIXELS-1:0] hit_map,
                                     input logic [PIX_REGION_PIXELS-1:0][PIX_TOT_W-1:0] tot);
    logic clean;
    clean = hit_map != '0;
    for (int p = 0; p < PIX_REGION_PIXELS; p++) begin
      if (!hit_map[p] && tot[p] != '0) begin
        clean = 1'b0;
      end
    end
    return clean;
  endfunction

  // ==========================================================================
  // Output handshake
  // ==========================================================================
  pix_word_e      kind;
  pix_header_t    header;
  // the type bits are read once, as kind
  /* verilator lint_off UNUSEDSIGNAL */
  pix_hits_word_t hits;
  pix_trailer_t   trailer;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           load;
  logic           load_q;
  logic           new_word;

  assign kind     = pix_word_e'(out_data[PIX_OUT_W-1-:2]);
  assign header   = out_data;
  assign hits     = out_data;
  assign trailer  = out_data;
  assign load     = !out_valid || out_ready;
  assign new_word = out_valid && load_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q <= 1'b1;
    end else begin
      load_q <= load;
    end
  end

  ast_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ) && $stable(
      out_last
  ))
  else $error("output word changed under backpressure");

  ast_out_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid |-> kind != PIX_WORD_NONE && out_last == (kind == PIX_WORD_TRAILER))
  else $error("word type %0d with last %0b", $sampled(kind), $sampled(out_last));

  ast_release :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      builder_trigger_release == (out_valid && out_ready && out_last) &&
      builder_regs_event_sent == builder_trigger_release)
  else $error("release differs from the trailer's handshake");

  // ==========================================================================
  // Event as loaded
  // ==========================================================================
  // The state follows the words as they enter the output register. The
  // effective values below include the word that entered in this cycle.
  logic                                                active_q;
  logic        [PIX_TAG_W-1:0]                         tag_q;
  pix_header_t                                         header_q;
  logic        [  COLUMNS-1:0][PIX_COLUMN_COUNT_W-1:0] counts_q;
  logic        [  COUNT_W-1:0]                         records_q;
  logic        [  COLUMNS-1:0][PIX_COLUMN_COUNT_W-1:0] column_records_q;
  logic                                                key_valid_q;
  logic        [    KEY_W-1:0]                         key_q;

  logic                                                active;
  logic        [PIX_TAG_W-1:0]                         next_tag;
  pix_header_t                                         event_header;
  logic        [  COLUMNS-1:0][PIX_COLUMN_COUNT_W-1:0] counts;
  logic        [  COUNT_W-1:0]                         records;
  logic        [  COLUMNS-1:0][PIX_COLUMN_COUNT_W-1:0] column_records;
  logic                                                key_valid;
  logic        [    KEY_W-1:0]                         key;
  logic        [  COUNT_W-1:0]                         halves;
  logic        [  COUNT_W-1:0]                         count_sum;

  logic        [    KEY_W-1:0]                         first_key;
  logic        [    KEY_W-1:0]                         second_key;
  logic                                                first_clean;
  logic                                                second_clean;

  assign halves       = COUNT_W'(hits.first.valid) + COUNT_W'(hits.second.valid);
  assign first_key    = order_key(hits.first.record.col, hits.first.record.row);
  assign second_key   = order_key(hits.second.record.col, hits.second.record.row);
  assign first_clean  = tot_clean(hits.first.record.hit_map, hits.first.record.tot);
  assign second_clean = tot_clean(hits.second.record.hit_map, hits.second.record.tot);

  always_comb begin
    count_sum = '0;
    for (int column = 0; column < COLUMNS; column++) begin
      count_sum = count_sum + COUNT_W'(trigger_builder_event.column_count[column]);
    end
  end

  always_comb begin
    active         = active_q;
    next_tag       = tag_q;
    event_header   = header_q;
    counts         = counts_q;
    records        = records_q;
    column_records = column_records_q;
    key_valid      = key_valid_q;
    key            = key_q;
    if (new_word) begin
      unique case (kind)
        PIX_WORD_HEADER: begin
          active         = 1'b1;
          event_header   = header;
          counts         = trigger_builder_event.column_count;
          records        = '0;
          column_records = '0;
          key_valid      = 1'b0;
        end
        PIX_WORD_HITS: begin
          records = records_q + halves;
          if (hits.first.valid) begin
            column_records[32'(hits.first.record.col)/PIX_CORE_SIDE] += PIX_COLUMN_COUNT_W'(1);
            key_valid = 1'b1;
            key       = first_key;
          end
          if (hits.second.valid) begin
            column_records[32'(hits.second.record.col)/PIX_CORE_SIDE] += PIX_COLUMN_COUNT_W'(1);
            key = second_key;
          end
        end
        PIX_WORD_TRAILER: begin
          active   = 1'b0;
          next_tag = tag_q + PIX_TAG_W'(1);
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q         <= 1'b0;
      tag_q            <= '0;
      header_q         <= '0;
      counts_q         <= '0;
      records_q        <= '0;
      column_records_q <= '0;
      key_valid_q      <= 1'b0;
      key_q            <= '0;
    end else begin
      active_q         <= active;
      tag_q            <= next_tag;
      header_q         <= event_header;
      counts_q         <= counts;
      records_q        <= records;
      column_records_q <= column_records;
      key_valid_q      <= key_valid;
      key_q            <= key;
    end
  end

  // ==========================================================================
  // Words
  // ==========================================================================
  ast_header_place :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      new_word && kind == PIX_WORD_HEADER |-> !active_q && header.tag == tag_q && header.zero == '0)
  else $error("header of tag %0d inside an event or out of order", $sampled(header.tag));

  ast_header_event :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      new_word && kind == PIX_WORD_HEADER |-> trigger_builder_event.valid &&
      header.tag == trigger_builder_event.tag && header.l1id == trigger_builder_event.l1id &&
      header.bcid == trigger_builder_event.bcid && header.count == trigger_builder_event.count &&
      header.flags == trigger_builder_event.flags && header.count == count_sum)
  else $error("header differs from the open event");

  ast_hits_place :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      new_word && kind == PIX_WORD_HITS |-> active_q && hits.first.valid &&
      records_q < header_q.count &&
      hits.second.valid == (records_q + COUNT_W'(1) < header_q.count) &&
      (hits.second.valid || hits.second == '0))
  else
    $error("hit word with %0d of %0d records sent", $sampled(records_q), $sampled(header_q.count));

  ast_hits_clean :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      new_word && kind == PIX_WORD_HITS |-> first_clean && (!hits.second.valid || second_clean))
  else $error("record with an empty hit map or a ToT outside it");

  ast_hits_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      new_word && kind == PIX_WORD_HITS |-> (!key_valid_q || first_key > key_q) &&
      (!hits.second.valid || second_key > first_key))
  else $error("records out of readout order");

  ast_hits_columns :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      new_word && kind == PIX_WORD_HITS |->
      column_records[32'(hits.first.record.col)/PIX_CORE_SIDE] <=
      counts_q[32'(hits.first.record.col)/PIX_CORE_SIDE] &&
      column_records[32'(hits.second.record.col)/PIX_CORE_SIDE] <=
      counts_q[32'(hits.second.record.col)/PIX_CORE_SIDE])
  else $error("more records from a column than its count");

  ast_trailer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      new_word && kind == PIX_WORD_TRAILER |-> active_q && records_q == header_q.count &&
      trailer.tag == header_q.tag && trailer.l1id_low == header_q.l1id[7:0] &&
      trailer.count == header_q.count && trailer.flags == header_q.flags && trailer.zero == '0)
  else $error("trailer differs from its header or the records sent");

  // ==========================================================================
  // Pops
  // ==========================================================================
  // The records of the event are numbered in readout order. The next word
  // needs records n and n + 1, and the column of each follows from the
  // column counts, so the heads that hold them are known here.
  logic      [COLUMNS-1:0] need_first;
  logic      [COLUMNS-1:0] need_next_same;
  logic      [COLUMNS-1:0] need_next_other;
  logic                    records_waiting;
  logic                    hits_due;
  logic                    trailer_due;
  logic                    header_due;
  logic      [COUNT_W-1:0] popped;
  logic                    pop_match;
  pix_half_t               pop_first;
  pix_half_t               pop_second;

  always_comb begin
    logic [COUNT_W-1:0] start;
    logic [COUNT_W-1:0] stop;
    start           = '0;
    need_first      = '0;
    need_next_same  = '0;
    need_next_other = '0;
    for (int column = 0; column < COLUMNS; column++) begin
      stop = start + COUNT_W'(counts[column]);
      if (records >= start && records < stop) begin
        need_first[column]     = 1'b1;
        need_next_same[column] = records + COUNT_W'(1) < stop;
      end else if (records + COUNT_W'(1) >= start && records + COUNT_W'(1) < stop) begin
        need_next_other[column] = 1'b1;
      end
      start = stop;
    end
  end

  always_comb begin
    records_waiting = 1'b1;
    popped          = '0;
    pop_match       = 1'b1;
    pop_first       = '0;
    pop_second      = '0;
    for (int column = COLUMNS - 1; column >= 0; column--) begin
      if ((need_first[column] && !column_builder_head[column][0].valid) ||
          (need_next_same[column] && !column_builder_head[column][1].valid) ||
          (need_next_other[column] && !column_builder_head[column][0].valid)) begin
        records_waiting = 1'b0;
      end
      popped = popped + COUNT_W'(builder_column_pop[column]);
      if (builder_column_pop[column] !=
          2'(need_first[column]) + 2'(need_next_same[column]) + 2'(need_next_other[column])) begin
        pop_match = 1'b0;
      end
      if (builder_column_pop[column] == 2'd2) begin
        pop_first  = column_builder_head[column][0];
        pop_second = column_builder_head[column][1];
      end else if (builder_column_pop[column] == 2'd1) begin
        pop_second = pop_first;
        pop_first  = column_builder_head[column][0];
      end
    end
  end

  assign hits_due = active && records < event_header.count;
  assign trailer_due = active && records == event_header.count;
  assign header_due  = !active && trigger_builder_event.valid && trigger_builder_event.tag == next_tag;

  ast_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      popped != '0 |-> load && hits_due && pop_match)
  else $error("pop of records other than the next of the event");

  ast_pop_word :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      popped != '0 |=> out_valid && kind == PIX_WORD_HITS && hits.first == $past(
      pop_first
  ) && hits.second == $past(
      pop_second
  ))
  else $error("hit word differs from the records popped");

  ast_word_popped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      load && popped == '0 |=> !out_valid || kind != PIX_WORD_HITS)
  else $error("hit word without a pop");

  // ==========================================================================
  // Rate
  // ==========================================================================
  ast_rate_hits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      load && hits_due && records_waiting |-> popped != '0)
  else $error("records wait and no hit word left");

  ast_rate_trailer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      load && trailer_due |=> out_valid && kind == PIX_WORD_TRAILER)
  else $error("trailer due and not sent");

  ast_rate_header :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      load && header_due |=> out_valid && kind == PIX_WORD_HEADER)
  else $error("open event waits and no header left");

endmodule

bind vmt_pix_builder vmt_pix_builder_chk u_builder_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .trigger_builder_event  (trigger_builder_event),
    .builder_trigger_release(builder_trigger_release),
    .column_builder_head    (column_builder_head),
    .builder_column_pop     (builder_column_pop),
    .out_valid              (out_valid),
    .out_ready              (out_ready),
    .out_data               (out_data),
    .out_last               (out_last),
    .builder_regs_event_sent(builder_regs_event_sent)
);
