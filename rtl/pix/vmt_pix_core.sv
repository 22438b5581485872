// ============================================================================
// vmt_pix_core.sv
// Sixteen regions, tag counts and region-ordered grants
// ============================================================================

module vmt_pix_core
  import vmt_pix_pkg::*;
(
    input  logic                                                               clk,
    input  logic                                                               rst_n,
    // position of the core, tied to constants by the column
    input  logic            [   PIX_COLUMN_IDX_W-1:0]                          column_core_index,
    input  logic            [     PIX_CORE_ROW_W-1:0]                          column_core_row,
    // [row in core][column in core]
    input  logic            [PIX_CORE_PIXEL_SIDE-1:0][PIX_CORE_PIXEL_SIDE-1:0] column_core_sample,
    // reaches the regions one cycle later
    input  pix_bcast_t                                                         column_core_bcast,
    input  logic            [      PIX_TAG_PTR_W-1:0]                          column_core_open,
    // three cycles after the strobe arrives
    output pix_core_count_t                                                    core_column_count,
    output logic                                                               core_column_busy,
    // taken in a cycle where the pop and the head's valid are both high
    output pix_core_head_t                                                     core_column_head,
    input  logic                                                               column_core_pop,
    // two cycles after the read command arrives
    output pix_mask_rd_t                                                       core_column_mask
);

  localparam int unsigned REGIONS = PIX_CORE_REGIONS;
  localparam int unsigned SIDE = PIX_CORE_SIDE;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned MASK_BIT_W = $clog2(PIX_APB_DATA_W);

  localparam logic [PIX_CORE_COUNT_W-1:0] COUNT_ONE = PIX_CORE_COUNT_W'(1);
  localparam logic [QUEUE_LEVEL_W-1:0] QUEUE_FULL = QUEUE_LEVEL_W'(QUEUE_DEPTH);

  typedef struct packed {
    logic        last;
    pix_record_t record;
  } entry_t;

  // region coordinates and the pixel numbers of the mask window
  localparam int unsigned NUMBER_W = $clog2(PIX_PIXELS);
  localparam int unsigned REGION_IN_CORE_W = $clog2(SIDE);

  logic [REGIONS-1:0][PIX_COORD_W-1:0] region_col;
  logic [REGIONS-1:0][PIX_COORD_W-1:0] region_row;
  logic [REGIONS-1:0][PIX_REGION_PIXELS-1:0][NUMBER_W-1:0] pixel_number;

  for (genvar k = 0; k < REGIONS; k++) begin : g_position
    assign region_col[k] = PIX_COORD_W'({column_core_index, REGION_IN_CORE_W'(k % SIDE)});
    assign region_row[k] = PIX_COORD_W'({column_core_row, REGION_IN_CORE_W'(k / SIDE)});

    for (genvar p = 0; p < PIX_REGION_PIXELS; p++) begin : g_pixel
      assign pixel_number[k][p] = NUMBER_W'(PIX_COLS) * (NUMBER_W'(PIX_REGION_SIDE) *
          NUMBER_W'(region_row[k]) + NUMBER_W'(p / PIX_REGION_SIDE)) +
          NUMBER_W'(PIX_REGION_SIDE) * NUMBER_W'(region_col[k]) + NUMBER_W'(p % PIX_REGION_SIDE);
    end
  end

  // ==========================================================================
  // Broadcast and sample stage
  // ==========================================================================
  // The strobe fields load only with a strobe, and the samples too, which
  // keeps the regions quiet between crossings. The column holds its samples
  // from the capture until after the strobe has reached the core.
  logic                                                           strobe_q;
  pix_strobe_t                                                    strobe_fields_q;
  logic        [PIX_CORE_PIXEL_SIDE-1:0][PIX_CORE_PIXEL_SIDE-1:0] sample_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_q <= 1'b0;
    end else begin
      strobe_q <= column_core_bcast.strobe.strobe;
    end
  end

  always_ff @(posedge clk) begin
    if (column_core_bcast.strobe.strobe) begin
      strobe_fields_q <= column_core_bcast.strobe;
      sample_q        <= column_core_sample;
    end
  end

  // ==========================================================================
  // Mask commands
  // ==========================================================================
  // Each row of regions takes a mask write through registers of its own,
  // loaded only when the word falls in that row. The word match is thus
  // decoded here once per row, and every register differs from those of
  // the other rows, so synthesis cannot merge them into one net that
  // drives the sample logic of every region in the matrix.
  localparam int unsigned LINE_W = (PIX_REGION_SIDE > 1) ? $clog2(PIX_REGION_SIDE) : 1;
  localparam int unsigned ROW_BITS = PIX_CORE_PIXEL_SIDE;
  localparam int unsigned SLICE_SHIFT = $clog2(ROW_BITS);
  localparam int unsigned SLICES = PIX_APB_DATA_W / ROW_BITS;
  localparam int unsigned SLICE_W = (SLICES > 1) ? $clog2(SLICES) : 1;

  if ((1 << SLICE_SHIFT) != ROW_BITS || PIX_APB_DATA_W % ROW_BITS != 0) begin : g_row_word_check
    $error("a pixel row of a core must fill one aligned slice of a mask word");
  end

  logic      [SIDE-1:0][PIX_REGION_SIDE-1:0][PIX_MASK_WORD_W-1:0] row_word;
  logic      [SIDE-1:0][        SLICE_W-1:0]                      row_slice;
  logic      [SIDE-1:0]                                           row_write;
  logic      [SIDE-1:0][         LINE_W-1:0]                      row_line;
  logic      [SIDE-1:0]                                           row_write_q;
  logic      [SIDE-1:0][         LINE_W-1:0]                      row_line_q;
  pix_mask_e [SIDE-1:0]                                           row_select_q;
  logic      [SIDE-1:0][       ROW_BITS-1:0]                      row_data_q;

  for (genvar row = 0; row < SIDE; row++) begin : g_row
    for (genvar line = 0; line < PIX_REGION_SIDE; line++) begin : g_line
      assign row_word[row][line] =
          PIX_MASK_WORD_W'(pixel_number[SIDE*row][PIX_REGION_SIDE*line] >> MASK_BIT_W);
    end

    assign row_slice[row] = SLICE_W'(pixel_number[SIDE*row][0] >> SLICE_SHIFT);
  end

  always_comb begin
    for (int row = 0; row < SIDE; row++) begin
      row_write[row] = 1'b0;
      row_line[row]  = '0;
      for (int line = 0; line < PIX_REGION_SIDE; line++) begin
        if (column_core_bcast.mask.word == row_word[row][line]) begin
          row_write[row] = column_core_bcast.mask.write;
          row_line[row]  = LINE_W'(line);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_write_q <= '0;
    end else begin
      row_write_q <= row_write;
    end
  end

  always_ff @(posedge clk) begin
    for (int row = 0; row < SIDE; row++) begin
      if (row_write[row]) begin
        row_line_q[row]   <= row_line[row];
        row_select_q[row] <= column_core_bcast.mask.select;
        row_data_q[row]   <= column_core_bcast.mask.data[ROW_BITS*row_slice[row]+:ROW_BITS];
      end
    end
  end

  // mask read command
  logic                            mask_read_q;
  pix_mask_e                       mask_select_q;
  logic      [PIX_MASK_WORD_W-1:0] mask_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_read_q <= 1'b0;
    end else begin
      mask_read_q <= column_core_bcast.mask.read;
    end
  end

  always_ff @(posedge clk) begin
    if (column_core_bcast.mask.read) begin
      mask_select_q <= column_core_bcast.mask.select;
      mask_word_q   <= column_core_bcast.mask.word;
    end
  end

  // what each row of regions sees
  pix_bcast_t [SIDE-1:0] row_bcast;

  always_comb begin
    for (int row = 0; row < SIDE; row++) begin
      row_bcast[row].strobe = strobe_fields_q;
      row_bcast[row].strobe.strobe = strobe_q;
      row_bcast[row].mask.write = row_write_q[row];
      row_bcast[row].mask.read = 1'b0;
      row_bcast[row].mask.select = row_select_q[row];
      row_bcast[row].mask.word = row_word[row][row_line_q[row]];
      row_bcast[row].mask.data = PIX_APB_DATA_W'(row_data_q[row]) << (ROW_BITS * row_slice[row]);
    end
  end

  // ==========================================================================
  // Regions
  // ==========================================================================
  logic                                               read_valid;
  logic        [PIX_TAG_W-1:0]                        region_tag_q;
  logic        [  REGIONS-1:0]                        grant_q;
  logic        [  REGIONS-1:0]                        region_req;
  pix_record_t [  REGIONS-1:0]                        region_record;
  logic        [  REGIONS-1:0]                        region_triggered;
  logic        [  REGIONS-1:0]                        region_lost;
  logic        [  REGIONS-1:0]                        region_busy;
  logic        [  REGIONS-1:0][PIX_REGION_PIXELS-1:0] region_enable;
  logic        [  REGIONS-1:0][PIX_REGION_PIXELS-1:0] region_inject;

  for (genvar k = 0; k < REGIONS; k++) begin : g_region
    logic [PIX_REGION_PIXELS-1:0] sample;

    for (genvar p = 0; p < PIX_REGION_PIXELS; p++) begin : g_pixel
      assign sample[p] = sample_q[PIX_REGION_SIDE*(k/SIDE)+p/PIX_REGION_SIDE]
          [PIX_REGION_SIDE*(k%SIDE)+p%PIX_REGION_SIDE];
    end

    vmt_pix_region u_region (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .core_region_col        (region_col[k]),
        .core_region_row        (region_row[k]),
        .core_region_sample     (sample),
        .core_region_bcast      (row_bcast[k/SIDE]),
        .core_region_read_valid (read_valid),
        .core_region_read_tag   (region_tag_q),
        .core_region_grant      (grant_q[k]),
        .region_core_req        (region_req[k]),
        .region_core_record     (region_record[k]),
        .region_core_triggered  (region_triggered[k]),
        .region_core_lost       (region_lost[k]),
        .region_core_busy       (region_busy[k]),
        .region_core_mask_enable(region_enable[k]),
        .region_core_mask_inject(region_inject[k])
    );
  end

  // ==========================================================================
  // Strobe counts
  // ==========================================================================
  // The regions show their result in the cycle after they apply the strobe.
  logic                        strobe_s1;
  logic                        accept_s1;
  logic [       PIX_TAG_W-1:0] tag_s1;
  logic [PIX_CORE_COUNT_W-1:0] triggered_sum;
  logic [PIX_CORE_COUNT_W-1:0] lost_sum;
  logic                        count_valid_q;
  logic                        count_accept_q;
  logic [PIX_CORE_COUNT_W-1:0] count_triggered_q;
  logic [PIX_CORE_COUNT_W-1:0] count_lost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_s1     <= 1'b0;
      count_valid_q <= 1'b0;
    end else begin
      strobe_s1     <= strobe_q;
      count_valid_q <= strobe_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (strobe_q) begin
      accept_s1 <= strobe_fields_q.accept;
      tag_s1    <= strobe_fields_q.tag;
    end
  end

  always_comb begin
    triggered_sum = '0;
    lost_sum      = '0;
    for (int k = 0; k < REGIONS; k++) begin
      triggered_sum = triggered_sum + PIX_CORE_COUNT_W'(region_triggered[k]);
      lost_sum      = lost_sum + PIX_CORE_COUNT_W'(region_lost[k]);
    end
  end

  always_ff @(posedge clk) begin
    if (strobe_s1) begin
      count_accept_q    <= accept_s1;
      count_triggered_q <= triggered_sum;
      count_lost_q      <= lost_sum;
    end
  end

  assign core_column_count.valid     = count_valid_q;
  assign core_column_count.accept    = count_accept_q;
  assign core_column_count.triggered = count_triggered_q;
  assign core_column_count.lost      = count_lost_q;

  // ==========================================================================
  // Tag counts
  // ==========================================================================
  // Each entry holds the grants of its tag, written at an accepted strobe.
  // The grants left of the read tag are counted down in remaining_q rather
  // than in the table, which keeps the table off the grant path.
  logic [        PIX_TAGS-1:0][PIX_CORE_COUNT_W-1:0] tag_count_q;
  logic [        PIX_TAGS-1:0]                       tag_pending;
  logic                                              decide;
  logic [PIX_CORE_COUNT_W-1:0]                       remaining;

  for (genvar t = 0; t < PIX_TAGS; t++) begin : g_tag
    logic fill;

    assign fill = strobe_s1 && accept_s1 && tag_s1 == PIX_TAG_W'(t);
    assign tag_pending[t] = tag_count_q[t] != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tag_count_q[t] <= '0;
      end else if (fill) begin
        tag_count_q[t] <= triggered_sum;
      end
    end
  end

  // ==========================================================================
  // Read pointer
  // ==========================================================================
  // A tag is readable between the read pointer and the open pointer. Once
  // the tag of the pointer has no grant left, the pointer moves in one step
  // to the next readable tag with records, or to the open pointer, so tags
  // with a zero count cost no cycle. It never moves in a cycle that decides
  // a grant, because the regions take that grant against the same tag in the
  // next cycle.
  logic [   PIX_TAG_PTR_W-1:0] open_q;
  logic [        PIX_TAGS-1:0] open_select_q;
  logic [   PIX_TAG_PTR_W-1:0] read_ptr_q;
  logic [        PIX_TAGS-1:0] read_select_q;
  logic [        PIX_TAGS-1:0] read_above_q;
  logic [PIX_CORE_COUNT_W-1:0] remaining_q;
  logic                        move;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q        <= '0;
      open_select_q <= PIX_TAGS'(1);
    end else begin
      open_q <= column_core_open;
      for (int t = 0; t < PIX_TAGS; t++) begin
        open_select_q[t] <= column_core_open[PIX_TAG_W-1:0] == PIX_TAG_W'(t);
      end
    end
  end

  assign read_valid = open_q != read_ptr_q;
  assign remaining  = remaining_q;
  assign move       = read_valid && remaining == '0;

  // Tags with grants ahead of the pointer. A tag is marked as the open
  // pointer passes it with a nonzero count, which the open pointer does one
  // tag at a time, and cleared as the read pointer lands on it.
  logic [PIX_TAGS-1:0] ready_q;
  logic [PIX_TAGS-1:0] opening;
  logic [PIX_TAGS-1:0] landing;
  logic [PIX_TAGS-1:0] next_select_q;
  logic                next_lap_q;

  assign opening = (column_core_open != open_q) ? open_select_q & tag_pending : '0;
  assign landing = move ? next_select_q : read_select_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else begin
      ready_q <= (ready_q | opening) & ~landing;
    end
  end

  // The next tag is searched a cycle ahead and taken with the move. A search
  // that missed the last move or a tag opened in the last cycle stops short,
  // at the open pointer of its cycle or at the pointer itself, and the next
  // move goes on from there, so no tag with grants is passed.
  logic [PIX_TAGS-1:0] ahead_this_lap;
  logic [PIX_TAGS-1:0] ahead_next_lap;
  logic [PIX_TAGS-1:0] this_lap_select;
  logic [PIX_TAGS-1:0] next_lap_select;
  logic [PIX_TAGS-1:0] next_select;
  logic                next_lap;

  assign ahead_this_lap = ready_q & read_above_q;
  assign ahead_next_lap = ready_q & ~read_above_q;

  always_comb begin
    this_lap_select = '0;
    next_lap_select = '0;
    for (int t = PIX_TAGS - 1; t >= 0; t--) begin
      if (ahead_this_lap[t]) begin
        this_lap_select    = '0;
        this_lap_select[t] = 1'b1;
      end
      if (ahead_next_lap[t]) begin
        next_lap_select    = '0;
        next_lap_select[t] = 1'b1;
      end
    end
  end

  always_comb begin
    next_select = open_select_q;
    next_lap    = open_q[PIX_TAG_W];
    if (ahead_this_lap != '0) begin
      next_select = this_lap_select;
      next_lap    = read_ptr_q[PIX_TAG_W];
    end else if (ahead_next_lap != '0) begin
      next_select = next_lap_select;
      next_lap    = !read_ptr_q[PIX_TAG_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_select_q <= PIX_TAGS'(1);
      next_lap_q    <= 1'b0;
    end else begin
      next_select_q <= next_select;
      next_lap_q    <= next_lap;
    end
  end

  // tag, count and upper tags of the next tag and the count of the read tag
  logic [       PIX_TAG_W-1:0] next_tag;
  logic [PIX_CORE_COUNT_W-1:0] next_count;
  logic [        PIX_TAGS-1:0] next_above;
  logic [PIX_CORE_COUNT_W-1:0] read_count;

  always_comb begin
    logic below;
    below      = 1'b0;
    next_tag   = '0;
    next_count = '0;
    read_count = '0;
    for (int t = 0; t < PIX_TAGS; t++) begin
      next_above[t] = below;
      below         = below | next_select_q[t];
      if (next_select_q[t]) begin
        next_tag   = next_tag | PIX_TAG_W'(t);
        next_count = next_count | tag_count_q[t];
      end
      if (read_select_q[t]) begin
        read_count = read_count | tag_count_q[t];
      end
    end
  end

  // The regions compare against a copy of the pointer's tag, which keeps
  // their load off the pointer's own step.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q    <= '0;
      read_select_q <= PIX_TAGS'(1);
      read_above_q  <= ~PIX_TAGS'(1);
      region_tag_q  <= '0;
    end else if (move) begin
      read_ptr_q    <= {next_lap_q, next_tag};
      read_select_q <= next_select_q;
      read_above_q  <= next_above;
      region_tag_q  <= next_tag;
    end
  end

  // While the pointer waits at the open pointer its count follows the
  // table, so it holds the fill of the tag by the time the tag opens.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining_q <= '0;
    end else if (move) begin
      remaining_q <= next_count;
    end else if (!read_valid) begin
      remaining_q <= read_count;
    end else if (decide) begin
      remaining_q <= remaining_q - COUNT_ONE;
    end
  end

  // ==========================================================================
  // Grants
  // ==========================================================================
  // A region keeps its request up in the cycle of its grant, so the grant in
  // flight masks it. Credits are the free queue entries less that grant.
  logic [      REGIONS-1:0] pending;
  logic [      REGIONS-1:0] grant;
  logic                     credit;
  logic                     last_q;
  logic [QUEUE_LEVEL_W-1:0] level_q;

  assign pending = region_req & ~grant_q;
  assign credit  = level_q + QUEUE_LEVEL_W'(grant_q != '0) < QUEUE_FULL;
  assign decide  = read_valid && remaining != '0 && credit && pending != '0;

  always_comb begin
    grant = '0;
    for (int k = REGIONS - 1; k >= 0; k--) begin
      if (pending[k]) begin
        grant    = '0;
        grant[k] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= '0;
    end else if (decide || grant_q != '0) begin
      grant_q <= decide ? grant : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      last_q <= remaining == COUNT_ONE;
    end
  end

  // ==========================================================================
  // Skid queue
  // ==========================================================================
  entry_t [QUEUE_DEPTH-1:0] queue_q;
  entry_t                   push_entry;
  logic                     push;
  logic                     pop;
  logic   [QUEUE_PTR_W-1:0] queue_write_q;
  logic   [QUEUE_PTR_W-1:0] queue_read_q;

  assign push = grant_q != '0;
  assign pop  = column_core_pop;

  always_comb begin
    push_entry      = '0;
    push_entry.last = last_q;
    for (int k = 0; k < REGIONS; k++) begin
      if (grant_q[k]) begin
        push_entry.record = push_entry.record | region_record[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      queue_q[queue_write_q] <= push_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      level_q       <= '0;
    end else begin
      if (push) begin
        queue_write_q <= queue_write_q + QUEUE_PTR_W'(1);
      end
      if (pop) begin
        queue_read_q <= queue_read_q + QUEUE_PTR_W'(1);
      end
      if (push != pop) begin
        level_q <= push ? level_q + QUEUE_LEVEL_W'(1) : level_q - QUEUE_LEVEL_W'(1);
      end
    end
  end

  assign core_column_head.valid  = level_q != '0;
  assign core_column_head.last   = queue_q[queue_read_q].last;
  assign core_column_head.record = queue_q[queue_read_q].record;

  // ==========================================================================
  // Busy
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_column_busy <= 1'b0;
    end else begin
      core_column_busy <= region_busy != '0;
    end
  end

  // ==========================================================================
  // Mask read
  // ==========================================================================
  logic [PIX_APB_DATA_W-1:0] mask_word;
  logic                      mask_valid_q;
  logic [PIX_APB_DATA_W-1:0] mask_data_q;

  always_comb begin
    mask_word = '0;
    for (int k = 0; k < REGIONS; k++) begin
      for (int p = 0; p < PIX_REGION_PIXELS; p++) begin
        if (mask_word_q == PIX_MASK_WORD_W'(pixel_number[k][p] >> MASK_BIT_W)) begin
          mask_word[MASK_BIT_W'(pixel_number[k][p])] =
              (mask_select_q == PIX_MASK_ENABLE) ? region_enable[k][p] : region_inject[k][p];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_valid_q <= 1'b0;
    end else begin
      mask_valid_q <= mask_read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (mask_read_q) begin
      mask_data_q <= mask_word;
    end
  end

  assign core_column_mask.valid = mask_valid_q;
  assign core_column_mask.data  = mask_data_q;

endmodule
