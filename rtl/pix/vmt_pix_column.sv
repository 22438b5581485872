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
    // captured in the cycle bx_column_capture is high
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

  localparam int unsigned CORES = PIX_CORE_ROWS;
  localparam int unsigned GROUPS = (CORES + 1) / 2;
  localparam int unsigned GROUP_COUNT_W = PIX_CORE_COUNT_W + 1;
  localparam int unsigned WORK_DEPTH = PIX_TAGS;
  localparam int unsigned WORK_IDX_W = PIX_TAG_W;
  localparam int unsigned WORK_PTR_W = PIX_TAG_PTR_W;

  // ==========================================================================
  // Sample capture
  // ==========================================================================
  logic [PIX_ROWS-1:0][PIX_CORE_PIXEL_SIDE-1:0] sample_q;

  always_ff @(posedge clk) begin
    if (bx_column_capture) begin
      sample_q <= pix_hit;
    end
  end

  // ==========================================================================
  // Broadcast and open pointer stage
  // ==========================================================================
  pix_bcast_t                     bcast_q;
  logic       [PIX_TAG_PTR_W-1:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcast_q <= '0;
      open_q  <= '0;
    end else begin
      bcast_q <= bx_column_bcast;
      open_q  <= trigger_column_open;
    end
  end

  // ==========================================================================
  // Cores
  // ==========================================================================
  pix_core_count_t [CORES-1:0] core_count;
  logic            [CORES-1:0] core_busy;
  pix_core_head_t  [CORES-1:0] core_head;
  logic            [CORES-1:0] core_pop;
  pix_mask_rd_t    [CORES-1:0] core_mask;

  for (genvar core = 0; core < CORES; core++) begin : g_core
    vmt_pix_core u_core (
        .clk               (clk),
        .rst_n             (rst_n),
        .column_core_index (PIX_COLUMN_IDX_W'(COLUMN)),
        .column_core_row   (PIX_CORE_ROW_W'(core)),
        .column_core_sample(sample_q[PIX_CORE_PIXEL_SIDE*core+:PIX_CORE_PIXEL_SIDE]),
        .column_core_bcast (bcast_q),
        .column_core_open  (open_q),
        .core_column_count (core_count[core]),
        .core_column_busy  (core_busy[core]),
        .core_column_head  (core_head[core]),
        .column_core_pop   (core_pop[core]),
        .core_column_mask  (core_mask[core])
    );
  end

  // ==========================================================================
  // Count tree
  // ==========================================================================
  // Every core reports the same strobe in the same cycle, so the first core's
  // valid and accept stand for all of them.
  logic                                 group_valid_q;
  logic                                 group_accept_q;
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] group_triggered_q;
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] group_lost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_q  <= 1'b0;
      group_accept_q <= 1'b0;
    end else begin
      group_valid_q  <= core_count[0].valid;
      group_accept_q <= core_count[0].valid && core_count[0].accept;
    end
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    localparam int unsigned FIRST = 2 * group;
    localparam int unsigned LAST = (FIRST + 1 < CORES) ? FIRST + 1 : FIRST;

    logic [GROUP_COUNT_W-1:0] triggered_sum;
    logic [GROUP_COUNT_W-1:0] lost_sum;

    always_comb begin
      triggered_sum = GROUP_COUNT_W'(core_count[FIRST].triggered);
      lost_sum      = GROUP_COUNT_W'(core_count[FIRST].lost);
      if (LAST != FIRST) begin
        triggered_sum = triggered_sum + GROUP_COUNT_W'(core_count[LAST].triggered);
        lost_sum      = lost_sum + GROUP_COUNT_W'(core_count[LAST].lost);
      end
    end

    always_ff @(posedge clk) begin
      if (core_count[0].valid) begin
        group_triggered_q[group] <= triggered_sum;
        group_lost_q[group]      <= lost_sum;
      end
    end
  end

  logic [PIX_COLUMN_COUNT_W-1:0] column_triggered_sum;
  logic [PIX_COLUMN_COUNT_W-1:0] column_lost_sum;
  logic                          count_valid_q;
  logic                          count_accept_q;
  logic [PIX_COLUMN_COUNT_W-1:0] count_triggered_q;
  logic [PIX_COLUMN_COUNT_W-1:0] count_lost_q;

  always_comb begin
    column_triggered_sum = '0;
    column_lost_sum      = '0;
    for (int group = 0; group < GROUPS; group++) begin
      column_triggered_sum = column_triggered_sum + PIX_COLUMN_COUNT_W'(group_triggered_q[group]);
      column_lost_sum      = column_lost_sum + PIX_COLUMN_COUNT_W'(group_lost_q[group]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_q  <= 1'b0;
      count_accept_q <= 1'b0;
    end else begin
      count_valid_q  <= group_valid_q;
      count_accept_q <= group_accept_q;
    end
  end

  always_ff @(posedge clk) begin
    if (group_valid_q) begin
      count_triggered_q <= column_triggered_sum;
      count_lost_q      <= column_lost_sum;
    end
  end

  assign column_count.valid     = count_valid_q;
  assign column_count.accept    = count_accept_q;
  assign column_count.triggered = count_triggered_q;
  assign column_count.lost      = count_lost_q;

  // ==========================================================================
  // Work queue
  // ==========================================================================
  // Each accepted strobe takes the next tag, in the order of the trigger
  // unit's allocation pointer. Only tags with records in this column enter
  // the queue, with the cores that hold them, so the merge never spends a
  // cycle on an empty tag or core. The entry is written a cycle after the
  // counts, from registers, which keeps the counts' fan-out to every entry
  // off the same cycle as their compare. The merge cannot read it earlier
  // anyway, because its tag opens several cycles after the counts.
  logic                     count_accept;
  logic [        CORES-1:0] count_cores;
  logic [PIX_TAG_PTR_W-1:0] counted_ptr_q;
  logic [PIX_TAG_PTR_W-1:0] work_tag_mem  [WORK_DEPTH];
  logic [        CORES-1:0] work_cores_mem[WORK_DEPTH];
  logic [   WORK_PTR_W-1:0] work_write_q;
  logic [   WORK_PTR_W-1:0] work_read_q;
  logic                     work_push;
  logic                     push_q;
  logic [PIX_TAG_PTR_W-1:0] push_tag_q;
  logic [        CORES-1:0] push_cores_q;
  logic                     work_pop;
  logic                     work_empty;

  assign count_accept = core_count[0].valid && core_count[0].accept;

  always_comb begin
    for (int core = 0; core < CORES; core++) begin
      count_cores[core] = core_count[core].triggered != '0;
    end
  end

  assign work_push  = count_accept && count_cores != '0;
  assign work_empty = work_write_q == work_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_ptr_q <= '0;
    end else if (count_accept) begin
      counted_ptr_q <= counted_ptr_q + PIX_TAG_PTR_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q <= 1'b0;
    end else begin
      push_q <= work_push;
    end
  end

  always_ff @(posedge clk) begin
    if (work_push) begin
      push_tag_q   <= counted_ptr_q;
      push_cores_q <= count_cores;
    end
  end

  always_ff @(posedge clk) begin
    if (push_q) begin
      work_tag_mem[work_write_q[WORK_IDX_W-1:0]]   <= push_tag_q;
      work_cores_mem[work_write_q[WORK_IDX_W-1:0]] <= push_cores_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_write_q <= '0;
    end else if (push_q) begin
      work_write_q <= work_write_q + WORK_PTR_W'(1);
    end
  end

  // The head is read through a one-hot copy of the read pointer, which
  // keeps the pointer's decode off the path into the merge registers.
  logic [WORK_DEPTH-1:0] work_read_select_q;
  logic [PIX_TAG_PTR_W-1:0] work_head_tag;
  logic [CORES-1:0] work_head_cores;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_read_q        <= '0;
      work_read_select_q <= WORK_DEPTH'(1);
    end else if (work_pop) begin
      work_read_q        <= work_read_q + WORK_PTR_W'(1);
      work_read_select_q <= {work_read_select_q[WORK_DEPTH-2:0], work_read_select_q[WORK_DEPTH-1]};
    end
  end

  always_comb begin
    work_head_tag   = '0;
    work_head_cores = '0;
    for (int entry = 0; entry < WORK_DEPTH; entry++) begin
      if (work_read_select_q[entry]) begin
        work_head_tag   = work_head_tag | work_tag_mem[entry];
        work_head_cores = work_head_cores | work_cores_mem[entry];
      end
    end
  end

  // ==========================================================================
  // Merge
  // ==========================================================================
  // read_ptr_q is the tag being merged. It is read only once the open
  // pointer has passed it, and its cores are taken in row order, each up to
  // the record that carries its last bit. The lowest core left is kept as a
  // one-hot register beside the cores, which keeps its search off the loop
  // from the core heads to the next merge step.
  logic                               read_valid_q;
  logic           [PIX_TAG_PTR_W-1:0] read_ptr_q;
  logic           [        CORES-1:0] read_cores_q;
  logic           [        CORES-1:0] read_select_q;
  logic           [        CORES-1:0] read_select;
  logic           [        CORES-1:0] read_cores_left;
  logic                               read_open;
  pix_core_head_t                     select_head;
  logic                               fifo_credit;
  logic                               merge_take;
  logic                               merge_core_done;
  logic                               merge_tag_done;

  assign read_open   = read_valid_q && read_ptr_q != open_q;
  assign read_select = read_select_q;

  always_comb begin
    select_head = '0;
    for (int core = 0; core < CORES; core++) begin
      if (read_select[core]) begin
        select_head = select_head | core_head[core];
      end
    end
  end

  assign merge_take      = read_open && select_head.valid && fifo_credit;
  assign merge_core_done = merge_take && select_head.last;
  assign read_cores_left = read_cores_q & ~read_select;
  assign merge_tag_done  = merge_core_done && read_cores_left == '0;
  assign core_pop        = merge_take ? read_select : '0;
  assign work_pop        = !work_empty && (!read_valid_q || merge_tag_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (!read_valid_q || merge_tag_done) begin
      read_valid_q <= !work_empty;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q    <= '0;
      read_cores_q  <= '0;
      read_select_q <= '0;
    end else if (work_pop) begin
      read_ptr_q    <= work_head_tag;
      read_cores_q  <= work_head_cores;
      read_select_q <= work_head_cores & (~work_head_cores + CORES'(1));
    end else if (merge_core_done) begin
      read_cores_q  <= read_cores_left;
      read_select_q <= read_cores_left & (~read_cores_left + CORES'(1));
    end
  end

  // ==========================================================================
  // FIFO
  // ==========================================================================
  vmt_pix_column_fifo #(
      .DEPTH(PIX_FIFO_DEPTH)
  ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .credit     (fifo_credit),
      .take       (merge_take),
      .take_record(select_head.record),
      .head       (column_builder_head),
      .pop        (builder_column_pop),
      .level      (column_regs_level)
  );

  // ==========================================================================
  // Busy and mask read
  // ==========================================================================
  pix_mask_rd_t mask_any;
  pix_mask_rd_t mask_q;
  logic         busy_q;

  always_comb begin
    mask_any = '0;
    for (int core = 0; core < CORES; core++) begin
      mask_any = mask_any | core_mask[core];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      mask_q <= '0;
    end else begin
      busy_q <= core_busy != '0;
      mask_q <= mask_any;
    end
  end

  assign column_bx_busy   = busy_q;
  assign column_regs_mask = mask_q;

endmodule
