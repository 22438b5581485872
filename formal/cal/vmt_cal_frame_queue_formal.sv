// ============================================================================
// vmt_cal_frame_queue_formal.sv
// Release time and order proof of the frame queue
// ============================================================================

module vmt_cal_frame_queue_formal #(
    parameter  int unsigned PAYLOAD_W = 2,
    parameter  int unsigned DEPTH     = 4,
    parameter  int unsigned TS_W      = 5,
    parameter  int unsigned MIN_LEAD  = 4,
    parameter  int unsigned WRITE_GAP = 2,
    localparam int unsigned FRAME_GAP = 6,
    localparam int unsigned MAX_LEAD  = (1 << TS_W) - 1,
    localparam int unsigned PTR_W     = $clog2(DEPTH),
    localparam int unsigned COUNT_W   = $clog2(DEPTH + 1),
    localparam int unsigned LEAD_W    = TS_W + 1,
    localparam int unsigned GAP_W     = $clog2(WRITE_GAP + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [     TS_W-1:0] stamp,
    input logic                 write,
    input logic [     TS_W-1:0] write_release,
    input logic [PAYLOAD_W-1:0] write_payload
);

  localparam logic [LEAD_W-1:0] LEAD_MIN = LEAD_W'(MIN_LEAD);
  localparam logic [LEAD_W-1:0] LEAD_MAX = LEAD_W'(MAX_LEAD);
  localparam logic [LEAD_W-1:0] LEAD_STEP = LEAD_W'(FRAME_GAP - 1);
  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(DEPTH);
  localparam logic [GAP_W-1:0] GAP_DONE = GAP_W'(WRITE_GAP);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic                 head_valid;
  logic [     TS_W-1:0] head_release;
  logic [PAYLOAD_W-1:0] head_payload;
  logic                 head_start;
  logic                 fetch;
  logic [  COUNT_W-1:0] level;

  vmt_cal_frame_queue #(
      .PAYLOAD_W(PAYLOAD_W),
      .DEPTH    (DEPTH),
      .TS_W     (TS_W)
  ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .stamp        (stamp),
      .write        (write),
      .write_release(write_release),
      .write_payload(write_payload),
      .head_valid   (head_valid),
      .head_release (head_release),
      .head_payload (head_payload),
      .head_start   (head_start),
      .fetch        (fetch),
      .level        (level)
  );

  // ==========================================================================
  // Reference queue
  // ==========================================================================
  // Every written frame waits here until its release is due, so the model
  // pops on its own rule and never on the unit's head_start.
  logic [    DEPTH-1:0][     TS_W-1:0] release_mem;
  logic [    DEPTH-1:0][PAYLOAD_W-1:0] payload_mem;
  logic [    DEPTH-1:0]                wrap_mem;
  logic [    PTR_W-1:0]                model_write_q;
  logic [    PTR_W-1:0]                model_read_q;
  logic [  COUNT_W-1:0]                pending_q;
  logic [     TS_W-1:0]                due_release;
  logic [PAYLOAD_W-1:0]                due_payload;
  logic                                due_wrap;
  logic [     TS_W-1:0]                stamp_next;
  logic                                due;

  assign stamp_next  = stamp + TS_W'(1);
  assign due_release = release_mem[model_read_q];
  assign due_payload = payload_mem[model_read_q];
  assign due_wrap    = wrap_mem[model_read_q];
  assign due         = (pending_q != '0) && (due_release == stamp_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_write_q <= '0;
      model_read_q  <= '0;
      pending_q     <= '0;
    end else begin
      if (write) begin
        model_write_q <= model_write_q + PTR_W'(1);
      end
      if (due) begin
        model_read_q <= model_read_q + PTR_W'(1);
      end
      pending_q <= pending_q + COUNT_W'(write) - COUNT_W'(due);
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      release_mem[model_write_q] <= write_release;
      payload_mem[model_write_q] <= write_payload;
      wrap_mem[model_write_q]    <= write_release < stamp;
    end
  end

  // ==========================================================================
  // Writer
  // ==========================================================================
  // The proof needs one reset cycle at the start, which only an initial value
  // can give.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // The stamp is free at reset, so the proof covers every position of the
  // wrap.
  logic [TS_W-1:0] stamp_q;

  always_ff @(posedge clk) begin
    stamp_q <= stamp;
  end

  // The lead of a write is the distance from the stamp to its release, taken
  // at the stamp width so that it wraps. lead_floor_q is the smallest lead
  // that keeps the release six cycles past the last one written, and rests
  // at zero once that no longer binds.
  logic [  TS_W-1:0] distance;
  logic [LEAD_W-1:0] lead;
  logic [LEAD_W-1:0] lead_floor_q;
  logic [ GAP_W-1:0] since_write_q;

  assign distance = write_release - stamp;
  assign lead     = LEAD_W'(distance);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_floor_q <= '0;
    end else if (write) begin
      lead_floor_q <= lead + LEAD_STEP;
    end else if (lead_floor_q != '0) begin
      lead_floor_q <= lead_floor_q - LEAD_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_write_q <= GAP_DONE;
    end else if (write) begin
      since_write_q <= GAP_W'(1);
    end else if (since_write_q != GAP_DONE) begin
      since_write_q <= since_write_q + GAP_W'(1);
    end
  end

  // Writer assumptions, each implied by the frame builder
  // - one reset cycle at the start, then a stamp that counts up by one
  // - writes at least WRITE_GAP cycles apart (one per crossing, ten apart)
  // - a release MIN_LEAD to 2^TS_W - 1 cycles ahead of its write (at full
  //   size at least 24, a latency of 64 less at most 40 cycles from pop to
  //   write, and below 512)
  // - releases in write order, each at least six cycles after the last
  // - a write only while fewer than DEPTH frames are held (at most 50 of 64)
  always_comb begin
    assume (rst_n == started);
    assume (!started || stamp == stamp_q + TS_W'(1));
    assume (!write || since_write_q == GAP_DONE);
    assume (!write || (lead >= LEAD_MIN && lead <= LEAD_MAX));
    assume (!write || lead >= lead_floor_q);
    assume (!write || pending_q < COUNT_FULL);
  end

  // ==========================================================================
  // Release
  // ==========================================================================
  ast_start_due :
  assert property (@(posedge clk) !rst_n || !due || head_start);

  ast_start_exact :
  assert property (@(posedge clk) !rst_n || !head_start || due);

  ast_start_order :
  assert property (@(posedge clk) !rst_n || !head_start || head_payload == due_payload);

  ast_pending_ahead :
  assert property (@(posedge clk) !rst_n || pending_q == '0 || due_release != stamp);

  // ==========================================================================
  // Induction
  // ==========================================================================
  // These hold the unit's pointers, RAM and head to the reference queue, and
  // keep every waiting frame far enough ahead of its release, so that the
  // proof closes by induction.
  localparam int unsigned ENTRY_W = TS_W + PAYLOAD_W;
  localparam int unsigned SUM_W = COUNT_W + 1;
  localparam logic [LEAD_W-1:0] LEAD_SPACE = LEAD_W'(FRAME_GAP);

  function automatic logic [LEAD_W-1:0] ahead(logic [TS_W-1:0] release_ts, logic [TS_W-1:0] now);
    logic [TS_W-1:0] span;
    span = release_ts - now;
    return LEAD_W'(span);
  endfunction

  logic [ PTR_W-1:0] held;
  logic [ PTR_W-1:0] last;
  logic [LEAD_W-1:0] due_ahead;
  logic [LEAD_W-1:0] last_ahead;
  logic [LEAD_W-1:0] due_margin;

  // A frame not yet in the head register needs two cycles to load from a
  // read in flight, three from the RAM, and four if a write can take the
  // port first.
  assign held = PTR_W'(COUNT_W'(u_queue.fetch_q) + COUNT_W'(head_valid));
  assign last = model_write_q - PTR_W'(1);
  assign due_ahead = ahead(due_release, stamp);
  assign last_ahead = ahead(release_mem[last], stamp);
  assign due_margin = u_queue.fetch_q ? LEAD_W'(2) :
      (since_write_q == GAP_DONE) ? LEAD_W'(4) : LEAD_W'(3);

  ast_level :
  assert property (@(posedge clk) !rst_n ||
      SUM_W'(pending_q) == SUM_W'(level) + SUM_W'(u_queue.fetch_q) + SUM_W'(head_valid));

  ast_pending_bound :
  assert property (@(posedge clk) !rst_n || pending_q <= COUNT_FULL);

  ast_model_pointers :
  assert property (@(posedge clk) !rst_n || model_write_q == model_read_q + PTR_W'(pending_q));

  ast_write_pointer :
  assert property (@(posedge clk) !rst_n || u_queue.write_ptr_q == model_write_q);

  ast_read_pointer :
  assert property (@(posedge clk) !rst_n || u_queue.read_ptr_q == model_read_q + held);

  ast_fetch_alone :
  assert property (@(posedge clk) !rst_n || !(u_queue.fetch_q && head_valid));

  ast_head_entry :
  assert property (@(posedge clk) !rst_n || !head_valid ||
      (head_release == due_release && head_payload == due_payload));

  ast_head_due :
  assert property (@(posedge clk) !rst_n || !head_valid ||
      u_queue.head_due_q == (head_release == stamp_next));

  ast_read_entry :
  assert property (@(posedge clk) !rst_n || !u_queue.fetch_q ||
      u_queue.ram_rdata == {due_release, due_payload});

  ast_gap_range :
  assert property (@(posedge clk) !rst_n || since_write_q <= GAP_DONE);

  ast_due_ahead :
  assert property (@(posedge clk) !rst_n || pending_q == '0 || due_ahead != '0);

  ast_due_margin :
  assert property (@(posedge clk) !rst_n || pending_q == '0 || head_valid || due_ahead >= due_margin);

  ast_floor_held :
  assert property (@(posedge clk) !rst_n || pending_q == '0 ||
      lead_floor_q == last_ahead + LEAD_SPACE);

  ast_floor_idle :
  assert property (@(posedge clk) !rst_n || pending_q != '0 || lead_floor_q <= LEAD_SPACE);

  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    logic [  PTR_W-1:0] next_slot;
    logic [  PTR_W-1:0] offset;
    logic [  PTR_W-1:0] next_offset;
    logic               live;
    logic               next_live;
    logic [ENTRY_W-1:0] stored;
    logic [ LEAD_W-1:0] slot_ahead;
    logic [ LEAD_W-1:0] next_ahead;

    // Offsets wrap at the pointer width.
    assign stored      = u_queue.u_ram.g_flops.mem[slot];
    assign next_slot   = PTR_W'(slot + 1);
    assign offset      = PTR_W'(slot) - model_read_q;
    assign next_offset = next_slot - model_read_q;
    assign live        = COUNT_W'(offset) < pending_q;
    assign next_live   = COUNT_W'(next_offset) < pending_q;
    assign slot_ahead  = ahead(release_mem[slot], stamp);
    assign next_ahead  = ahead(release_mem[next_slot], stamp);

    ast_stored :
    assert property (@(posedge clk) !rst_n || !live ||
        stored == ENTRY_W'({release_mem[slot], payload_mem[slot]}));

    ast_spaced :
    assert property (@(posedge clk) !rst_n || !live || !next_live || next_slot == model_read_q ||
        next_ahead >= slot_ahead + LEAD_SPACE);
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  cov_full :
  cover property (@(posedge clk) rst_n && pending_q == COUNT_FULL);

  // a frame written before the stamp wrapped and started after
  cov_start_wrapped :
  cover property (@(posedge clk) rst_n && head_start && due_wrap);

  cov_start_full :
  cover property (@(posedge clk) rst_n && head_start && pending_q == COUNT_FULL);

  cov_start_write :
  cover property (@(posedge clk) rst_n && head_start && write);

endmodule
