// ============================================================================
// vmt_cal_pkg.sv
// Widths, enums and records of the calorimeter trigger
// ============================================================================

/* verilator lint_off UNUSEDPARAM */
package vmt_cal_pkg;

  // ==========================================================================
  // Timing
  // ==========================================================================
  localparam int unsigned CAL_XING_CYCLES = 10;
  localparam int unsigned CAL_ID_W = 7;
  localparam int unsigned CAL_NUM_IDS = 1 << CAL_ID_W;
  localparam int unsigned CAL_TS_W = 10;  // free-running cycle stamp
  localparam int unsigned CAL_LAT_W = 9;
  localparam int unsigned CAL_LAT_MIN = 64;
  localparam int unsigned CAL_LAT_MAX = 511;
  localparam int unsigned CAL_FRAME_GAP = 6;  // release times of kept crossings
  localparam int unsigned CAL_DEPTH_MAX = 40;  // pop to frame queue write

  // ==========================================================================
  // Grid and lanes
  // ==========================================================================
  localparam int unsigned CAL_ROWS = 24;  // eta
  localparam int unsigned CAL_COLS = 24;  // phi
  localparam int unsigned CAL_TOWERS = CAL_ROWS * CAL_COLS;
  localparam int unsigned CAL_ROW_W = 5;
  localparam int unsigned CAL_CORE_FIRST = 4;
  localparam int unsigned CAL_CORE_LAST = 19;
  localparam int unsigned CAL_CORE_SIZE = 16;
  localparam int unsigned CAL_PATCH = 4;  // towers per lane side
  localparam int unsigned CAL_PATCHES = 6;  // lanes per grid side
  localparam int unsigned CAL_LANES = CAL_PATCHES * CAL_PATCHES;
  localparam int unsigned CAL_LANE_TOWERS = CAL_PATCH * CAL_PATCH;
  localparam int unsigned CAL_ENERGY_W = 8;
  localparam int unsigned CAL_TOWER_W = 2 * CAL_ENERGY_W;
  localparam int unsigned CAL_TSUM_W = CAL_ENERGY_W + 1;
  localparam int unsigned CAL_LANE_BITS = CAL_LANE_TOWERS * CAL_TOWER_W;  // 256
  localparam int unsigned CAL_LANE_WORD_W = CAL_LANE_BITS + 2;  // 258
  localparam int unsigned CAL_FIFO_DEPTH = 8;
  localparam int unsigned CAL_START_WAIT = 5;  // last marker taken to first pop
  localparam logic [CAL_ENERGY_W-1:0] CAL_ENERGY_SAT = '1;

  // ==========================================================================
  // Schedule
  // ==========================================================================
  localparam int unsigned CAL_PHASES = 8;
  localparam int unsigned CAL_PHASE_W = 3;
  localparam int unsigned CAL_WINDOW_ROWS = 10;
  localparam int unsigned CAL_ROWS_PER_PHASE = 2;
  localparam int unsigned CAL_COLSUM_W = 13;  // 16 towers of 9 bits

  // ==========================================================================
  // e/gamma finder
  // ==========================================================================
  localparam int unsigned CAL_EG_ANCHORS = CAL_ROWS_PER_PHASE * CAL_CORE_SIZE;  // 32
  localparam int unsigned CAL_EG_ET_W = 10;
  localparam int unsigned CAL_EG_ISO_W = 12;
  localparam int unsigned CAL_EG_HOE_W = 5;
  localparam int unsigned CAL_EG_POS_W = 4;
  localparam logic [CAL_EG_ET_W-1:0] CAL_EG_ET_SAT = '1;  // 1023

  // ==========================================================================
  // Jet finder
  // ==========================================================================
  localparam int unsigned CAL_BLOCKS = 12;  // tower blocks per grid side
  localparam int unsigned CAL_BLOCK_W = 11;
  localparam int unsigned CAL_JET_ET_W = 15;
  localparam int unsigned CAL_JETS_PER_PHASE = 8;
  localparam int unsigned CAL_JET_FIRST = 2;  // block index of jet position 0
  localparam int unsigned CAL_JET_POS_W = 3;
  localparam logic [CAL_JET_ET_W-1:0] CAL_JET_ET_SAT = '1;  // 32767

  // ==========================================================================
  // Sorting and sums
  // ==========================================================================
  localparam int unsigned CAL_TOP = 4;
  localparam int unsigned CAL_COUNT_W = 8;
  localparam int unsigned CAL_COEF_W = 11;  // signed, +1 is 512
  localparam int unsigned CAL_COEF_SHIFT = 9;
  localparam int unsigned CAL_SUM_W = 16;
  localparam int unsigned CAL_HT_THR_W = CAL_JET_ET_W;

  // ==========================================================================
  // Frame
  // ==========================================================================
  localparam int unsigned CAL_BEATS = 6;
  localparam int unsigned CAL_BEAT_W = 64;
  localparam int unsigned CAL_BEAT_IDX_W = 3;
  localparam int unsigned CAL_FRAME_W = CAL_BEATS * CAL_BEAT_W;
  localparam int unsigned CAL_QUEUE_DEPTH = 64;
  localparam int unsigned CAL_SLOT_W = 32;  // one cluster or jet in a beat
  localparam int unsigned CAL_NUM_FLAGS = 8;

  // ==========================================================================
  // Registers and spy
  // ==========================================================================
  localparam int unsigned CAL_APB_ADDR_W = 16;
  localparam int unsigned CAL_APB_DATA_W = 32;
  localparam int unsigned CAL_APB_STRB_W = CAL_APB_DATA_W / 8;
  localparam int unsigned CAL_IN_SPY_ROWS = 16;
  localparam int unsigned CAL_IN_ROW_W = 4;
  localparam int unsigned CAL_LANE_IDX_W = 6;
  localparam int unsigned CAL_SPY_BUF_WORDS = 12;
  localparam int unsigned CAL_SPY_ADDR_W = 5;  // word index in the spy window
  localparam int unsigned CAL_MASK_WORDS = CAL_TOWERS / CAL_APB_DATA_W;  // 18
  localparam int unsigned CAL_CNT_W = 32;

  // ==========================================================================
  // Enums
  // ==========================================================================
  typedef enum logic [1:0] {
    CAL_OP_NORMAL = 2'd0,
    CAL_OP_SPY    = 2'd1,
    CAL_OP_INJECT = 2'd2
  } cal_opmode_e;

  // frame flag bit positions
  typedef enum logic [2:0] {
    CAL_FLAG_SYNC      = 3'd0,
    CAL_FLAG_SATURATED = 3'd1,
    CAL_FLAG_EG_LOST   = 3'd2,
    CAL_FLAG_JET_LOST  = 3'd3,
    CAL_FLAG_SUM_OVF   = 3'd4,
    CAL_FLAG_INJECTED  = 3'd5,
    CAL_FLAG_LANE_OFF  = 3'd6,
    CAL_FLAG_RESYNC    = 3'd7
  } cal_flag_e;

  // ==========================================================================
  // Port words
  // ==========================================================================
  typedef struct packed {
    logic [CAL_ENERGY_W-1:0] hcal;
    logic [CAL_ENERGY_W-1:0] ecal;
  } cal_tower_t;

  typedef struct packed {
    logic                             flag1;   // set on the restart identifier
    logic                             flag0;   // identifier bit 0
    cal_tower_t [CAL_LANE_TOWERS-1:0] towers;  // tower (a, b) at 4a + b
  } cal_lane_word_t;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  typedef struct packed {
    logic [CAL_CORE_SIZE-1:0][CAL_COEF_W-1:0] sin;         // core column j - 4
    logic [CAL_CORE_SIZE-1:0][CAL_COEF_W-1:0] cos;
    logic [CAL_HT_THR_W-1:0]                  ht_thr;
    logic [CAL_BLOCK_W-1:0]                   jet_seed;
    logic [CAL_EG_ISO_W-1:0]                  eg_iso;
    logic [CAL_EG_HOE_W-1:0]                  eg_hoe;
    logic [CAL_EG_ET_W-1:0]                   eg_seed;
    logic [CAL_ID_W-1:0]                      restart_id;
    logic [CAL_LAT_W-1:0]                     latency;
    cal_opmode_e                              opmode;
  } cal_cfg_t;

  // register file access to the spy window, held until ready
  typedef struct packed {
    logic                      valid;
    logic                      write;
    logic [CAL_SPY_ADDR_W-1:0] addr;   // 0-11 row buffer words, 16 command
    logic [CAL_APB_DATA_W-1:0] data;
  } cal_spy_req_t;

  typedef struct packed {
    logic                      ready;
    logic                      err;
    logic [CAL_APB_DATA_W-1:0] data;
  } cal_spy_resp_t;

  // ==========================================================================
  // Datapath records
  // ==========================================================================

  // aligned crossing, broadcast in its pop cycle
  typedef struct packed {
    logic [CAL_TS_W-1:0] release_ts;  // stamp of the first beat
    logic [CAL_ID_W-1:0] id;
    logic                bank;
    logic                record;      // spy recording requested by the bank
    logic                sync;
    logic                resync;
    logic                injected;
    logic                lane_off;
  } cal_xing_t;

  // one phase of a crossing on its way through the finders
  typedef struct packed {
    logic                   valid;
    logic [CAL_PHASE_W-1:0] phase;
    logic                   bank;
  } cal_step_t;

  // grid tower with its sum and saturation, formed once at the load
  typedef struct packed {
    logic                  sat;    // ECAL or HCAL at 255
    logic [CAL_TSUM_W-1:0] tsum;
    cal_tower_t            tower;
  } cal_cell_t;

  // the ten rows presented in one phase
  typedef cal_cell_t [CAL_WINDOW_ROWS-1:0][CAL_COLS-1:0] cal_window_t;

  typedef struct packed {
    logic                    valid;    // candidate
    logic                    sat_any;  // one of its towers is saturated
    logic                    iso;
    logic [CAL_EG_POS_W-1:0] eta;      // i - 4
    logic [CAL_EG_POS_W-1:0] phi;      // j - 4
    logic [CAL_EG_ET_W-1:0]  et;       // compare value, 1023 when saturated
  } cal_eg_t;

  typedef struct packed {
    logic                     valid;  // candidate
    logic                     sat;
    logic [CAL_JET_POS_W-1:0] eta;    // a - 2
    logic [CAL_JET_POS_W-1:0] phi;    // b - 2
    logic [CAL_JET_ET_W-1:0]  et;     // jet sum, 32767 when saturated
  } cal_jet_t;

  typedef struct packed {
    logic                        ovf;
    logic signed [CAL_SUM_W-1:0] ey;
    logic signed [CAL_SUM_W-1:0] ex;
    logic [CAL_SUM_W-1:0]        ht;
    logic [CAL_SUM_W-1:0]        et;
  } cal_sums_t;

  // one frame, beat k in bits 64k + 63:64k
  typedef logic [CAL_BEATS-1:0][CAL_BEAT_W-1:0] cal_frame_t;

  // frame that has sent its last beat
  typedef struct packed {
    logic [CAL_NUM_FLAGS-1:0] flags;  // indexed by cal_flag_e
    logic                     bank;
  } cal_done_t;

  // ==========================================================================
  // Status to the register file
  // ==========================================================================
  typedef struct packed {
    logic [CAL_LANES-1:0] lane_not_ready;  // empty, or no marker while hunting
    logic [CAL_LANES-1:0] lane_err;        // lanes in error at the last error pop
    logic [CAL_ID_W-1:0]  last_id;
    logic                 idle;            // registered idle state, a cycle behind ENABLE
    logic                 injecting;
    logic                 hunting;
    logic                 reading;
  } cal_align_status_t;

  // one-cycle events of the alignment unit
  typedef struct packed {
    logic recovery;  // error pop that starts hunting
    logic discard;   // pop dropped by the release rule
    logic commit;    // pop tagged with the standby bank
  } cal_align_event_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
