// ============================================================================
// vmt_cal_cover.sv
// Functional cover points of the calorimeter trigger
// ============================================================================

module vmt_cal_cover
  import vmt_cal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only the energies, sums and saturation bits of the finder rows are
    // read, and a few fields of the configuration.
    /* verilator lint_off UNUSEDSIGNAL */
    input cal_cfg_t         [1:0] regs_all_cfg,
    input logic                   regs_all_active_bank,
    input cal_step_t              grid_find_step,
    input cal_window_t            grid_find_window,
    input cal_xing_t              align_all_xing,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   align_all_xing_valid,
    input cal_align_event_t       align_regs_event,

    input logic                  frm_valid,
    input logic                  frm_first,
    input logic [CAL_BEAT_W-1:0] frm_data
);

  localparam int unsigned NEIGHBOURS = 8;
  localparam int unsigned EARLIER = NEIGHBOURS / 2;
  localparam int unsigned EG_ROW = CAL_CORE_FIRST - 1;  // window row of anchor row 0
  localparam int unsigned EG_COL = CAL_CORE_FIRST - 1;
  localparam int unsigned EG_ROWS = CAL_ROWS_PER_PHASE + 2;
  localparam int unsigned EG_COLS = CAL_CORE_SIZE + 2;
  localparam int unsigned BLOCK_ROWS = 3;  // window rows 2 to 7
  localparam int unsigned BLOCK_COLS = CAL_BLOCKS - 2;  // grid block columns 1 to 10
  localparam int unsigned HOE_W = CAL_EG_ET_W + CAL_EG_HOE_W + 1;
  localparam int unsigned CLUSTER_400 = 400;
  localparam logic [CAL_SUM_W-1:0] SUM_HIGH = '1;
  localparam logic [CAL_SUM_W-1:0] SIGNED_HIGH = {1'b0, {(CAL_SUM_W - 1) {1'b1}}};
  localparam logic [CAL_SUM_W-1:0] SIGNED_LOW = {1'b1, {(CAL_SUM_W - 1) {1'b0}}};
  localparam logic [CAL_ID_W-1:0] ID_LAST = '1;

  // compare value of either finder, 1023 or 2047 when saturated
  typedef logic [CAL_BLOCK_W-1:0] compare_t;

  // ==========================================================================
  // Reset gate
  // ==========================================================================
  // Reset loads a key rather than a single bit, so that no random start state
  // passes for a reset and nothing is counted before the first one.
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
  // Tie rule
  // ==========================================================================
  // Neighbours 0 to 7 in raster order: the row above, the two beside, the row
  // below. Bit n is set when the centre equals neighbour n, passes the seed,
  // and beats the seven others, so the tie rule alone decides the peak.
  function automatic logic local_max(input compare_t centre,
                                     input compare_t [NEIGHBOURS-1:0] around);
    logic [NEIGHBOURS-1:0] beats;

    for (int n = 0; n < NEIGHBOURS; n++) begin
      beats[n] = n < EARLIER ? centre > around[n] : centre >= around[n];
    end
    return &beats;
  endfunction

  function automatic logic [NEIGHBOURS-1:0] tie_decides(
      input compare_t centre, input compare_t [NEIGHBOURS-1:0] around, input compare_t seed);
    logic [NEIGHBOURS-1:0] beats;
    logic [NEIGHBOURS-1:0] decides;

    for (int n = 0; n < NEIGHBOURS; n++) begin
      beats[n] = n < EARLIER ? centre > around[n] : centre >= around[n];
    end
    for (int n = 0; n < NEIGHBOURS; n++) begin
      decides[n] = (centre != '0) && (centre >= seed) && (centre == around[n]) &&
          (&(beats | (NEIGHBOURS'(1) << n)));
    end
    return decides;
  endfunction

  // ==========================================================================
  // e/gamma anchors of the phase
  // ==========================================================================
  logic     [     EG_ROWS-1:0][EG_COLS-1:0][CAL_EG_ET_W-1:0] ecal_sum;
  logic     [     EG_ROWS-1:0][EG_COLS-1:0][CAL_EG_ET_W-1:0] hcal_sum;
  logic     [     EG_ROWS-1:0][EG_COLS-1:0]                  ecal_sat;
  logic     [     EG_ROWS-1:0][EG_COLS-1:0]                  hcal_sat;
  compare_t [     EG_ROWS-1:0][EG_COLS-1:0]                  eg_value;
  compare_t                                                  eg_seed;
  logic     [CAL_EG_HOE_W-1:0]                               eg_hoe;
  logic     [  NEIGHBOURS-1:0]                               eg_tie;
  logic                                                      sat_beside_400;
  logic                                                      sat_skips_hoe;
  logic                                                      hcal_sat_small;

  always_comb begin
    for (int r = 0; r < EG_ROWS; r++) begin
      for (int q = 0; q < EG_COLS; q++) begin
        ecal_sum[r][q] = '0;
        hcal_sum[r][q] = '0;
        ecal_sat[r][q] = 1'b0;
        hcal_sat[r][q] = 1'b0;
        for (int i = 0; i < 2; i++) begin
          for (int j = 0; j < 2; j++) begin
            ecal_sum[r][q] = ecal_sum[r][q] +
                CAL_EG_ET_W'(grid_find_window[EG_ROW+r+i][EG_COL+q+j].tower.ecal);
            hcal_sum[r][q] = hcal_sum[r][q] +
                CAL_EG_ET_W'(grid_find_window[EG_ROW+r+i][EG_COL+q+j].tower.hcal);
            ecal_sat[r][q] = ecal_sat[r][q] ||
                (grid_find_window[EG_ROW+r+i][EG_COL+q+j].tower.ecal == CAL_ENERGY_SAT);
            hcal_sat[r][q] = hcal_sat[r][q] ||
                (grid_find_window[EG_ROW+r+i][EG_COL+q+j].tower.hcal == CAL_ENERGY_SAT);
          end
        end
        eg_value[r][q] = ecal_sat[r][q] ? compare_t'(CAL_EG_ET_SAT) : compare_t'(ecal_sum[r][q]);
      end
    end
  end

  assign eg_seed = compare_t'(regs_all_cfg[grid_find_step.bank].eg_seed);
  assign eg_hoe  = regs_all_cfg[grid_find_step.bank].eg_hoe;

  always_comb begin
    compare_t [NEIGHBOURS-1:0] around;
    logic hoe_fails;
    logic sat_near;

    eg_tie         = '0;
    sat_beside_400 = 1'b0;
    sat_skips_hoe  = 1'b0;
    hcal_sat_small = 1'b0;
    for (int r = 1; r <= CAL_ROWS_PER_PHASE; r++) begin
      for (int q = 1; q <= CAL_CORE_SIZE; q++) begin
        around = {
          eg_value[r+1][q+1],
          eg_value[r+1][q],
          eg_value[r+1][q-1],
          eg_value[r][q+1],
          eg_value[r][q-1],
          eg_value[r-1][q+1],
          eg_value[r-1][q],
          eg_value[r-1][q-1]
        };
        sat_near = ecal_sat[r-1][q-1] || ecal_sat[r-1][q] || ecal_sat[r-1][q+1] ||
            ecal_sat[r][q-1] || ecal_sat[r][q+1] || ecal_sat[r+1][q-1] || ecal_sat[r+1][q] ||
            ecal_sat[r+1][q+1];
        hoe_fails = (HOE_W'(hcal_sum[r][q]) << 4) > (HOE_W'(eg_hoe) * HOE_W'(ecal_sum[r][q]));
        eg_tie = eg_tie | tie_decides(eg_value[r][q], around, eg_seed);

        // CR-4 e/gamma cases
        if (!ecal_sat[r][q] && ecal_sum[r][q] >= CAL_EG_ET_W'(CLUSTER_400) && sat_near) begin
          sat_beside_400 = 1'b1;
        end
        if (ecal_sat[r][q] && hoe_fails && local_max(eg_value[r][q], around)) begin
          sat_skips_hoe = 1'b1;
        end
        if (hcal_sat[r][q] && !ecal_sat[r][q] && ecal_sum[r][q] != '0 &&
            ecal_sum[r][q] < CAL_EG_ET_W'(CAL_ENERGY_SAT)) begin
          hcal_sat_small = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Jet tower blocks of the phase
  // ==========================================================================
  compare_t [BLOCK_ROWS-1:0][BLOCK_COLS-1:0] block_sum;
  logic     [BLOCK_ROWS-1:0][BLOCK_COLS-1:0] block_sat;
  compare_t [BLOCK_ROWS-1:0][BLOCK_COLS-1:0] block_value;
  compare_t                                  jet_seed;
  logic     [NEIGHBOURS-1:0]                 jet_tie;
  logic                                      sat_jet_beside_larger;

  always_comb begin
    for (int row = 0; row < BLOCK_ROWS; row++) begin
      for (int col = 0; col < BLOCK_COLS; col++) begin
        block_sum[row][col] = '0;
        block_sat[row][col] = 1'b0;
        for (int i = 0; i < 2; i++) begin
          for (int j = 0; j < 2; j++) begin
            block_sum[row][col] = block_sum[row][col] +
                compare_t'(grid_find_window[2*row+2+i][2*col+2+j].tsum);
            block_sat[row][col] = block_sat[row][col] || grid_find_window[2*row+2+i][2*col+2+j].sat;
          end
        end
        block_value[row][col] = block_sat[row][col] ? '1 : block_sum[row][col];
      end
    end
  end

  assign jet_seed = regs_all_cfg[grid_find_step.bank].jet_seed;

  always_comb begin
    compare_t [NEIGHBOURS-1:0] around;
    logic     [NEIGHBOURS-1:0] larger;

    jet_tie               = '0;
    sat_jet_beside_larger = 1'b0;
    for (int col = 1; col <= CAL_JETS_PER_PHASE; col++) begin
      around = {
        block_value[2][col+1],
        block_value[2][col],
        block_value[2][col-1],
        block_value[1][col+1],
        block_value[1][col-1],
        block_value[0][col+1],
        block_value[0][col],
        block_value[0][col-1]
      };
      jet_tie = jet_tie | tie_decides(block_value[1][col], around, jet_seed);

      // CR-4 jet case
      for (int n = 0; n < NEIGHBOURS; n++) begin
        larger[n] = (around[n] != '1) && (around[n] > block_sum[1][col]);
      end
      if (block_sat[1][col] && larger != '0) begin
        sat_jet_beside_larger = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Frames on the port
  // ==========================================================================
  logic                     frame_start;
  logic                     sums_beat;
  logic                     start_q;
  logic [     CAL_ID_W-1:0] frame_id;
  logic [CAL_NUM_FLAGS-1:0] flags;
  logic [  CAL_COUNT_W-1:0] eg_count;
  logic [  CAL_COUNT_W-1:0] jet_count;
  logic [    CAL_SUM_W-1:0] sum_et;
  logic [    CAL_SUM_W-1:0] sum_ht;
  logic [    CAL_SUM_W-1:0] sum_ex;
  logic [    CAL_SUM_W-1:0] sum_ey;
  logic                     seen_frame_q;
  logic [     CAL_ID_W-1:0] last_id_q;
  logic [CAL_NUM_FLAGS-1:0] last_flags_q;

  assign frame_start = frm_valid && frm_first;
  assign sums_beat   = frm_valid && !frm_first && start_q;
  assign frame_id    = frm_data[CAL_ID_W-1:0];
  assign flags       = frm_data[15:8];
  assign eg_count    = frm_data[23:16];
  assign jet_count   = frm_data[31:24];
  assign sum_et      = frm_data[15:0];
  assign sum_ht      = frm_data[31:16];
  assign sum_ex      = frm_data[47:32];
  assign sum_ey      = frm_data[63:48];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= frame_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_frame_q <= 1'b0;
      last_id_q    <= '0;
      last_flags_q <= '0;
    end else if (frame_start) begin
      seen_frame_q <= 1'b1;
      last_id_q    <= frame_id;
      last_flags_q <= flags;
    end
  end

  // ==========================================================================
  // Pops and modes
  // ==========================================================================
  cal_opmode_e                 pop_mode;
  cal_opmode_e                 last_mode_q;
  logic                        kept_q;
  logic        [CAL_LAT_W-1:0] last_latency_q;
  logic                        recovery_q;

  assign pop_mode = regs_all_cfg[align_all_xing.bank].opmode;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_q         <= 1'b0;
      last_mode_q    <= CAL_OP_NORMAL;
      last_latency_q <= '0;
    end else if (align_all_xing_valid) begin
      kept_q         <= 1'b1;
      last_mode_q    <= pop_mode;
      last_latency_q <= regs_all_cfg[align_all_xing.bank].latency;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recovery_q <= 1'b0;
    end else if (align_regs_event.recovery || (align_all_xing_valid && align_all_xing.resync)) begin
      recovery_q <= align_regs_event.recovery;
    end
  end

  // ==========================================================================
  // Cover points: frame flags
  // ==========================================================================
  c_sync_set :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_start && flags[CAL_FLAG_SYNC]);

  c_sync_clear :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_start && !flags[CAL_FLAG_SYNC] && last_flags_q[CAL_FLAG_SYNC]);

  c_saturated_set :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_start && flags[CAL_FLAG_SATURATED]);

  c_saturated_clear :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_start && !flags[CAL_FLAG_SATURATED] && last_flags_q[CAL_FLAG_SATURATED]);

  c_eg_lost_set :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_start && flags[CAL_FLAG_EG_LOST]);

  c_eg_lost_clear :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_start && !flags[CAL_FLAG_EG_LOST] && last_flags_q[CAL_FLAG_EG_LOST]);

  c_jet_lost_set :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_start && flags[CAL_FLAG_JET_LOST]);

  c_jet_lost_clear :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_start && !flags[CAL_FLAG_JET_LOST] && last_flags_q[CAL_FLAG_JET_LOST]);

  c_sum_ovf_set :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_start && flags[CAL_FLAG_SUM_OVF]);

  c_sum_ovf_clear :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_start && !flags[CAL_FLAG_SUM_OVF] && last_flags_q[CAL_FLAG_SUM_OVF]);

  c_injected_set :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_start && flags[CAL_FLAG_INJECTED]);

  c_injected_clear :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_start && !flags[CAL_FLAG_INJECTED] && last_flags_q[CAL_FLAG_INJECTED]);

  c_lane_off_set :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_start && flags[CAL_FLAG_LANE_OFF]);

  c_lane_off_clear :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_start && !flags[CAL_FLAG_LANE_OFF] && last_flags_q[CAL_FLAG_LANE_OFF]);

  c_resync_set :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_start && flags[CAL_FLAG_RESYNC]);

  c_resync_clear :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_start && !flags[CAL_FLAG_RESYNC] && last_flags_q[CAL_FLAG_RESYNC]);

  // ==========================================================================
  // Cover points: CR-4 saturation cases
  // ==========================================================================
  c_cr4_sat_beside_400 :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_find_step.valid && sat_beside_400);

  c_cr4_sat_skips_hoe :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_find_step.valid && sat_skips_hoe);

  c_cr4_hcal_sat_small :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_find_step.valid && hcal_sat_small);

  c_cr4_sat_jet_beside_larger :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_find_step.valid && sat_jet_beside_larger);

  // ==========================================================================
  // Cover points: ties of the e/gamma anchors, neighbours in raster order
  // ==========================================================================
  c_eg_tie_up_left :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_find_step.valid && eg_tie[0]);

  c_eg_tie_up :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_find_step.valid && eg_tie[1]);

  c_eg_tie_up_right :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_find_step.valid && eg_tie[2]);

  c_eg_tie_left :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_find_step.valid && eg_tie[3]);

  c_eg_tie_right :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_find_step.valid && eg_tie[4]);

  c_eg_tie_down_left :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_find_step.valid && eg_tie[5]);

  c_eg_tie_down :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_find_step.valid && eg_tie[6]);

  c_eg_tie_down_right :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_find_step.valid && eg_tie[7]);

  // ==========================================================================
  // Cover points: ties of the jet blocks, neighbours in raster order
  // ==========================================================================
  c_jet_tie_up_left :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_find_step.valid && jet_tie[0]);

  c_jet_tie_up :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_find_step.valid && jet_tie[1]);

  c_jet_tie_up_right :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_find_step.valid && jet_tie[2]);

  c_jet_tie_left :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_find_step.valid && jet_tie[3]);

  c_jet_tie_right :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_find_step.valid && jet_tie[4]);

  c_jet_tie_down_left :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_find_step.valid && jet_tie[5]);

  c_jet_tie_down :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_find_step.valid && jet_tie[6]);

  c_jet_tie_down_right :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      grid_find_step.valid && jet_tie[7]);

  // ==========================================================================
  // Cover points: candidate counts and sums
  // ==========================================================================
  c_eg_lost_at_five :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_start && eg_count == CAL_COUNT_W'(CAL_TOP + 1) && flags[CAL_FLAG_EG_LOST]);

  c_eg_kept_at_four :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_start && eg_count == CAL_COUNT_W'(CAL_TOP) && !flags[CAL_FLAG_EG_LOST]);

  c_jet_lost_at_five :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_start && jet_count == CAL_COUNT_W'(CAL_TOP + 1) && flags[CAL_FLAG_JET_LOST]);

  c_jet_kept_at_four :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_start && jet_count == CAL_COUNT_W'(CAL_TOP) && !flags[CAL_FLAG_JET_LOST]);

  c_et_high :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sums_beat && sum_et == SUM_HIGH);

  c_ht_high :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sums_beat && sum_ht == SUM_HIGH);

  c_ex_high :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sums_beat && sum_ex == SIGNED_HIGH);

  c_ex_low :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sums_beat && sum_ex == SIGNED_LOW);

  c_ey_high :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sums_beat && sum_ey == SIGNED_HIGH);

  c_ey_low :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sums_beat && sum_ey == SIGNED_LOW);

  // ==========================================================================
  // Cover points: identifiers, discards, commits and restarts
  // ==========================================================================
  c_id_wrap :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_start && seen_frame_q && last_id_q == ID_LAST && frame_id == '0 &&
      !flags[CAL_FLAG_RESYNC]);

  c_discard_after_decrease :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      align_regs_event.discard && kept_q &&
      regs_all_cfg[regs_all_active_bank].latency < last_latency_q);

  c_commit_in_burst :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      align_regs_event.commit && frm_valid);

  c_restart_at_restart_id :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      align_all_xing_valid && align_all_xing.resync && recovery_q &&
      align_all_xing.id == regs_all_cfg[align_all_xing.bank].restart_id &&
      align_all_xing.id != '0);

  // ==========================================================================
  // Cover points: operating modes of kept pops and the switches between them
  // ==========================================================================
  c_mode_normal :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      align_all_xing_valid && pop_mode == CAL_OP_NORMAL);

  c_mode_spy :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      align_all_xing_valid && pop_mode == CAL_OP_SPY);

  c_mode_inject :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      align_all_xing_valid && pop_mode == CAL_OP_INJECT);

  c_normal_to_spy :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      align_all_xing_valid && kept_q && last_mode_q == CAL_OP_NORMAL && pop_mode == CAL_OP_SPY);

  c_normal_to_inject :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      align_all_xing_valid && kept_q && last_mode_q == CAL_OP_NORMAL &&
      pop_mode == CAL_OP_INJECT);

  c_spy_to_normal :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      align_all_xing_valid && kept_q && last_mode_q == CAL_OP_SPY && pop_mode == CAL_OP_NORMAL);

  c_spy_to_inject :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      align_all_xing_valid && kept_q && last_mode_q == CAL_OP_SPY && pop_mode == CAL_OP_INJECT);

  c_inject_to_normal :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      align_all_xing_valid && kept_q && last_mode_q == CAL_OP_INJECT &&
      pop_mode == CAL_OP_NORMAL);

  c_inject_to_spy :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      align_all_xing_valid && kept_q && last_mode_q == CAL_OP_INJECT && pop_mode == CAL_OP_SPY);

endmodule
