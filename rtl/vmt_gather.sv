// ============================================================================
// vmt_gather.sv
// Pad-map gatherer, slot file and reply fan-out
// ============================================================================

module vmt_gather
  import vmt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic regs_gath_half,

    input  logic                               disp_gath_wr_valid,
    input  logic       [$clog2(NUM_SLOTS)-1:0] disp_gath_wr_slot,
    input  slot_cand_t                         disp_gath_wr_cand,
    output logic       [        NUM_SLOTS-1:0] gath_disp_free,

    input logic        [NUM_REQ_LANES-1:0] rep_valid,
    input reply_word_t [NUM_REQ_LANES-1:0] rep_data,

    input logic [NUM_IDS-1:0] dec_gath_open,
    input logic               dec_gath_abort_valid,
    input logic [   ID_W-1:0] dec_gath_abort_id,

    output logic      gath_pool_valid,
    output eng_cand_t gath_pool_cand,
    input  logic      pool_gath_ready,

    output logic [      NUM_IDS-1:0] gath_dec_mismatch,
    output logic [NUM_REQ_LANES-1:0] gath_all_late,
    output logic [      NUM_IDS-1:0] gath_dec_waiting
);

  // ==========================================================================
  // Local types
  // ==========================================================================
  localparam int unsigned LANE_SEL_W = $clog2(NUM_M1_WIN);

  typedef struct packed {
    logic [NUM_M1_WIN-1:0][PADS_LARGE-1:0] m1;
    logic [PADS_LARGE-1:0]                 m2;
    logic [PADS_SMALL-1:0]                 m3;
    logic [PADS_SMALL-1:0]                 m4;
    logic [PADS_SMALL-1:0]                 m5;
  } slot_pads_t;

  // ==========================================================================
  // Slot file
  // ==========================================================================
  logic       [NUM_SLOTS-1:0]                    slot_valid_q;
  slot_cand_t [NUM_SLOTS-1:0]                    slot_cand_q;
  logic       [NUM_SLOTS-1:0][NUM_SECT_CAND-1:0] slot_recv_q;
  slot_pads_t [NUM_SLOTS-1:0]                    slot_pads_q;

  // Bit [older][newer] is set when the two slots hold different crossings and
  // the first was dispatched earlier.
  logic       [NUM_SLOTS-1:0][    NUM_SLOTS-1:0] slot_before_q;

  logic                                          slot_write;
  logic       [NUM_SLOTS-1:0]                    slot_write_sel;
  logic       [NUM_SLOTS-1:0][NUM_SECT_CAND-1:0] slot_wait;
  logic       [NUM_SLOTS-1:0]                    slot_complete;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      for (int sect = 0; sect < NUM_SECT_CAND; sect++) begin
        slot_wait[slot][sect] = slot_valid_q[slot] && !slot_recv_q[slot][sect];
      end
      for (int pos = 0; pos < NUM_M1_WIN; pos++) begin
        if (!slot_cand_q[slot].m1_valid[pos]) begin
          slot_wait[slot][pos] = 1'b0;
        end
      end
      slot_complete[slot] = slot_valid_q[slot] && (slot_wait[slot] == '0);
    end
  end

  // No slot is offered while the unit is in reset and in the cycle after.
  logic gath_live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gath_live_q <= 1'b0;
    end else begin
      gath_live_q <= 1'b1;
    end
  end

  assign gath_disp_free = gath_live_q ? ~slot_valid_q : '0;

  // ==========================================================================
  // Abort
  // ==========================================================================
  logic                 abort_valid_s1;
  logic [     ID_W-1:0] abort_id_s1;
  logic [NUM_SLOTS-1:0] slot_abort_now;
  logic [NUM_SLOTS-1:0] slot_abort_s1;
  logic                 wr_abort_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_valid_s1 <= 1'b0;
      abort_id_s1    <= '0;
    end else begin
      abort_valid_s1 <= dec_gath_abort_valid;
      if (dec_gath_abort_valid) begin
        abort_id_s1 <= dec_gath_abort_id;
      end
    end
  end

  // The abort compares read a copy of each slot identifier, because the
  // slot file copy drives every reply compare and is too slow to reach the
  // oldest-slot pick in the same cycle. The copy is reset, which also keeps
  // synthesis from merging it back into the slot file.
  logic [NUM_SLOTS-1:0][ID_W-1:0] slot_abort_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_abort_id_q <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (slot_write_sel[slot]) begin
          slot_abort_id_q[slot] <= disp_gath_wr_cand.id;
        end
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_abort_now[slot] = dec_gath_abort_valid && (slot_abort_id_q[slot] == dec_gath_abort_id);
      slot_abort_s1[slot]  = abort_valid_s1 && (slot_abort_id_q[slot] == abort_id_s1);
    end
  end

  assign wr_abort_s1 = abort_valid_s1 && (disp_gath_wr_cand.id == abort_id_s1);

  // ==========================================================================
  // Reply receivers
  // ==========================================================================
  logic [NUM_REQ_LANES-1:0]                 rx_done_s1;
  logic [NUM_REQ_LANES-1:0]                 rx_split_s1;
  logic [NUM_REQ_LANES-1:0]                 rx_open_s1;
  logic [NUM_REQ_LANES-1:0][      ID_W-1:0] rx_id_s1;
  logic [NUM_REQ_LANES-1:0][    ADDR_W-1:0] rx_sector_s1;
  logic [NUM_REQ_LANES-1:0][PADS_LARGE-1:0] rx_pads_s1;

  for (genvar lane = 0; lane < NUM_REQ_LANES; lane++) begin : g_rx
    vmt_gather_rx #(
        .PAIR(lane <= LANE_M2)
    ) u_rx (
        .clk              (clk),
        .rst_n            (rst_n),
        .rep_valid        (rep_valid[lane]),
        .rep_data         (rep_data[lane]),
        .dec_rx_open      (dec_gath_open),
        .rx_gath_done_s1  (rx_done_s1[lane]),
        .rx_gath_split_s1 (rx_split_s1[lane]),
        .rx_gath_open_s1  (rx_open_s1[lane]),
        .rx_gath_id_s1    (rx_id_s1[lane]),
        .rx_gath_sector_s1(rx_sector_s1[lane]),
        .rx_gath_pads_s1  (rx_pads_s1[lane])
    );
  end

  // ==========================================================================
  // Fan-out compare
  // ==========================================================================
  // Every reply of cycle e is compared with every slot in cycle e + 1 and
  // written at the end of that cycle.
  logic [NUM_REQ_LANES-1:0]                                   rx_live_s1;
  logic [NUM_REQ_LANES-1:0][NUM_SLOTS-1:0][NUM_SECT_CAND-1:0] rx_hit_s1;
  logic [NUM_REQ_LANES-1:0]                                   rx_any_s1;

  for (genvar lane = 0; lane < NUM_REQ_LANES; lane++) begin : g_live
    assign rx_live_s1[lane] = rx_done_s1[lane] && rx_open_s1[lane] &&
                              (rx_sector_s1[lane][ADDR_W-1] == regs_gath_half);
  end

  always_comb begin
    rx_hit_s1 = '0;
    for (int lane = 0; lane < NUM_REQ_LANES; lane++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        for (int sect = 0; sect < NUM_SECT_CAND; sect++) begin
          if (sect < NUM_M1_WIN) begin
            rx_hit_s1[lane][slot][sect] =
                (lane < NUM_M1_WIN) &&
                (slot_cand_q[slot].m1_lane[sect] == LANE_SEL_W'(lane));
          end else begin
            rx_hit_s1[lane][slot][sect] = (lane == sect);
          end
          rx_hit_s1[lane][slot][sect] = rx_hit_s1[lane][slot][sect] && rx_live_s1[lane] &&
              slot_wait[slot][sect] && (slot_cand_q[slot].id == rx_id_s1[lane]) &&
              (slot_cand_q[slot].sector[sect] == rx_sector_s1[lane][SECTOR_W-1:0]);
        end
      end
      rx_any_s1[lane] = (rx_hit_s1[lane] != '0);
    end
  end

  // ==========================================================================
  // Reply errors
  // ==========================================================================
  logic [NUM_REQ_LANES-1:0] late_s1;
  logic [NUM_REQ_LANES-1:0] mismatch_s1;
  logic [      NUM_IDS-1:0] mismatch_ids_s1;

  always_comb begin
    mismatch_ids_s1 = '0;
    for (int lane = 0; lane < NUM_REQ_LANES; lane++) begin
      late_s1[lane] = (rx_done_s1[lane] || rx_split_s1[lane]) && !rx_open_s1[lane];
      mismatch_s1[lane] = rx_open_s1[lane] &&
                          (rx_split_s1[lane] || (rx_done_s1[lane] && !rx_any_s1[lane]));
      if (mismatch_s1[lane]) begin
        mismatch_ids_s1[rx_id_s1[lane]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gath_all_late     <= '0;
      gath_dec_mismatch <= '0;
    end else begin
      gath_all_late     <= late_s1;
      gath_dec_mismatch <= mismatch_ids_s1;
    end
  end

  // ==========================================================================
  // Oldest complete slot
  // ==========================================================================
  logic [NUM_SLOTS-1:0] pick_q;
  logic                 pick_valid_q;
  logic [NUM_SLOTS-1:0] pick_live;
  logic                 pool_take;
  logic [NUM_SLOTS-1:0] pick_cand;
  logic [NUM_SLOTS-1:0] pick_beaten;
  logic [NUM_SLOTS-1:0] pick_d;

  assign pick_live       = pick_q & slot_valid_q & ~slot_abort_now & ~slot_abort_s1;
  assign gath_pool_valid = pick_valid_q && (pick_live != '0);
  assign pool_take       = gath_pool_valid && pool_gath_ready;

  // Slots of a crossing under abort are skipped, so that the pool never takes
  // a candidate in or after the abort cycle.
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      pick_cand[slot] = slot_complete[slot] && !slot_abort_now[slot] && !slot_abort_s1[slot] &&
                        !(pool_take && pick_q[slot]);
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      pick_beaten[slot] = 1'b0;
      for (int other = 0; other < NUM_SLOTS; other++) begin
        if (pick_cand[other] && (slot_before_q[other][slot] ||
                                 (!slot_before_q[slot][other] && (other < slot)))) begin
          pick_beaten[slot] = 1'b1;
        end
      end
    end
    pick_d = pick_cand & ~pick_beaten;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q       <= '0;
      pick_valid_q <= 1'b0;
    end else begin
      pick_q       <= pick_d;
      pick_valid_q <= (pick_d != '0);
    end
  end

  // load mux
  always_comb begin
    gath_pool_cand = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (pick_q[slot]) begin
        gath_pool_cand.m1_pads  = gath_pool_cand.m1_pads | slot_pads_q[slot].m1;
        gath_pool_cand.m2_pads  = gath_pool_cand.m2_pads | slot_pads_q[slot].m2;
        gath_pool_cand.m3_pads  = gath_pool_cand.m3_pads | slot_pads_q[slot].m3;
        gath_pool_cand.m4_pads  = gath_pool_cand.m4_pads | slot_pads_q[slot].m4;
        gath_pool_cand.m5_pads  = gath_pool_cand.m5_pads | slot_pads_q[slot].m5;
        gath_pool_cand.m1_valid = gath_pool_cand.m1_valid | slot_cand_q[slot].m1_valid;
        gath_pool_cand.geo      = gath_pool_cand.geo | slot_cand_q[slot].geo;
        gath_pool_cand.bank     = gath_pool_cand.bank | slot_cand_q[slot].bank;
        gath_pool_cand.lut_bank = gath_pool_cand.lut_bank | slot_cand_q[slot].lut_bank;
        gath_pool_cand.id       = gath_pool_cand.id | slot_cand_q[slot].id;
      end
    end
  end

  // ==========================================================================
  // Slot state
  // ==========================================================================
  assign slot_write = disp_gath_wr_valid && !wr_abort_s1;

  always_comb begin
    slot_write_sel = '0;
    slot_write_sel[disp_gath_wr_slot] = slot_write;
  end

  // Slots written in one run of writes with the same identifier belong to one
  // crossing. A slot is younger than every occupied slot outside its run.
  logic                 run_valid_q;
  logic [     ID_W-1:0] run_id_q;
  logic [NUM_SLOTS-1:0] run_slots_q;
  logic                 wr_new_run;
  logic [NUM_SLOTS-1:0] wr_older;

  assign wr_new_run = !run_valid_q || (disp_gath_wr_cand.id != run_id_q);
  assign wr_older   = slot_valid_q & ~(wr_new_run ? '0 : run_slots_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_valid_q <= 1'b0;
      run_id_q    <= '0;
      run_slots_q <= '0;
    end else if (slot_write) begin
      run_valid_q <= 1'b1;
      run_id_q    <= disp_gath_wr_cand.id;
      run_slots_q <= (wr_new_run ? '0 : run_slots_q) | slot_write_sel;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q  <= '0;
      slot_recv_q   <= '0;
      slot_before_q <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (slot_write_sel[slot]) begin
          slot_valid_q[slot] <= 1'b1;
          slot_recv_q[slot]  <= '0;
          for (int other = 0; other < NUM_SLOTS; other++) begin
            slot_before_q[slot][other] <= 1'b0;
            slot_before_q[other][slot] <= wr_older[other];
          end
        end else begin
          if ((pool_take && pick_q[slot]) || slot_abort_s1[slot]) begin
            slot_valid_q[slot] <= 1'b0;
          end
          for (int sect = 0; sect < NUM_SECT_CAND; sect++) begin
            for (int lane = 0; lane < NUM_REQ_LANES; lane++) begin
              if (rx_hit_s1[lane][slot][sect]) begin
                slot_recv_q[slot][sect] <= 1'b1;
              end
            end
          end
        end
      end
    end
  end

  // candidate and pad maps
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slot_write_sel[slot]) begin
        slot_cand_q[slot] <= disp_gath_wr_cand;
        slot_pads_q[slot] <= '0;
      end else begin
        for (int pos = 0; pos < NUM_M1_WIN; pos++) begin
          for (int lane = 0; lane < NUM_M1_WIN; lane++) begin
            if (rx_hit_s1[lane][slot][pos]) begin
              slot_pads_q[slot].m1[pos] <= rx_pads_s1[lane];
            end
          end
        end
        if (rx_hit_s1[LANE_M2][slot][LANE_M2]) begin
          slot_pads_q[slot].m2 <= rx_pads_s1[LANE_M2];
        end
        if (rx_hit_s1[LANE_M3][slot][LANE_M3]) begin
          slot_pads_q[slot].m3 <= rx_pads_s1[LANE_M3][PADS_SMALL-1:0];
        end
        if (rx_hit_s1[LANE_M4][slot][LANE_M4]) begin
          slot_pads_q[slot].m4 <= rx_pads_s1[LANE_M4][PADS_SMALL-1:0];
        end
        if (rx_hit_s1[LANE_M5][slot][LANE_M5]) begin
          slot_pads_q[slot].m5 <= rx_pads_s1[LANE_M5][PADS_SMALL-1:0];
        end
      end
    end
  end

  // ==========================================================================
  // Waiting crossings
  // ==========================================================================
  // Read straight from the slot file, which in cycle d + 1 holds every reply
  // of cycle d - 1 and still holds the slots of a crossing aborted in cycle d.
  always_comb begin
    gath_dec_waiting = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slot_valid_q[slot] && !slot_complete[slot]) begin
        gath_dec_waiting[slot_cand_q[slot].id] = 1'b1;
      end
    end
  end

endmodule
