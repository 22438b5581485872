// ============================================================================
// vmt_cover.sv
// Functional cover points of the muon trigger processor
// ============================================================================

module vmt_cover
  import vmt_pkg::*;
(
    input logic clk,
    // The reset points sample the port reset and the synchronized one.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    input logic rst_sync_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [TS_W-1:0] now,

    // ports
    input logic                          psel,
    input logic                          pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    // bit 1 of a CTRL write asks for a commit
    input logic      [   APB_DATA_W-1:0] pwdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [NUM_REQ_LANES-1:0] req_valid,
    input logic      [NUM_REQ_LANES-1:0] req_ready,
    input req_word_t [NUM_REQ_LANES-1:0] req_data,
    input logic                          dec_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the flags alone are read
    input dec_word_t                     dec_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // interconnect
    /* verilator lint_off UNUSEDSIGNAL */
    // opmode, cap and latency are read
    input cfg_bank_t  [        1:0] regs_all_cfg_bank,
    // the identifier, stamp and bank are read
    input xing_t                    align_all_xing,
    // the count, overflow and bank are read
    input cand_list_t               ident_disp_list,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     align_all_xing_valid,
    input logic                     ident_disp_valid,
    input logic       [NUM_IDS-1:0] dec_all_open,
    input logic                     dec_disp_close_valid,
    input logic       [   ID_W-1:0] dec_disp_close_id,

    // alignment supervisor
    input logic                       align_xing_pop,
    input logic                       align_link_pop,
    input logic                       align_read_pop,
    input logic                       align_restart_pop,
    input logic                       align_restart_fail,
    input logic                       align_inject_pop,
    input logic                       align_inject_entry,
    input logic                       align_in_idle,
    input logic                       align_in_read,
    input logic                       align_stopped,
    input logic                       align_broadcast,
    input logic                       align_discard,
    input logic                       align_sync_error,
    input logic                       align_enable,
    input logic                       align_inject_mode,
    input logic                       align_recovery,
    input logic       [    LAT_W-1:0] align_latency,
    input logic       [     ID_W-1:0] align_xing_id,
    input logic       [NUM_LANES-1:0] align_fifo_empty,
    input logic       [NUM_LANES-1:0] align_overflow,
    /* verilator lint_off UNUSEDSIGNAL */
    // the two flags are read
    input lane_word_t [NUM_LANES-1:0] align_fifo_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       align_expect_flag0,
    input logic                       align_xing_is_restart,

    // dispatcher
    input logic                     disp_stage2_go,
    input logic [   NUM_M1_WIN-1:0] disp_m1_valid,
    input logic [   NUM_M1_WIN-1:0] disp_m1_seen,
    input logic [   NUM_M1_WIN-1:0] disp_m1_new,
    input logic [NUM_REQ_LANES-1:0] disp_lane_push,

    // gatherer
    input logic       [NUM_REQ_LANES-1:0]                    gath_rx_done,
    input logic       [NUM_REQ_LANES-1:0]                    gath_rx_split,
    input logic       [NUM_REQ_LANES-1:0]                    gath_rx_open,
    input logic       [NUM_REQ_LANES-1:0][         ID_W-1:0] gath_rx_id,
    /* verilator lint_off UNUSEDSIGNAL */
    // the half bit is judged by the slot compare
    input logic       [NUM_REQ_LANES-1:0][       ADDR_W-1:0] gath_rx_sector,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [NUM_REQ_LANES-1:0]                    gath_rx_any,
    input logic       [NUM_REQ_LANES-1:0]                    gath_late,
    input logic       [    NUM_SLOTS-1:0]                    gath_slot_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the identifier, sectors and M1 lanes are read
    input slot_cand_t [    NUM_SLOTS-1:0]                    gath_slot_cand,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [    NUM_SLOTS-1:0][NUM_SECT_CAND-1:0] gath_slot_recv,

    // register file
    input logic        regs_apb_capture,
    input logic        regs_access_err,
    /* verilator lint_off UNUSEDSIGNAL */
    // CTRL and the shadow words are read
    input logic [63:0] regs_page_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        regs_commit_pending,
    input logic        regs_commit_apply,
    input logic        regs_lut_swap_apply
);

  localparam logic [ID_W-1:0] ID_LAST = '1;
  localparam int unsigned WORD_CTRL = 1;
  localparam int unsigned WORD_SHADOW_FIRST = 16;
  localparam int unsigned WORD_SHADOW_LAST = 22;
  localparam int unsigned CAP_SMALL = 4;
  localparam int unsigned DISCARD_LONG = 44;
  localparam int unsigned DISCARD_W = 8;

  // ==========================================================================
  // Reset gate
  // ==========================================================================
  // Reset loads a key rather than a single bit, so that no random start state
  // passes for a reset and nothing is counted before the first one.
  localparam logic [31:0] RESET_KEY = 32'h6a09_e667;

  logic [31:0] reset_key_q;
  logic        reset_seen;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      reset_key_q <= RESET_KEY;
    end
  end

  assign reset_seen = reset_key_q == RESET_KEY;

  // ==========================================================================
  // Candidates per crossing
  // ==========================================================================
  logic [       CAP_W-1:0] list_cap;
  logic [CAND_COUNT_W-1:0] list_count;

  assign list_cap   = regs_all_cfg_bank[ident_disp_list.bank].cap;
  assign list_count = ident_disp_list.count;

  // ==========================================================================
  // Reply events
  // ==========================================================================
  // Per reply lane and slot: the slot lists the reply's sector on that lane.
  // The reply's crossing holds a slot, lists the sector, has received it, or
  // another crossing waits for the sector.
  logic [NUM_REQ_LANES-1:0][NUM_SLOTS-1:0][NUM_SECT_CAND-1:0] reply_sector_on_lane;
  logic [NUM_REQ_LANES-1:0]                                   reply_id_held;
  logic [NUM_REQ_LANES-1:0]                                   reply_id_sector;
  logic [NUM_REQ_LANES-1:0]                                   reply_received;
  logic [NUM_REQ_LANES-1:0]                                   reply_other_waits;
  logic [NUM_REQ_LANES-1:0]                                   reply_refused;

  always_comb begin
    for (int lane = 0; lane < NUM_REQ_LANES; lane++) begin
      reply_id_held[lane]     = 1'b0;
      reply_id_sector[lane]   = 1'b0;
      reply_received[lane]    = 1'b0;
      reply_other_waits[lane] = 1'b0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        for (int sect = 0; sect < NUM_SECT_CAND; sect++) begin
          reply_sector_on_lane[lane][slot][sect] = gath_slot_valid[slot] &&
              gath_slot_cand[slot].sector[sect] == gath_rx_sector[lane][SECTOR_W-1:0] &&
              (sect < NUM_M1_WIN ? lane < NUM_M1_WIN && gath_slot_cand[slot].m1_valid[sect] &&
               gath_slot_cand[slot].m1_lane[sect] == M1_LANE_W'(lane) : sect == lane);
        end
        if (gath_slot_valid[slot] && gath_slot_cand[slot].id == gath_rx_id[lane]) begin
          reply_id_held[lane] = 1'b1;
          reply_id_sector[lane] = reply_id_sector[lane] || reply_sector_on_lane[lane][slot] != '0;
          reply_received[lane]  = reply_received[lane] ||
              (reply_sector_on_lane[lane][slot] & gath_slot_recv[slot]) != '0;
        end else begin
          reply_other_waits[lane] = reply_other_waits[lane] ||
              (reply_sector_on_lane[lane][slot] & ~gath_slot_recv[slot]) != '0;
        end
      end
      reply_refused[lane] = gath_rx_done[lane] && gath_rx_open[lane] && !gath_rx_any[lane];
    end
  end

  // ==========================================================================
  // Reply cycle against the deadline
  // ==========================================================================
  logic [      NUM_IDS-1:0][TS_W-1:0] deadline_q;
  logic [NUM_REQ_LANES-1:0][TS_W-1:0] reply_offset;

  always_ff @(posedge clk) begin
    if (align_all_xing_valid) begin
      deadline_q[align_all_xing.id] <= align_all_xing.ts +
          TS_W'(regs_all_cfg_bank[align_all_xing.bank].latency) - TS_W'(DEADLINE_D);
    end
  end

  // A reply event comes one cycle after its last beat.
  always_comb begin
    for (int lane = 0; lane < NUM_REQ_LANES; lane++) begin
      reply_offset[lane] = now - TS_W'(1) - deadline_q[gath_rx_id[lane]];
    end
  end

  logic [NUM_REQ_LANES-1:0] reply_before;
  logic [NUM_REQ_LANES-1:0] reply_at;
  logic [NUM_REQ_LANES-1:0] reply_after;

  always_comb begin
    for (int lane = 0; lane < NUM_REQ_LANES; lane++) begin
      reply_before[lane] = gath_rx_done[lane] && reply_offset[lane] == '1;
      reply_at[lane]     = gath_rx_done[lane] && reply_offset[lane] == '0;
      reply_after[lane]  = gath_rx_done[lane] && reply_offset[lane] == TS_W'(1);
    end
  end

  // ==========================================================================
  // Requests held when their crossing closes
  // ==========================================================================
  logic [NUM_REQ_LANES-1:0] req_held_at_close;

  always_comb begin
    for (int lane = 0; lane < NUM_REQ_LANES; lane++) begin
      req_held_at_close[lane] = dec_disp_close_valid && req_valid[lane] && !req_ready[lane] &&
          req_data[lane].id == dec_disp_close_id;
    end
  end

  // ==========================================================================
  // Sync error causes
  // ==========================================================================
  logic [NUM_LANES-1:0] lane_flag0_wrong;
  logic [NUM_LANES-1:0] lane_flag1_wrong;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_flag0_wrong[lane] = !align_fifo_empty[lane] && !align_overflow[lane] &&
          align_fifo_head[lane].flag0 != align_expect_flag0;
      lane_flag1_wrong[lane] = !align_fifo_empty[lane] && !align_overflow[lane] &&
          align_fifo_head[lane].flag1 != align_xing_is_restart;
    end
  end

  // ==========================================================================
  // Latency decrease
  // ==========================================================================
  logic                 kept_q;
  logic [    LAT_W-1:0] kept_latency_q;
  logic [DISCARD_W-1:0] discards_q;
  logic                 decrease;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      kept_q         <= 1'b0;
      kept_latency_q <= '0;
      discards_q     <= '0;
    end else if (align_broadcast) begin
      kept_q         <= 1'b1;
      kept_latency_q <= align_latency;
      discards_q     <= '0;
    end else if (align_discard && discards_q != '1) begin
      discards_q <= discards_q + DISCARD_W'(1);
    end
  end

  assign decrease = align_broadcast && kept_q && align_latency < kept_latency_q;

  // ==========================================================================
  // Identifier of the previous pop
  // ==========================================================================
  logic            popped_q;
  logic            popped_restart_q;
  logic [ID_W-1:0] popped_id_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      popped_q         <= 1'b0;
      popped_restart_q <= 1'b0;
      popped_id_q      <= '0;
    end else if (align_xing_pop) begin
      popped_q         <= 1'b1;
      popped_restart_q <= align_restart_pop;
      popped_id_q      <= align_xing_id;
    end
  end

  // ==========================================================================
  // Traffic before a reset
  // ==========================================================================
  // These flops have no reset, because they must hold across its edge. A key
  // again keeps a random start state from passing for traffic.
  logic [31:0] traffic_key_q;
  logic        rst_n_q;
  logic        traffic;

  always_ff @(posedge clk) begin
    traffic_key_q <= (reset_seen && rst_sync_n && (dec_all_open != '0 || req_valid != '0)) ?
        RESET_KEY : '0;
    rst_n_q <= rst_n;
  end

  assign traffic = traffic_key_q == RESET_KEY;

  // ==========================================================================
  // Cover points: candidates per crossing
  // ==========================================================================
  c_cand_0 :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      ident_disp_valid && list_count == '0);

  c_cand_1 :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      ident_disp_valid && list_count == CAND_COUNT_W'(1));

  c_cand_2_to_11 :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      ident_disp_valid && list_count >= CAND_COUNT_W'(2) &&
      list_count <= CAND_COUNT_W'(MAX_CAND - 1));

  c_cand_12 :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      ident_disp_valid && list_count == CAND_COUNT_W'(MAX_CAND));

  c_cand_cap_plus_1 :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      ident_disp_valid && ident_disp_list.overflow &&
      list_count == CAND_COUNT_W'(list_cap) + CAND_COUNT_W'(1));

  // ==========================================================================
  // Cover points: CAP reached
  // ==========================================================================
  c_cap_1 :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      ident_disp_valid && list_cap == CAP_W'(1) && list_count >= CAND_COUNT_W'(1));

  c_cap_4 :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      ident_disp_valid && list_cap == CAP_W'(CAP_SMALL) &&
      list_count >= CAND_COUNT_W'(CAP_SMALL));

  c_cap_12 :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      ident_disp_valid && list_cap == CAP_W'(MAX_CAND) && list_count >= CAND_COUNT_W'(MAX_CAND));

  // ==========================================================================
  // Cover points: M1 sectors per candidate and duplicate requests
  // ==========================================================================
  c_m1_sectors_0 :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      disp_stage2_go && $countones(
      disp_m1_valid
  ) == 0);

  c_m1_sectors_1 :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      disp_stage2_go && $countones(
      disp_m1_valid
  ) == 1);

  c_m1_sectors_2 :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      disp_stage2_go && $countones(
      disp_m1_valid
  ) == 2);

  c_m1_sectors_3 :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      disp_stage2_go && $countones(
      disp_m1_valid
  ) == 3);

  c_m1_sectors_4 :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      disp_stage2_go && $countones(
      disp_m1_valid
  ) == 4);

  c_m1_shared :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      disp_stage2_go && (disp_m1_valid & disp_m1_seen) != '0);

  c_dup_m1 :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      disp_stage2_go && (disp_m1_valid & ~disp_m1_new) != '0);

  c_dup_m2 :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      disp_stage2_go && !disp_lane_push[LANE_M2]);

  c_dup_m4 :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      disp_stage2_go && !disp_lane_push[LANE_M4]);

  c_dup_m5 :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      disp_stage2_go && !disp_lane_push[LANE_M5]);

  // ==========================================================================
  // Cover points: reply events
  // ==========================================================================
  c_reply_complete :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen) gath_rx_any != '0);

  c_reply_mismatch_sector :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      (reply_refused & reply_id_held & ~reply_id_sector) != '0);

  c_reply_mismatch_id :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      (reply_refused & ~reply_id_sector & reply_other_waits) != '0);

  c_reply_mismatch_halves :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      (gath_rx_split & gath_rx_open) != '0);

  c_reply_duplicate :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      (reply_refused & reply_received) != '0);

  c_reply_late :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen) gath_late != '0);

  // ==========================================================================
  // Cover points: reply cycle and requests at the deadline
  // ==========================================================================
  c_reply_before_deadline :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen) reply_before != '0);

  c_reply_at_deadline :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen) reply_at != '0);

  c_reply_after_deadline :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen) reply_after != '0);

  c_req_held_at_deadline :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen) req_held_at_close != '0);

  // ==========================================================================
  // Cover points: decision flags
  // ==========================================================================
  c_flag_sync :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      dec_valid && dec_data.flags[FLAG_SYNC]);

  c_flag_overflow :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      dec_valid && dec_data.flags[FLAG_OVERFLOW]);

  c_flag_busy :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      dec_valid && dec_data.flags[FLAG_BUSY]);

  c_flag_timeout :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      dec_valid && dec_data.flags[FLAG_TIMEOUT]);

  c_flag_missing :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      dec_valid && dec_data.flags[FLAG_MISSING]);

  c_flag_mismatch :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      dec_valid && dec_data.flags[FLAG_MISMATCH]);

  c_flag_late :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      dec_valid && dec_data.flags[FLAG_LATE]);

  c_flag_resync :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      dec_valid && dec_data.flags[FLAG_RESYNC]);

  c_flag_sync_resync :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      dec_valid && dec_data.flags[FLAG_SYNC] && dec_data.flags[FLAG_RESYNC]);

  // ==========================================================================
  // Cover points: sync error causes and recovery
  // ==========================================================================
  c_sync_flag0 :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      align_link_pop && align_sync_error && lane_flag0_wrong != '0);

  c_sync_flag1 :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      align_link_pop && align_sync_error && lane_flag1_wrong != '0);

  c_sync_empty :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      align_link_pop && align_sync_error && align_fifo_empty != '0);

  c_sync_overflow :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      align_link_pop && align_sync_error && align_overflow != '0);

  c_restart_taken :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      align_restart_pop && align_recovery);

  c_restart_blocked :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen) align_restart_fail);

  // ==========================================================================
  // Cover points: latency decrease
  // ==========================================================================
  c_decrease_discard_0 :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      decrease && discards_q == '0);

  c_decrease_discard_1 :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      decrease && discards_q == DISCARD_W'(1));

  c_decrease_discard_44 :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      decrease && discards_q == DISCARD_W'(DISCARD_LONG));

  c_decrease_error_in_gap :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      align_discard && align_sync_error);

  // ==========================================================================
  // Cover points: commit and pT swap
  // ==========================================================================
  c_commit_reading :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      regs_commit_apply && align_in_read);

  c_commit_stopped :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      regs_commit_apply && align_stopped);

  c_commit_pending_refusal :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      regs_apb_capture && pwrite && regs_access_err && regs_commit_pending &&
      (regs_page_word[WORD_SHADOW_LAST:WORD_SHADOW_FIRST] != '0 ||
       (regs_page_word[WORD_CTRL] && pwdata[1])));

  c_pt_swap_traffic :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      regs_lut_swap_apply && align_in_read && dec_all_open != '0);

  // ==========================================================================
  // Cover points: operating modes
  // ==========================================================================
  c_mode_normal :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      align_all_xing_valid && regs_all_cfg_bank[align_all_xing.bank].opmode == OP_NORMAL);

  c_mode_spy :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      align_all_xing_valid && regs_all_cfg_bank[align_all_xing.bank].opmode == OP_SPY);

  c_inject_from_idle :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      align_inject_entry && align_in_idle);

  c_inject_from_reading :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      align_read_pop && align_enable && align_inject_mode);

  c_inject_leave :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      align_inject_pop && align_enable && !align_inject_mode);

  // ==========================================================================
  // Cover points: identifier wrap
  // ==========================================================================
  c_id_wrap_reading :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      align_read_pop && align_xing_id == '0 && popped_q && !popped_restart_q &&
      popped_id_q == ID_LAST);

  c_id_wrap_restart :
  cover property (@(posedge clk) disable iff (!rst_sync_n || !reset_seen)
      align_read_pop && align_xing_id == '0 && popped_q && popped_restart_q &&
      popped_id_q == ID_LAST);

  // ==========================================================================
  // Cover points: reset
  // ==========================================================================
  c_reset_mid_traffic :
  cover property (@(posedge clk) disable iff (!reset_seen) !rst_n && traffic);

  c_access_after_reset :
  cover property (@(posedge clk) disable iff (!reset_seen) psel && rst_n && !rst_n_q);

endmodule
