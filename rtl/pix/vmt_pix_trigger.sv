// ============================================================================
// vmt_pix_trigger.sv
// Trigger acceptance, tag pointers and trigger table
// ============================================================================

module vmt_pix_trigger
  import vmt_pix_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    // strobe cycle S + 3, one cycle per applied strobe
    input  pix_bx_trig_t                          bx_trigger_req,
    // S + 4, from flops
    output pix_trig_grant_t                       trigger_bx_grant,
    // valid and accept alike in every column, one result per applied strobe
    input  pix_column_count_t [  PIX_COLUMNS-1:0] column_trigger_count,
    // from a flop, two cycles after the counts of an accepted strobe
    output logic              [PIX_TAG_PTR_W-1:0] trigger_column_open,
    // The entry at the release pointer, from flops. In a cycle with
    // builder_trigger_release it already shows the next open tag, through one
    // mux level, so that a header can follow its trailer at once.
    output pix_event_t                            trigger_builder_event,
    // one cycle, with the trailer's handshake
    input  logic                                  builder_trigger_release,
    // S + 4, one cycle each
    output logic                                  trigger_regs_received,
    output logic                                  trigger_regs_refused,
    // from flops
    output logic              [PIX_TAG_PTR_W-1:0] trigger_regs_held
);

  typedef struct packed {
    logic [PIX_L1ID_W-1:0]    l1id;
    logic [PIX_BCID_W-1:0]    bcid;
    logic [PIX_NUM_FLAGS-1:0] flags;
  } trigger_t;

  typedef struct packed {
    logic [PIX_EVENT_COUNT_W-1:0]                   count;
    logic [PIX_COLUMNS-1:0][PIX_COLUMN_COUNT_W-1:0] column_count;
  } counts_t;

  // ==========================================================================
  // Tag pointers
  // ==========================================================================
  logic                     request;
  logic                     accept;
  logic [    PIX_TAG_W-1:0] accept_tag;
  logic                     open_tag;
  // the checker reads the allocation pointer
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PIX_TAG_PTR_W-1:0] alloc_ptr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PIX_TAG_PTR_W-1:0] open_ptr;
  logic [PIX_TAG_PTR_W-1:0] release_ptr;
  logic [PIX_TAG_PTR_W-1:0] held;

  assign request = bx_trigger_req.strobe && bx_trigger_req.trigger;

  vmt_pix_trigger_tags #(
      .TAG_W(PIX_TAG_W),
      .DELAY(PIX_BX_REQ_STAGES)
  ) u_tags (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .accept     (accept),
      .accept_tag (accept_tag),
      .open       (open_tag),
      .release_tag(builder_trigger_release),
      .alloc_ptr  (alloc_ptr),
      .open_ptr   (open_ptr),
      .release_ptr(release_ptr),
      .held       (held)
  );

  // ==========================================================================
  // L1ID and pending flags
  // ==========================================================================
  // ecr acts before the trigger of its own strobe. Refused triggers take an
  // L1ID too, so the receiver sees them as a gap.
  logic [PIX_L1ID_W-1:0] l1id_q;
  logic [PIX_L1ID_W-1:0] l1id;
  logic                  trig_lost_q;
  logic                  strobe_err_q;
  logic                  refuse;

  assign l1id   = bx_trigger_req.ecr ? '0 : l1id_q;
  assign refuse = request && !accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1id_q <= '0;
    end else if (bx_trigger_req.strobe && (bx_trigger_req.ecr || request)) begin
      l1id_q <= l1id + PIX_L1ID_W'(request);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig_lost_q  <= 1'b0;
      strobe_err_q <= 1'b0;
    end else begin
      if (accept || refuse) begin
        trig_lost_q <= refuse;
      end
      if (accept) begin
        strobe_err_q <= 1'b0;
      end else if (bx_trigger_req.strobe && bx_trigger_req.strobe_err) begin
        strobe_err_q <= 1'b1;
      end
    end
  end

  logic [PIX_NUM_FLAGS-1:0] flags;

  always_comb begin
    flags                      = '0;
    flags[PIX_FLAG_HIT_LOST]   = bx_trigger_req.ring.lost;
    flags[PIX_FLAG_TRIG_LOST]  = trig_lost_q;
    flags[PIX_FLAG_INJECTED]   = bx_trigger_req.ring.injected;
    flags[PIX_FLAG_STROBE_ERR] = strobe_err_q || bx_trigger_req.strobe_err;
  end

  // ==========================================================================
  // Grant and counter events
  // ==========================================================================
  pix_trig_grant_t grant_q;
  logic            received_q;
  logic            refused_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q    <= '0;
      received_q <= 1'b0;
      refused_q  <= 1'b0;
    end else begin
      grant_q.accept <= accept;
      if (accept) begin
        grant_q.tag <= accept_tag;
      end
      received_q <= request;
      refused_q  <= refuse;
    end
  end

  assign trigger_bx_grant      = grant_q;
  assign trigger_regs_received = received_q;
  assign trigger_regs_refused  = refused_q;
  assign trigger_regs_held     = held;

  // ==========================================================================
  // Column counts
  // ==========================================================================
  // The counts are registered, then summed and written with the open pointer
  // in the next cycle.
  logic                                                 counts_open_s1;
  logic [      PIX_COLUMNS-1:0][PIX_COLUMN_COUNT_W-1:0] counts_s1;
  logic [PIX_EVENT_COUNT_W-1:0]                         counts_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counts_open_s1 <= 1'b0;
      counts_s1      <= '0;
    end else begin
      counts_open_s1 <= column_trigger_count[0].valid && column_trigger_count[0].accept;
      if (column_trigger_count[0].valid && column_trigger_count[0].accept) begin
        for (int column = 0; column < PIX_COLUMNS; column++) begin
          counts_s1[column] <= column_trigger_count[column].triggered;
        end
      end
    end
  end

  always_comb begin
    counts_total = '0;
    for (int column = 0; column < PIX_COLUMNS; column++) begin
      counts_total = counts_total + PIX_EVENT_COUNT_W'(counts_s1[column]);
    end
  end

  assign open_tag = counts_open_s1;

  // ==========================================================================
  // Trigger table
  // ==========================================================================
  // Entries are written at acceptance and when their counts arrive. Their
  // pointers say which ones hold data, so the table needs no reset.
  trigger_t [PIX_TAGS-1:0] trigger_mem;
  counts_t  [PIX_TAGS-1:0] counts_mem;

  always_ff @(posedge clk) begin
    if (accept) begin
      trigger_mem[accept_tag] <= '{l1id: l1id, bcid: bx_trigger_req.ring.bcid, flags: flags};
    end
    if (open_tag) begin
      counts_mem[open_ptr[PIX_TAG_W-1:0]] <= '{count: counts_total, column_count: counts_s1};
    end
  end

  assign trigger_column_open = open_ptr;

  // ==========================================================================
  // Oldest open tag
  // ==========================================================================
  // The head and the entry behind it are loaded from entries whose counts
  // were written in an earlier cycle, so each view is valid one cycle after
  // its tag opens at the latest.
  logic       [PIX_TAG_PTR_W-1:0] release_next;
  logic       [PIX_TAG_PTR_W-1:0] open_ahead;
  logic       [    PIX_TAG_W-1:0] head_tag_next;
  logic       [    PIX_TAG_W-1:0] second_tag_next;
  pix_event_t                     head_q;
  pix_event_t                     second_q;

  function automatic pix_event_t view(logic [PIX_TAG_W-1:0] tag);
    return
    '{
        valid: 1'b1,
        tag: tag,
        l1id: trigger_mem[tag].l1id,
        bcid: trigger_mem[tag].bcid,
        flags: trigger_mem[tag].flags,
        count: counts_mem[tag].count,
        column_count: counts_mem[tag].column_count
    }
    ;
  endfunction

  assign release_next    = release_ptr + PIX_TAG_PTR_W'(builder_trigger_release);
  assign open_ahead      = open_ptr - release_next;
  assign head_tag_next   = release_next[PIX_TAG_W-1:0];
  assign second_tag_next = head_tag_next + PIX_TAG_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q   <= '0;
      second_q <= '0;
    end else begin
      head_q.valid   <= open_ahead != '0;
      second_q.valid <= open_ahead > PIX_TAG_PTR_W'(1);
      if (open_ahead != '0) begin
        head_q <= view(head_tag_next);
      end
      if (open_ahead > PIX_TAG_PTR_W'(1)) begin
        second_q <= view(second_tag_next);
      end
    end
  end

  assign trigger_builder_event = builder_trigger_release ? second_q : head_q;

endmodule
