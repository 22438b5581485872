// ============================================================================
// vmt_pix_region_chk.sv
// Slot allocation, expiry and readout assertions of a region
// ============================================================================

module vmt_pix_region_chk
  import vmt_pix_pkg::*;
(
    input logic clk,
    // The assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // ports of the unit
    input logic        [      PIX_COORD_W-1:0] core_region_col,
    input logic        [      PIX_COORD_W-1:0] core_region_row,
    input logic        [PIX_REGION_PIXELS-1:0] core_region_sample,
    input pix_strobe_t                         strobe,
    input logic                                core_region_read_valid,
    input logic        [        PIX_TAG_W-1:0] core_region_read_tag,
    input logic                                core_region_grant,
    input logic                                region_core_req,
    input pix_record_t                         region_core_record,
    input logic                                region_core_triggered,
    input logic                                region_core_lost,
    input logic                                region_core_busy,

    // internal state
    input pix_slot_state_e [        PIX_SLOTS-1:0]                        state_q,
    input logic            [        PIX_SLOTS-1:0][       PIX_TICK_W-1:0] tick_q,
    input logic            [        PIX_SLOTS-1:0][PIX_REGION_PIXELS-1:0] hit_map_q,
    input logic            [        PIX_SLOTS-1:0][        PIX_TAG_W-1:0] tag_q,
    input logic            [PIX_REGION_PIXELS-1:0]                        prev_q,
    input logic            [PIX_REGION_PIXELS-1:0]                        open_q,
    input logic            [PIX_REGION_PIXELS-1:0][   PIX_SLOT_IDX_W-1:0] pixel_slot_q,
    input logic            [PIX_REGION_PIXELS-1:0]                        enable_now,
    input logic            [PIX_REGION_PIXELS-1:0]                        inject_now
);

  localparam int unsigned SIGN_W = PIX_TICK_W + PIX_REGION_PIXELS + PIX_TAG_W;

  typedef logic [SIGN_W-1:0] sign_t;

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

  // ==========================================================================
  // Reference step
  // ==========================================================================
  // The next slot states follow from the current ones, the strobe and the
  // grant. Slots that keep a hit must also keep its tick, hit map and tag,
  // which a folded signature of those fields checks without a full copy.
  logic                                    apply;
  logic            [PIX_REGION_PIXELS-1:0] sample;
  logic            [PIX_REGION_PIXELS-1:0] start;
  logic            [        PIX_SLOTS-1:0] expire;
  logic            [        PIX_SLOTS-1:0] free_now;
  logic            [        PIX_SLOTS-1:0] alloc;
  logic            [        PIX_SLOTS-1:0] take;
  logic            [        PIX_SLOTS-1:0] keep;
  pix_slot_state_e [        PIX_SLOTS-1:0] state_next;
  sign_t                                   sign_next;
  sign_t                                   sign_now;

  assign apply = strobe.strobe;
  assign sample = (core_region_sample | ({PIX_REGION_PIXELS{strobe.inject}} & inject_now)) &
      enable_now & {PIX_REGION_PIXELS{strobe.enable}};
  assign start = sample & ~prev_q;

  function automatic sign_t slot_sign(int unsigned j, logic [PIX_SLOTS-1:0] slots);
    sign_t field;
    field = {tick_q[j], hit_map_q[j], PIX_TAG_W'(0)};
    if (state_q[j] == PIX_SLOT_TRIGGERED) begin
      field = {tick_q[j], hit_map_q[j], tag_q[j]};
    end
    return slots[j] ? (field << j) | (field >> (SIGN_W - j)) : '0;
  endfunction

  always_comb begin
    alloc = '0;
    for (int j = 0; j < PIX_SLOTS; j++) begin
      expire[j] = apply && state_q[j] == PIX_SLOT_WAITING && tick_q[j] == strobe.expiry;
      free_now[j] = state_q[j] == PIX_SLOT_FREE || (expire[j] && !strobe.accept);
      take[j] = core_region_grant && state_q[j] == PIX_SLOT_TRIGGERED &&
          tag_q[j] == core_region_read_tag;
    end
    for (int j = PIX_SLOTS - 1; j >= 0; j--) begin
      if (apply && start != '0 && free_now[j]) begin
        alloc    = '0;
        alloc[j] = 1'b1;
      end
    end
    for (int j = 0; j < PIX_SLOTS; j++) begin
      state_next[j] = state_q[j];
      if (alloc[j]) begin
        state_next[j] = PIX_SLOT_WAITING;
      end else if (expire[j]) begin
        state_next[j] = strobe.accept ? PIX_SLOT_TRIGGERED : PIX_SLOT_FREE;
      end else if (take[j]) begin
        state_next[j] = PIX_SLOT_FREE;
      end
      keep[j] = state_q[j] != PIX_SLOT_FREE && !expire[j] && !take[j];
    end
  end

  always_comb begin
    sign_next = '0;
    for (int j = 0; j < PIX_SLOTS; j++) begin
      sign_next = sign_next ^ slot_sign(j, keep);
    end
  end

  logic                                    step_q;
  pix_slot_state_e [        PIX_SLOTS-1:0] state_next_q;
  logic            [        PIX_SLOTS-1:0] keep_q;
  sign_t                                   sign_q;
  logic                                    alloc_q;
  logic            [   PIX_SLOT_IDX_W-1:0] alloc_index_q;
  logic            [       PIX_TICK_W-1:0] alloc_tick_q;
  logic            [PIX_REGION_PIXELS-1:0] alloc_map_q;
  logic                                    trigger_q;
  logic            [   PIX_SLOT_IDX_W-1:0] trigger_index_q;
  logic            [        PIX_TAG_W-1:0] trigger_tag_q;
  logic                                    lost_q;
  logic                                    applied_q;

  // The reference is taken only at a strobe or a grant, the only cycles in
  // which a slot may change, and held in between, so a quiet region costs
  // the checker no work.
  logic                                    step_now;

  assign step_now = apply || core_region_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q    <= 1'b0;
      applied_q <= 1'b0;
    end else begin
      if (step_now) begin
        step_q <= 1'b1;
      end
      applied_q <= apply;
    end
  end

  always_ff @(posedge clk) begin
    if (step_now) begin
      state_next_q <= state_next;
      keep_q       <= keep;
      sign_q       <= sign_next;
      alloc_q      <= alloc != '0;
      trigger_q    <= strobe.accept && expire != '0;
      for (int j = 0; j < PIX_SLOTS; j++) begin
        if (alloc[j]) begin
          alloc_index_q <= PIX_SLOT_IDX_W'(j);
        end
        if (expire[j]) begin
          trigger_index_q <= PIX_SLOT_IDX_W'(j);
        end
      end
    end
    if (apply) begin
      alloc_tick_q  <= strobe.tick;
      alloc_map_q   <= start;
      trigger_tag_q <= strobe.tag;
      lost_q        <= start != '0 && free_now == '0;
    end
  end

  always_comb begin
    sign_now = '0;
    for (int j = 0; j < PIX_SLOTS; j++) begin
      sign_now = sign_now ^ slot_sign(j, keep_q);
    end
  end

  // ==========================================================================
  // Slot states
  // ==========================================================================
  ast_state_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) step_q |-> state_q == state_next_q)
  else $error("slot states %h where %h follow", $sampled(state_q), $sampled(state_next_q));

  ast_held_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) step_q |-> sign_now == sign_q)
  else $error("a held slot changed its tick, hit map or tag");

  ast_alloc_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      step_q && alloc_q |-> (tick_q[alloc_index_q] == alloc_tick_q &&
      hit_map_q[alloc_index_q] == alloc_map_q))
  else $error("allocated slot holds the wrong tick or hit map");

  ast_trigger_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      step_q && trigger_q |-> tag_q[trigger_index_q] == trigger_tag_q)
  else $error("triggered slot holds the wrong tag");

  // ==========================================================================
  // Strobe results
  // ==========================================================================
  ast_strobe_result :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      step_q && applied_q |-> region_core_lost == lost_q && region_core_triggered == trigger_q)
  else
    $error(
        "lost %0d and triggered %0d where %0d and %0d follow",
        $sampled(
            region_core_lost
        ),
        $sampled(
            region_core_triggered
        ),
        $sampled(
            lost_q
        ),
        $sampled(
            trigger_q
        )
    );

  // ==========================================================================
  // Tags
  // ==========================================================================
  logic tags_unique;

  always_comb begin
    tags_unique = 1'b1;
    for (int i = 0; i < PIX_SLOTS; i++) begin
      for (int j = i + 1; j < PIX_SLOTS; j++) begin
        if (state_q[i] == PIX_SLOT_TRIGGERED && state_q[j] == PIX_SLOT_TRIGGERED &&
            tag_q[i] == tag_q[j]) begin
          tags_unique = 1'b0;
        end
      end
    end
  end

  // At most one waiting slot expires at a strobe, so a region holds at most
  // one slot of a tag.
  ast_tag_unique :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tags_unique && $onehot0(
      expire
  ))
  else $error("two triggered slots share a tag, or two slots expire at once");

  // ==========================================================================
  // Readout
  // ==========================================================================
  logic requested;

  always_comb begin
    requested = 1'b0;
    for (int j = 0; j < PIX_SLOTS; j++) begin
      requested = requested || (state_q[j] == PIX_SLOT_TRIGGERED && tag_q[j] == core_region_read_tag);
    end
  end

  // record pixels with a ToT, and busy slots
  logic [PIX_REGION_PIXELS-1:0] record_counted;
  logic                         slots_busy;

  always_comb begin
    slots_busy = 1'b0;
    for (int p = 0; p < PIX_REGION_PIXELS; p++) begin
      record_counted[p] = region_core_record.tot[p] != '0;
    end
    for (int j = 0; j < PIX_SLOTS; j++) begin
      slots_busy = slots_busy || state_q[j] != PIX_SLOT_FREE;
    end
  end

  ast_request :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      region_core_req == (core_region_read_valid && requested) && region_core_busy == slots_busy)
  else $error("request or busy differs from the slot states");

  ast_grant_request :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      core_region_grant |-> region_core_req && $onehot(
      take
  ))
  else $error("grant without a request");

  // A record carries a ToT of 1 to 15 for every pixel of its hit map, and 0
  // for every other.
  ast_record :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) core_region_grant |->
      region_core_record.col == core_region_col &&
      region_core_record.row == core_region_row &&
      region_core_record.hit_map != '0 && region_core_record.hit_map == record_counted)
  else $error("record %h does not fit its region or hit map", $sampled(region_core_record));

  // ==========================================================================
  // Pixels
  // ==========================================================================
  // An open hit counts in a waiting slot that holds its pixel.
  logic open_held;

  always_comb begin
    open_held = 1'b1;
    for (int p = 0; p < PIX_REGION_PIXELS; p++) begin
      if (open_q[p] && (!prev_q[p] || state_q[pixel_slot_q[p]] != PIX_SLOT_WAITING ||
                        !hit_map_q[pixel_slot_q[p]][p])) begin
        open_held = 1'b0;
      end
    end
  end

  ast_open_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) open_held)
  else $error("open hit without its waiting slot");

endmodule

bind vmt_pix_region vmt_pix_region_chk u_region_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .core_region_col       (core_region_col),
    .core_region_row       (core_region_row),
    .core_region_sample    (core_region_sample),
    .strobe                (core_region_bcast.strobe),
    .core_region_read_valid(core_region_read_valid),
    .core_region_read_tag  (core_region_read_tag),
    .core_region_grant     (core_region_grant),
    .region_core_req       (region_core_req),
    .region_core_record    (region_core_record),
    .region_core_triggered (region_core_triggered),
    .region_core_lost      (region_core_lost),
    .region_core_busy      (region_core_busy),
    .state_q               (state_q),
    .tick_q                (tick_q),
    .hit_map_q             (hit_map_q),
    .tag_q                 (tag_q),
    .prev_q                (prev_q),
    .open_q                (open_q),
    .pixel_slot_q          (pixel_slot_q),
    .enable_now            (enable_now),
    .inject_now            (inject_now)
);
