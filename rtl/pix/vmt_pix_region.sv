// ============================================================================
// vmt_pix_region.sv
// Four pixels, their ToT and eight hit slots
// ============================================================================

module vmt_pix_region
  import vmt_pix_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // Coordinates come as ports tied to constants, so that every region is
    // one module for the simulators and synthesis folds them away.
    input  logic        [      PIX_COORD_W-1:0] core_region_col,
    input  logic        [      PIX_COORD_W-1:0] core_region_row,
    input  logic        [PIX_REGION_PIXELS-1:0] core_region_sample,
    input  pix_bcast_t                          core_region_bcast,
    input  logic                                core_region_read_valid,
    input  logic        [        PIX_TAG_W-1:0] core_region_read_tag,
    // The record of a grant is shown in the grant cycle and its slot is free
    // from the next, so the request falls one cycle after the grant.
    input  logic                                core_region_grant,
    output logic                                region_core_req,
    output pix_record_t                         region_core_record,
    // result of the last applied strobe, from the cycle after it
    output logic                                region_core_triggered,
    output logic                                region_core_lost,
    output logic                                region_core_busy,
    output logic        [PIX_REGION_PIXELS-1:0] region_core_mask_enable,
    output logic        [PIX_REGION_PIXELS-1:0] region_core_mask_inject
);

  localparam logic [PIX_TOT_W-1:0] TOT_ONE = PIX_TOT_W'(1);
  localparam logic [PIX_TOT_W-1:0] TOT_LAST = PIX_TOT_W'(PIX_TOT_MAX - 1);

  pix_strobe_t   strobe;
  // The core answers mask reads from the mask outputs, so the read bit has
  // no use here.
  /* verilator lint_off UNUSEDSIGNAL */
  pix_mask_cmd_t mask_cmd;
  /* verilator lint_on UNUSEDSIGNAL */

  assign strobe   = core_region_bcast.strobe;
  assign mask_cmd = core_region_bcast.mask;

  // ==========================================================================
  // Masks
  // ==========================================================================
  // A mask write that comes with a strobe acts on that strobe's samples.
  logic [PIX_REGION_PIXELS-1:0] enable_q;
  logic [PIX_REGION_PIXELS-1:0] inject_q;
  logic [PIX_REGION_PIXELS-1:0] mask_hit;
  logic [PIX_REGION_PIXELS-1:0] mask_data;
  logic [PIX_REGION_PIXELS-1:0] enable_now;
  logic [PIX_REGION_PIXELS-1:0] inject_now;
  logic                         enable_write;
  logic                         inject_write;

  localparam int unsigned NUMBER_W = $clog2(PIX_PIXELS);
  localparam int unsigned BIT_W = $clog2(PIX_APB_DATA_W);

  for (genvar p = 0; p < PIX_REGION_PIXELS; p++) begin : g_mask
    logic [NUMBER_W-1:0] number;

    assign number = NUMBER_W'(PIX_COLS) * (NUMBER_W'(PIX_REGION_SIDE) * NUMBER_W'(core_region_row) +
        NUMBER_W'(p / PIX_REGION_SIDE)) + NUMBER_W'(PIX_REGION_SIDE) * NUMBER_W'(core_region_col) +
        NUMBER_W'(p % PIX_REGION_SIDE);
    assign mask_hit[p] = mask_cmd.word == PIX_MASK_WORD_W'(number >> BIT_W);
    assign mask_data[p] = mask_cmd.data[BIT_W'(number)];
  end

  assign enable_write = mask_cmd.write && mask_cmd.select == PIX_MASK_ENABLE;
  assign inject_write = mask_cmd.write && mask_cmd.select == PIX_MASK_INJECT;
  assign enable_now   = enable_write ? (mask_hit & mask_data) | (~mask_hit & enable_q) : enable_q;
  assign inject_now   = inject_write ? (mask_hit & mask_data) | (~mask_hit & inject_q) : inject_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '1;
      inject_q <= '0;
    end else if (mask_cmd.write) begin
      enable_q <= enable_now;
      inject_q <= inject_now;
    end
  end

  assign region_core_mask_enable = enable_q;
  assign region_core_mask_inject = inject_q;

  // ==========================================================================
  // Samples
  // ==========================================================================
  logic [PIX_REGION_PIXELS-1:0] sample;
  logic [PIX_REGION_PIXELS-1:0] start;

  assign sample = (core_region_sample | ({PIX_REGION_PIXELS{strobe.inject}} & inject_now)) &
      enable_now & {PIX_REGION_PIXELS{strobe.enable}};

  // ==========================================================================
  // Slot state
  // ==========================================================================
  pix_slot_state_e [PIX_SLOTS-1:0]                                       state_q;
  logic            [PIX_SLOTS-1:0][       PIX_TICK_W-1:0]                tick_q;
  logic            [PIX_SLOTS-1:0][PIX_REGION_PIXELS-1:0]                hit_map_q;
  logic            [PIX_SLOTS-1:0][PIX_REGION_PIXELS-1:0][PIX_TOT_W-1:0] tot_q;
  logic            [PIX_SLOTS-1:0][        PIX_TAG_W-1:0]                tag_q;

  // ==========================================================================
  // Expiry
  // ==========================================================================
  logic            [PIX_SLOTS-1:0]                                       expire;
  logic            [PIX_SLOTS-1:0]                                       free_kept;
  logic            [PIX_SLOTS-1:0]                                       free_dropped;
  logic            [PIX_SLOTS-1:0]                                       free_now;

  always_comb begin
    for (int j = 0; j < PIX_SLOTS; j++) begin
      expire[j]       = state_q[j] == PIX_SLOT_WAITING && tick_q[j] == strobe.expiry;
      free_kept[j]    = state_q[j] == PIX_SLOT_FREE;
      free_dropped[j] = free_kept[j] || expire[j];
      free_now[j]     = strobe.accept ? free_kept[j] : free_dropped[j];
    end
  end

  // ==========================================================================
  // Allocation
  // ==========================================================================
  // Every hit that starts at one strobe goes to the lowest free slot. The
  // slot is found both for an accepted strobe, which keeps the expiring slot,
  // and for one that drops it, and the accept bit picks one of the two last,
  // to keep the broadcast accept off the search.
  logic [     PIX_SLOTS-1:0] alloc;
  logic [PIX_SLOT_IDX_W-1:0] alloc_index;
  logic                      alloc_any;
  logic [PIX_SLOT_IDX_W-1:0] kept_index;
  logic                      kept_any;
  logic [PIX_SLOT_IDX_W-1:0] dropped_index;
  logic                      dropped_any;

  always_comb begin
    kept_index    = '0;
    kept_any      = 1'b0;
    dropped_index = '0;
    dropped_any   = 1'b0;
    for (int j = PIX_SLOTS - 1; j >= 0; j--) begin
      if (free_kept[j]) begin
        kept_index = PIX_SLOT_IDX_W'(j);
        kept_any   = 1'b1;
      end
      if (free_dropped[j]) begin
        dropped_index = PIX_SLOT_IDX_W'(j);
        dropped_any   = 1'b1;
      end
    end
  end

  always_comb begin
    alloc_index        = strobe.accept ? kept_index : dropped_index;
    alloc_any          = strobe.accept ? kept_any : dropped_any;
    alloc              = '0;
    alloc[alloc_index] = alloc_any && start != '0;
  end

  // ==========================================================================
  // Pixels
  // ==========================================================================
  // An open hit keeps its count here and writes it to its slot when it
  // closes. A lost hit is never open: the previous sample alone keeps its
  // pixel from starting again until the sample falls.
  logic [PIX_REGION_PIXELS-1:0]                     prev_q;
  logic [PIX_REGION_PIXELS-1:0]                     open_q;
  logic [PIX_REGION_PIXELS-1:0][PIX_SLOT_IDX_W-1:0] pixel_slot_q;
  logic [PIX_REGION_PIXELS-1:0][     PIX_TOT_W-1:0] count_q;
  logic [PIX_REGION_PIXELS-1:0]                     close;
  logic [PIX_REGION_PIXELS-1:0][     PIX_TOT_W-1:0] close_tot;

  assign start = sample & ~prev_q;

  always_comb begin
    for (int p = 0; p < PIX_REGION_PIXELS; p++) begin
      close[p]     = open_q[p] && (!sample[p] || count_q[p] == TOT_LAST);
      close_tot[p] = sample[p] ? count_q[p] + TOT_ONE : count_q[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_q <= '0;
      open_q <= '0;
    end else if (strobe.strobe) begin
      prev_q <= sample;
      open_q <= (open_q & ~close) | (start & {PIX_REGION_PIXELS{alloc_any}});
    end
  end

  always_ff @(posedge clk) begin
    if (strobe.strobe) begin
      for (int p = 0; p < PIX_REGION_PIXELS; p++) begin
        if (start[p]) begin
          pixel_slot_q[p] <= alloc_index;
          count_q[p]      <= TOT_ONE;
        end else if (open_q[p] && sample[p]) begin
          count_q[p] <= count_q[p] + TOT_ONE;
        end
      end
    end
  end

  // ==========================================================================
  // Readout
  // ==========================================================================
  logic        [PIX_SLOTS-1:0] match;
  logic        [PIX_SLOTS-1:0] take;
  pix_record_t                 record;

  always_comb begin
    for (int j = 0; j < PIX_SLOTS; j++) begin
      match[j] = state_q[j] == PIX_SLOT_TRIGGERED && tag_q[j] == core_region_read_tag;
    end
  end

  assign take = match & {PIX_SLOTS{core_region_grant}};

  always_comb begin
    record     = '0;
    record.col = core_region_col;
    record.row = core_region_row;
    for (int j = 0; j < PIX_SLOTS; j++) begin
      if (match[j]) begin
        record.hit_map = hit_map_q[j];
        for (int p = 0; p < PIX_REGION_PIXELS; p++) begin
          record.tot[p] = hit_map_q[j][p] ? tot_q[j][p] : '0;
        end
      end
    end
  end

  assign region_core_req    = core_region_read_valid && match != '0;
  assign region_core_record = record;

  // ==========================================================================
  // Slots
  // ==========================================================================
  // Slots change only at a strobe or a grant, and their fields only at a
  // strobe. Every slot free after expiry takes the hit map and tick of the
  // strobe, not only the one allocated, which keeps the allocation search
  // off the enables of those fields. Fields of a free slot are never read.
  pix_slot_state_e [PIX_SLOTS-1:0] state_next;
  logic                            state_en;

  assign state_en = strobe.strobe || core_region_grant;

  always_comb begin
    for (int j = 0; j < PIX_SLOTS; j++) begin
      state_next[j] = state_q[j];
      if (strobe.strobe && alloc[j]) begin
        state_next[j] = PIX_SLOT_WAITING;
      end else if (strobe.strobe && expire[j]) begin
        state_next[j] = strobe.accept ? PIX_SLOT_TRIGGERED : PIX_SLOT_FREE;
      end else if (take[j]) begin
        state_next[j] = PIX_SLOT_FREE;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {PIX_SLOTS{PIX_SLOT_FREE}};
    end else if (state_en) begin
      state_q <= state_next;
    end
  end

  always_ff @(posedge clk) begin
    if (strobe.strobe) begin
      for (int j = 0; j < PIX_SLOTS; j++) begin
        if (free_now[j]) begin
          hit_map_q[j] <= start;
          if (start != '0) begin
            tick_q[j] <= strobe.tick;
          end
        end
        if (expire[j] && strobe.accept) begin
          tag_q[j] <= strobe.tag;
        end
      end
      for (int p = 0; p < PIX_REGION_PIXELS; p++) begin
        if (close[p]) begin
          tot_q[pixel_slot_q[p]][p] <= close_tot[p];
        end
      end
    end
  end

  // ==========================================================================
  // Results of the strobe
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_core_triggered <= 1'b0;
      region_core_lost      <= 1'b0;
    end else if (strobe.strobe) begin
      region_core_triggered <= strobe.accept && expire != '0;
      region_core_lost      <= start != '0 && !alloc_any;
    end
  end

  always_comb begin
    region_core_busy = 1'b0;
    for (int j = 0; j < PIX_SLOTS; j++) begin
      region_core_busy = region_core_busy || state_q[j] != PIX_SLOT_FREE;
    end
  end

endmodule
