// ============================================================================
// vmt_pix_region_formal.sv
// Slot allocation proof of the pixel region
// ============================================================================

module vmt_pix_region_formal
  import vmt_pix_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic          [PIX_REGION_PIXELS-1:0] sample,
    input logic                                  strobe,
    input logic                                  accept,
    input logic          [        PIX_TAG_W-1:0] tag,
    input logic                                  enable,
    input logic                                  inject,
    input pix_mask_cmd_t                         mask_cmd,
    input logic          [        PIX_LAT_W-1:0] latency,
    input logic                                  read_valid,
    input logic          [        PIX_TAG_W-1:0] read_tag,
    input logic                                  grant
);

  localparam int unsigned AGE_W = PIX_TICK_W;
  localparam int unsigned REGION_COL = 1;
  localparam int unsigned REGION_ROW = 2;

  // pix_hit bit of pixel p, which is also its mask bit
  function automatic int unsigned pixel_number(int unsigned p);
    return PIX_COLS * (2 * REGION_ROW + p / 2) + 2 * REGION_COL + p % 2;
  endfunction

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The proof needs one reset cycle at the start, which only an initial value
  // can give. The tick counts applied strobes and the latency holds still,
  // as the crossing timing unit gives them. Samples, masks, strobe spacing
  // and grants are free, except that a grant comes only with a request.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  logic [PIX_TICK_W-1:0] tick_q;
  logic [ PIX_LAT_W-1:0] latency_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q <= '0;
    end else if (strobe) begin
      tick_q <= tick_q + PIX_TICK_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    latency_q <= latency;
  end

  // A tag is held from its acceptance until the core has read it, which it
  // shows by reading the tag while the region no longer requests.
  logic [PIX_TAGS-1:0] held_q;
  logic                region_core_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int t = 0; t < PIX_TAGS; t++) begin
        if (strobe && accept && tag == PIX_TAG_W'(t)) begin
          held_q[t] <= 1'b1;
        end else if (read_valid && read_tag == PIX_TAG_W'(t) && !region_core_req && !grant) begin
          held_q[t] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    assume (rst_n == started);
    assume (!started || latency == latency_q);
    assume (latency >= PIX_LAT_W'(PIX_LAT_MIN));
    assume (!accept || !held_q[tag]);
    assume (!grant || region_core_req);
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  pix_bcast_t  bcast;
  pix_record_t region_core_record;
  logic        region_core_triggered;
  logic        region_core_lost;
  logic        region_core_busy;

  always_comb begin
    bcast.strobe.strobe = strobe;
    bcast.strobe.tick   = tick_q;
    bcast.strobe.expiry = tick_q - latency;
    bcast.strobe.accept = accept;
    bcast.strobe.tag    = tag;
    bcast.strobe.enable = enable;
    bcast.strobe.inject = inject;
    bcast.mask          = mask_cmd;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  vmt_pix_region u_region (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .core_region_col        (PIX_COORD_W'(REGION_COL)),
      .core_region_row        (PIX_COORD_W'(REGION_ROW)),
      .core_region_sample     (sample),
      .core_region_bcast      (bcast),
      .core_region_read_valid (read_valid),
      .core_region_read_tag   (read_tag),
      .core_region_grant      (grant),
      .region_core_req        (region_core_req),
      .region_core_record     (region_core_record),
      .region_core_triggered  (region_core_triggered),
      .region_core_lost       (region_core_lost),
      .region_core_busy       (region_core_busy),
      .region_core_mask_enable(),
      .region_core_mask_inject()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  pix_slot_state_e [PIX_SLOTS-1:0]                        state;
  logic            [PIX_SLOTS-1:0][       PIX_TICK_W-1:0] tick;
  logic            [PIX_SLOTS-1:0][PIX_REGION_PIXELS-1:0] hit_map;
  logic            [PIX_SLOTS-1:0][        PIX_TAG_W-1:0] slot_tag;

  assign state    = u_region.state_q;
  assign tick     = u_region.tick_q;
  assign hit_map  = u_region.hit_map_q;
  assign slot_tag = u_region.tag_q;

  // ==========================================================================
  // Reference step
  // ==========================================================================
  // The starts are found from the masks, the previous samples and the
  // inputs, as the decisions define them, and every slot state of the next
  // cycle from those of this one.
  logic            [PIX_REGION_PIXELS-1:0] enable_now;
  logic            [PIX_REGION_PIXELS-1:0] inject_now;
  logic            [PIX_REGION_PIXELS-1:0] start;
  logic            [        PIX_SLOTS-1:0] expire;
  logic            [        PIX_SLOTS-1:0] free_now;
  logic            [        PIX_SLOTS-1:0] alloc;
  logic            [        PIX_SLOTS-1:0] take;
  logic            [        PIX_SLOTS-1:0] keep;
  pix_slot_state_e [        PIX_SLOTS-1:0] state_next;

  always_comb begin
    for (int p = 0; p < PIX_REGION_PIXELS; p++) begin
      enable_now[p] = u_region.enable_q[p];
      inject_now[p] = u_region.inject_q[p];
      if (mask_cmd.write && mask_cmd.word == PIX_MASK_WORD_W'(pixel_number(
              p
          ) / PIX_APB_DATA_W)) begin
        if (mask_cmd.select == PIX_MASK_ENABLE) begin
          enable_now[p] = mask_cmd.data[pixel_number(p)%PIX_APB_DATA_W];
        end else begin
          inject_now[p] = mask_cmd.data[pixel_number(p)%PIX_APB_DATA_W];
        end
      end
    end
    start = (sample | ({PIX_REGION_PIXELS{inject}} & inject_now)) & enable_now &
        {PIX_REGION_PIXELS{enable}} & ~u_region.prev_q;
  end

  always_comb begin
    alloc = '0;
    for (int j = 0; j < PIX_SLOTS; j++) begin
      expire[j] = strobe && state[j] == PIX_SLOT_WAITING && tick[j] == tick_q - latency;
      free_now[j] = state[j] == PIX_SLOT_FREE || (expire[j] && !accept);
      take[j] = grant && state[j] == PIX_SLOT_TRIGGERED && slot_tag[j] == read_tag;
    end
    for (int j = PIX_SLOTS - 1; j >= 0; j--) begin
      if (strobe && start != '0 && free_now[j]) begin
        alloc    = '0;
        alloc[j] = 1'b1;
      end
    end
    for (int j = 0; j < PIX_SLOTS; j++) begin
      state_next[j] = state[j];
      if (alloc[j]) begin
        state_next[j] = PIX_SLOT_WAITING;
      end else if (expire[j]) begin
        state_next[j] = accept ? PIX_SLOT_TRIGGERED : PIX_SLOT_FREE;
      end else if (take[j]) begin
        state_next[j] = PIX_SLOT_FREE;
      end
      keep[j] = state[j] != PIX_SLOT_FREE && !expire[j] && !take[j];
    end
  end

  logic                                                           step_q;
  logic                                                           applied_q;
  pix_slot_state_e [        PIX_SLOTS-1:0]                        state_next_q;
  logic            [        PIX_SLOTS-1:0]                        keep_q;
  logic            [        PIX_SLOTS-1:0]                        alloc_q;
  logic            [        PIX_SLOTS-1:0]                        trigger_q;
  logic            [        PIX_SLOTS-1:0][       PIX_TICK_W-1:0] tick_prev_q;
  logic            [        PIX_SLOTS-1:0][PIX_REGION_PIXELS-1:0] hit_map_prev_q;
  logic            [        PIX_SLOTS-1:0][        PIX_TAG_W-1:0] tag_prev_q;
  logic            [        PIX_SLOTS-1:0]                        triggered_prev_q;
  logic            [       PIX_TICK_W-1:0]                        alloc_tick_q;
  logic            [PIX_REGION_PIXELS-1:0]                        alloc_map_q;
  logic            [        PIX_TAG_W-1:0]                        trigger_tag_q;
  logic                                                           lost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q    <= 1'b0;
      applied_q <= 1'b0;
    end else begin
      step_q    <= 1'b1;
      applied_q <= strobe;
    end
  end

  always_ff @(posedge clk) begin
    state_next_q   <= state_next;
    keep_q         <= keep;
    alloc_q        <= alloc;
    trigger_q      <= expire & {PIX_SLOTS{accept}};
    tick_prev_q    <= tick;
    hit_map_prev_q <= hit_map;
    tag_prev_q     <= slot_tag;
    alloc_tick_q   <= tick_q;
    alloc_map_q    <= start;
    trigger_tag_q  <= tag;
    lost_q         <= strobe && start != '0 && free_now == '0;
    for (int j = 0; j < PIX_SLOTS; j++) begin
      triggered_prev_q[j] <= state[j] == PIX_SLOT_TRIGGERED;
    end
  end

  // ==========================================================================
  // Lowest free slot, one slot a start, none lost
  // ==========================================================================
  // Every slot takes the state of the reference step, so an allocation
  // takes exactly the lowest free slot after expiry, expiry and grants move
  // exactly their slot, and every other slot keeps its state.
  logic state_match;
  logic fields_kept;
  logic fields_written;

  always_comb begin
    state_match    = state == state_next_q;
    fields_kept    = 1'b1;
    fields_written = 1'b1;
    for (int j = 0; j < PIX_SLOTS; j++) begin
      if (keep_q[j] && (tick[j] != tick_prev_q[j] || hit_map[j] != hit_map_prev_q[j] ||
                        (triggered_prev_q[j] && slot_tag[j] != tag_prev_q[j]))) begin
        fields_kept = 1'b0;
      end
      if (alloc_q[j] && (tick[j] != alloc_tick_q || hit_map[j] != alloc_map_q)) begin
        fields_written = 1'b0;
      end
      if (trigger_q[j] && slot_tag[j] != trigger_tag_q) begin
        fields_written = 1'b0;
      end
    end
  end

  ast_state_step :
  assert property (@(posedge clk) !step_q || state_match);

  ast_held_kept :
  assert property (@(posedge clk) !step_q || fields_kept);

  ast_alloc_fields :
  assert property (@(posedge clk) !step_q || fields_written);

  ast_lost :
  assert property (@(posedge clk) !step_q || !applied_q || region_core_lost == lost_q);

  ast_triggered :
  assert property (@(posedge clk) !step_q || !applied_q ||
      region_core_triggered == (trigger_q != '0));

  // ==========================================================================
  // One slot a tag
  // ==========================================================================
  logic tags_unique;
  logic ticks_unique;
  logic triggered_held;
  logic waiting_in_window;

  always_comb begin
    tags_unique       = 1'b1;
    ticks_unique      = 1'b1;
    triggered_held    = 1'b1;
    waiting_in_window = 1'b1;
    for (int i = 0; i < PIX_SLOTS; i++) begin
      for (int j = i + 1; j < PIX_SLOTS; j++) begin
        if (state[i] == PIX_SLOT_TRIGGERED && state[j] == PIX_SLOT_TRIGGERED &&
            slot_tag[i] == slot_tag[j]) begin
          tags_unique = 1'b0;
        end
        if (state[i] == PIX_SLOT_WAITING && state[j] == PIX_SLOT_WAITING && tick[i] == tick[j]) begin
          ticks_unique = 1'b0;
        end
      end
      if (state[i] == PIX_SLOT_TRIGGERED && !held_q[slot_tag[i]]) begin
        triggered_held = 1'b0;
      end
      if (state[i] == PIX_SLOT_WAITING &&
          (AGE_W'(tick_q - tick[i]) == '0 || AGE_W'(tick_q - tick[i]) > AGE_W'(latency))) begin
        waiting_in_window = 1'b0;
      end
      if (state[i] > PIX_SLOT_TRIGGERED) begin
        waiting_in_window = 1'b0;
      end
    end
  end

  ast_tag_unique :
  assert property (@(posedge clk) !rst_n || tags_unique);

  // Waiting slots were stamped at distinct strobes of the last L, so at most
  // one expires at a strobe, and a triggered slot's tag is still held. These
  // close the proof by induction.
  ast_tick_unique :
  assert property (@(posedge clk) !rst_n || ticks_unique);

  ast_waiting_window :
  assert property (@(posedge clk) !rst_n || waiting_in_window);

  ast_triggered_held :
  assert property (@(posedge clk) !rst_n || triggered_held);

  // ==========================================================================
  // Readout
  // ==========================================================================
  // A grant takes exactly one slot and shows its hit map.
  logic [PIX_REGION_PIXELS-1:0] take_map;
  logic                         take_one;

  always_comb begin
    take_map = '0;
    take_one = take != '0 && (take & (take - PIX_SLOTS'(1))) == '0;
    for (int j = 0; j < PIX_SLOTS; j++) begin
      if (take[j]) begin
        take_map = take_map | hit_map[j];
      end
    end
  end

  ast_grant_one :
  assert property (@(posedge clk) !rst_n || !grant || take_one);

  ast_grant_record :
  assert property (@(posedge clk) !rst_n || !grant || region_core_record.hit_map == take_map);

  // ==========================================================================
  // Reachability
  // ==========================================================================
  logic all_waiting;

  always_comb begin
    all_waiting = 1'b1;
    for (int j = 0; j < PIX_SLOTS; j++) begin
      all_waiting = all_waiting && state[j] == PIX_SLOT_WAITING;
    end
  end

  cov_all_busy :
  cover property (@(posedge clk) rst_n && all_waiting);

  cov_lost :
  cover property (@(posedge clk) rst_n && step_q && applied_q && region_core_lost);

  cov_grant_reuse :
  cover property (@(posedge clk) rst_n && grant && alloc != '0);

  cov_two_triggered :
  cover property (@(posedge clk) rst_n && state[0] == PIX_SLOT_TRIGGERED &&
      state[1] == PIX_SLOT_TRIGGERED && region_core_req);

endmodule
