// ============================================================================
// vmt_pix_column_chk.sv
// Column reader count, tag and merge assertions
// ============================================================================

module vmt_pix_column_chk
  import vmt_pix_pkg::*;
#(
    parameter  int unsigned COLUMN = 0,
    localparam int unsigned CORES  = PIX_CORE_ROWS
) (
    input logic clk,
    // The assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // ports
    input logic                                  bx_column_capture,
    // the strobe's tick, expiry and samples have no rule here
    /* verilator lint_off UNUSEDSIGNAL */
    input pix_bcast_t                            bx_column_bcast,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              [PIX_TAG_PTR_W-1:0] trigger_column_open,
    input pix_column_count_t                     column_count,
    input logic                                  column_bx_busy,
    input pix_mask_rd_t                          column_regs_mask,

    // cores
    input pix_core_count_t [CORES-1:0] core_count,
    input logic            [CORES-1:0] core_busy,
    input pix_core_head_t  [CORES-1:0] core_head,
    input logic            [CORES-1:0] core_pop,
    input pix_mask_rd_t    [CORES-1:0] core_mask,

    // work queue and merge
    input logic                     work_push,
    input logic                     work_pop,
    input logic [PIX_TAG_PTR_W-1:0] counted_ptr_q,
    input logic [PIX_TAG_PTR_W-1:0] work_write_q,
    input logic [PIX_TAG_PTR_W-1:0] work_read_q,
    input logic [PIX_TAG_PTR_W-1:0] open_q,
    input logic                     read_valid_q,
    input logic [PIX_TAG_PTR_W-1:0] read_ptr_q,
    input logic [        CORES-1:0] read_cores_q,
    input logic                     merge_take,
    input logic                     merge_tag_done,
    input logic                     fifo_credit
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

  localparam int unsigned CORE_IDX_W = PIX_CORE_ROW_W;
  localparam int unsigned REGION_IDX_W = PIX_CORE_INDEX_W;
  localparam int unsigned AGE_W = $clog2(PIX_XING_CYCLES + 1);
  localparam logic [PIX_TAG_PTR_W-1:0] TAGS = PIX_TAG_PTR_W'(PIX_TAGS);
  localparam logic [AGE_W-1:0] AGE_LIMIT = AGE_W'(PIX_XING_CYCLES - 2);
  localparam logic [AGE_W-1:0] AGE_FULL = AGE_W'(PIX_XING_CYCLES);

  // ==========================================================================
  // Sums of the cores
  // ==========================================================================
  logic         [PIX_COLUMN_COUNT_W-1:0] triggered_sum;
  logic         [PIX_COLUMN_COUNT_W-1:0] lost_sum;
  logic                                  count_aligned;
  pix_mask_rd_t                          mask_any;

  always_comb begin
    triggered_sum = '0;
    lost_sum      = '0;
    count_aligned = 1'b1;
    mask_any      = '0;
    for (int core = 0; core < CORES; core++) begin
      triggered_sum = triggered_sum + PIX_COLUMN_COUNT_W'(core_count[core].triggered);
      lost_sum      = lost_sum + PIX_COLUMN_COUNT_W'(core_count[core].lost);
      mask_any      = mask_any | core_mask[core];
      if (core_count[core].valid != core_count[0].valid ||
          (core_count[0].valid && core_count[core].accept != core_count[0].accept)) begin
        count_aligned = 1'b0;
      end
    end
  end

  ast_count_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) count_aligned)
  else $error("cores report one strobe in different cycles");

  ast_count_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      core_count[0].valid |-> ##2 column_count.valid &&
      column_count.accept == $past(
      core_count[0].accept, 2
  ))
  else $error("column count not two cycles after the core counts");

  ast_count_sum :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      core_count[0].valid |-> ##2 column_count.triggered == $past(
      triggered_sum, 2
  ) && column_count.lost == $past(
      lost_sum, 2
  ))
  else
    $error(
        "column count %0d, lost %0d differ from the cores' sum",
        $sampled(
            column_count.triggered
        ),
        $sampled(
            column_count.lost
        )
    );

  ast_count_spurious :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) column_count.valid |-> $past(
      core_count[0].valid, 2
  ))
  else $error("column count without a core count");

  ast_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) column_bx_busy == $past(
      core_busy != '0
  ))
  else $error("busy differs from the cores' OR");

  ast_mask_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      column_regs_mask.valid == $past(
      mask_any.valid
  ))
  else $error("mask read valid differs from the cores' OR");

  ast_mask_data :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      column_regs_mask.valid |-> column_regs_mask.data == $past(
      mask_any.data
  ))
  else $error("mask read data differs from the cores' OR");

  // ==========================================================================
  // Capture and broadcast
  // ==========================================================================
  // The regions read the sample a fixed time after the capture, so the
  // strobe must reach the column before the next capture can overwrite it.
  logic             capture_pending_q;
  logic [AGE_W-1:0] capture_age_q;
  logic [AGE_W-1:0] capture_gap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_pending_q <= 1'b0;
      capture_age_q     <= '0;
      capture_gap_q     <= AGE_FULL;
    end else begin
      if (bx_column_capture) begin
        capture_pending_q <= 1'b1;
        capture_age_q     <= '0;
      end else if (bx_column_bcast.strobe.strobe) begin
        capture_pending_q <= 1'b0;
      end else if (capture_pending_q && capture_age_q != AGE_FULL) begin
        capture_age_q <= capture_age_q + AGE_W'(1);
      end
      if (bx_column_capture) begin
        capture_gap_q <= AGE_W'(1);
      end else if (capture_gap_q != AGE_FULL) begin
        capture_gap_q <= capture_gap_q + AGE_W'(1);
      end
    end
  end

  ast_strobe_after_capture :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      bx_column_bcast.strobe.strobe |-> capture_pending_q && capture_age_q <= AGE_LIMIT)
  else $error("broadcast strobe without a recent capture");

  ast_capture_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      bx_column_capture |-> !capture_pending_q && capture_gap_q == AGE_FULL)
  else $error("capture before the previous sample reached the regions");

  // ==========================================================================
  // Tag pointers
  // ==========================================================================
  // Accepted strobes take tags in order, which the column's own count of
  // accepted strobes relies on.
  logic [PIX_TAG_PTR_W-1:0] bcast_ptr_q;
  logic                     bcast_accept;

  assign bcast_accept = bx_column_bcast.strobe.strobe && bx_column_bcast.strobe.accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcast_ptr_q <= '0;
    end else if (bcast_accept) begin
      bcast_ptr_q <= bcast_ptr_q + PIX_TAG_PTR_W'(1);
    end
  end

  ast_bcast_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      bcast_accept |-> bx_column_bcast.strobe.tag == bcast_ptr_q[PIX_TAG_W-1:0])
  else
    $error(
        "accepted strobe with tag %0d where %0d was due",
        $sampled(
            bx_column_bcast.strobe.tag
        ),
        $sampled(
            bcast_ptr_q[PIX_TAG_W-1:0]
        )
    );

  ast_open_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      PIX_TAG_PTR_W'(counted_ptr_q - trigger_column_open) <= TAGS)
  else
    $error(
        "open pointer %0d ahead of the counted pointer %0d",
        $sampled(
            trigger_column_open
        ),
        $sampled(
            counted_ptr_q
        )
    );

  ast_read_window :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      read_valid_q |-> PIX_TAG_PTR_W'(open_q - read_ptr_q) <= TAGS)
  else $error("read pointer %0d outside the open window", $sampled(read_ptr_q));

  ast_work_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      PIX_TAG_PTR_W'(work_write_q - work_read_q) <= TAGS)
  else $error("work queue overrun");

  ast_work_pushed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      column_count.valid && column_count.accept |->
      (column_count.triggered != '0) == $past(
      work_push, 2
  ))
  else $error("work queue entry differs from the column count");

  ast_read_cores :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      read_valid_q |-> read_cores_q != '0)
  else $error("tag under merge without a core");

  // ==========================================================================
  // Merge
  // ==========================================================================
  // Each tag takes exactly its column count, from this column's cores, in
  // core row order and in region order within a core.
  logic           [     PIX_COLUMN_COUNT_W-1:0] count_mem   [PIX_TAGS];
  logic           [          PIX_TAG_PTR_W-1:0] count_ptr_q;
  logic           [     PIX_COLUMN_COUNT_W-1:0] merged_q;
  logic                                         key_valid_q;
  logic                                         key_last_q;
  logic           [CORE_IDX_W+REGION_IDX_W-1:0] key_q;
  pix_core_head_t                               taken;
  logic           [             CORE_IDX_W-1:0] taken_core;
  logic           [CORE_IDX_W+REGION_IDX_W-1:0] taken_key;
  logic           [            PIX_COORD_W-1:0] taken_col;
  logic           [            PIX_COORD_W-1:0] taken_row;

  always_comb begin
    taken      = '0;
    taken_core = '0;
    for (int core = 0; core < CORES; core++) begin
      if (core_pop[core]) begin
        taken      = core_head[core];
        taken_core = CORE_IDX_W'(core);
      end
    end
  end

  assign taken_col = taken.record.col;
  assign taken_row = taken.record.row;
  assign taken_key = {
    taken_core,
    REGION_IDX_W'(PIX_CORE_SIDE * (32'(taken_row) % PIX_CORE_SIDE) + 32'(taken_col) % PIX_CORE_SIDE)
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_ptr_q <= '0;
    end else if (column_count.valid && column_count.accept) begin
      count_ptr_q <= count_ptr_q + PIX_TAG_PTR_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (column_count.valid && column_count.accept) begin
      count_mem[count_ptr_q[PIX_TAG_W-1:0]] <= column_count.triggered;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merged_q    <= '0;
      key_valid_q <= 1'b0;
      key_q       <= '0;
      key_last_q  <= 1'b0;
    end else if (merge_tag_done) begin
      merged_q    <= '0;
      key_valid_q <= 1'b0;
    end else if (merge_take) begin
      merged_q    <= merged_q + PIX_COLUMN_COUNT_W'(1);
      key_valid_q <= 1'b1;
      key_q       <= taken_key;
      key_last_q  <= taken.last;
    end
  end

  ast_pop_one :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(core_pop))
  else $error("two cores popped in one cycle");

  ast_pop_take :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      merge_take == (core_pop != '0))
  else $error("core pop differs from the merge");

  ast_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      merge_take |-> taken.valid && fifo_credit)
  else $error("core popped without a head or a credit");

  ast_pop_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      merge_take |-> read_valid_q && read_ptr_q != open_q &&
      PIX_TAG_PTR_W'(open_q - read_ptr_q) <= TAGS)
  else $error("record taken for a tag that is not open");

  ast_record_column :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      merge_take |-> 32'(taken_col) / PIX_CORE_SIDE == COLUMN &&
      32'(taken_row) / PIX_CORE_SIDE == 32'(taken_core))
  else
    $error(
        "record of region (%0d, %0d) from core %0d of column %0d",
        $sampled(
            taken_col
        ),
        $sampled(
            taken_row
        ),
        $sampled(
            taken_core
        ),
        COLUMN
    );

  ast_record_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      merge_take && key_valid_q |-> taken_key > key_q)
  else $error("record of region (%0d, %0d) out of order", $sampled(taken_col), $sampled(taken_row));

  ast_core_last :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      merge_take && key_valid_q && key_last_q |->
      taken_core > key_q[CORE_IDX_W+REGION_IDX_W-1:REGION_IDX_W])
  else $error("core %0d read again after its last record", $sampled(taken_core));

  ast_tag_last :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) merge_tag_done |-> taken.last)
  else $error("tag finished without a last record");

  ast_tag_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      merge_tag_done |-> merged_q + PIX_COLUMN_COUNT_W'(1) == count_mem[read_ptr_q[PIX_TAG_W-1:0]])
  else
    $error(
        "tag %0d merged %0d records, count %0d",
        $sampled(
            read_ptr_q
        ),
        $sampled(
            merged_q
        ) + 1,
        $sampled(
            count_mem[read_ptr_q[PIX_TAG_W-1:0]]
        )
    );

  ast_work_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      work_pop |-> work_write_q != work_read_q)
  else $error("pop of an empty work queue");

endmodule

bind vmt_pix_column vmt_pix_column_chk #(
    .COLUMN(COLUMN)
) u_column_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .bx_column_capture  (bx_column_capture),
    .bx_column_bcast    (bx_column_bcast),
    .trigger_column_open(trigger_column_open),
    .column_count       (column_count),
    .column_bx_busy     (column_bx_busy),
    .column_regs_mask   (column_regs_mask),
    .core_count         (core_count),
    .core_busy          (core_busy),
    .core_head          (core_head),
    .core_pop           (core_pop),
    .core_mask          (core_mask),
    .work_push          (work_push),
    .work_pop           (work_pop),
    .counted_ptr_q      (counted_ptr_q),
    .work_write_q       (work_write_q),
    .work_read_q        (work_read_q),
    .open_q             (open_q),
    .read_valid_q       (read_valid_q),
    .read_ptr_q         (read_ptr_q),
    .read_cores_q       (read_cores_q),
    .merge_take         (merge_take),
    .merge_tag_done     (merge_tag_done),
    .fifo_credit        (fifo_credit)
);
