// ============================================================================
// vmt_pkg.sv
// Shared widths, enums and packed structs
// ============================================================================

// Every unit imports the whole package and uses only part of it.
/* verilator lint_off UNUSEDPARAM */
package vmt_pkg;

  // ==========================================================================
  // Clocking and crossings
  // ==========================================================================
  localparam int unsigned CYCLES_PER_XING = 10;
  localparam int unsigned ID_W = 7;
  localparam int unsigned NUM_IDS = 1 << ID_W;
  localparam int unsigned TS_W = 12;  // free-running cycle stamp
  localparam int unsigned LAT_W = 9;
  localparam int unsigned LAT_MIN = 64;
  localparam int unsigned LAT_MAX = 511;
  localparam int unsigned DEADLINE_D = 4;  // deadline is t + L - DEADLINE_D

  // ==========================================================================
  // Detector geometry
  // ==========================================================================
  localparam int unsigned NUM_SECTORS = 224;  // per station, one half
  localparam int unsigned NUM_SECTIONS = 14;
  localparam int unsigned SECTORS_PER_SECTION = 16;
  localparam int unsigned SECTOR_W = 8;  // sector index within the half
  localparam int unsigned SECTION_W = 4;
  localparam int unsigned ADDR_W = 9;  // {half, sector}
  localparam logic [SECTOR_W-1:0] NO_SECTOR = '1;
  localparam int unsigned REGION_W = 2;
  localparam int unsigned ORIGIN_W = 10;  // finest-pad units
  localparam int unsigned POS_W = 12;  // half finest-pad units
  localparam int unsigned PADS_SMALL = 16;  // M3, M4, M5 sector
  localparam int unsigned PADS_LARGE = 32;  // M1, M2 sector

  // ==========================================================================
  // Section lanes and alignment
  // ==========================================================================
  localparam int unsigned NUM_LANES = 56;
  localparam int unsigned LANES_PER_STATION = 14;
  localparam int unsigned LANE_HITS_W = 16;
  localparam int unsigned LANE_WORD_W = 18;  // {flag1, flag0, hits}
  localparam int unsigned HITS_W = NUM_LANES * LANE_HITS_W;  // 896
  localparam int unsigned LANE_FIFO_DEPTH = 16;
  localparam int unsigned START_WAIT = 5;  // last marker taken to first pop
  localparam int unsigned RESTART_WINDOW = 52;

  // ==========================================================================
  // Identification
  // ==========================================================================
  localparam int unsigned NUM_EVAL = 28;
  localparam int unsigned NUM_PHASES = 8;
  localparam int unsigned MAX_CAND = 12;
  localparam int unsigned CAND_N_W = 4;  // 0 to 12 issued
  localparam int unsigned CAND_COUNT_W = 8;  // 0 to 224 found
  localparam int unsigned WIN_SECTIONS = 4;
  localparam int unsigned WIN_W = WIN_SECTIONS * SECTORS_PER_SECTION;  // 64
  localparam int unsigned WIN_IDX_W = 6;
  localparam int unsigned NUM_M2_NBR = 4;

  // ==========================================================================
  // Dispatch, requests and replies
  // ==========================================================================
  localparam int unsigned NUM_REQ_LANES = 8;  // 0-3 M1, 4 M2, 5 M3, 6 M4, 7 M5
  localparam int unsigned REQ_W = 16;
  localparam int unsigned REPLY_W = 32;
  localparam int unsigned REQ_FIFO_DEPTH = 16;
  localparam int unsigned DISP_QUEUE_DEPTH = 16;
  localparam int unsigned NUM_M1_WIN = 4;
  localparam int unsigned M1_LANE_W = 2;
  localparam int unsigned M1_WIN_ENTRIES = 768;  // {side, seed}
  localparam int unsigned M1_WIN_ADDR_W = 10;
  localparam int unsigned LANE_M2 = 4;
  localparam int unsigned LANE_M3 = 5;
  localparam int unsigned LANE_M4 = 6;
  localparam int unsigned LANE_M5 = 7;

  // ==========================================================================
  // Gathering and tracking
  // ==========================================================================
  localparam int unsigned NUM_SLOTS = 24;
  localparam int unsigned NUM_ENGINES = 8;
  localparam int unsigned NUM_SECT_CAND = 8;  // M1 x4, M2, M3, M4, M5
  localparam int unsigned PT_W = 8;
  localparam int unsigned PT_IDX_W = 12;
  localparam int unsigned PT_DEPTH = 1 << PT_IDX_W;
  localparam int unsigned PT_COPIES = 4;
  localparam int unsigned TRACKS_W = 5;  // 0 to 16 tracks per candidate
  localparam int unsigned FOI_X_W = 5;  // half-pads
  localparam int unsigned FOI_Y_W = 3;  // half-pads
  localparam int unsigned NUM_FOI = 4;  // M1, M2, M4, M5
  localparam int unsigned TRACK_BUDGET = 40;

  // ==========================================================================
  // Registers
  // ==========================================================================
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;
  localparam int unsigned TBL_INDEX_W = 10;
  localparam int unsigned TBL_WORD_W = 2;
  localparam int unsigned SPY_ADDR_W = 6;
  localparam int unsigned SPY_RESULTS_W = 4;
  localparam int unsigned SPY_RESERVED_W = 12;

  // neighbour entry words
  localparam int unsigned NBR_WORDS = 4;
  localparam logic [TBL_WORD_W-1:0] NBR_WORD_SECTIONS = 2'd0;
  localparam logic [TBL_WORD_W-1:0] NBR_WORD_MASK_LOW = 2'd1;
  localparam logic [TBL_WORD_W-1:0] NBR_WORD_MASK_HIGH = 2'd2;
  localparam logic [TBL_WORD_W-1:0] NBR_WORD_M2 = 2'd3;
  localparam int unsigned CAP_W = 4;
  localparam int unsigned NUM_FLAGS = 8;

  // ==========================================================================
  // Enums
  // ==========================================================================
  typedef enum logic [1:0] {
    SIDE_CENTRAL = 2'd0,
    SIDE_LEFT    = 2'd1,
    SIDE_RIGHT   = 2'd2
  } m2_side_e;

  typedef enum logic {
    COINC_FOUR  = 1'b0,
    COINC_THREE = 1'b1
  } coinc_e;

  typedef enum logic [1:0] {
    OP_NORMAL = 2'd0,
    OP_SPY    = 2'd1,
    OP_INJECT = 2'd2
  } opmode_e;

  // field-of-interest station index
  typedef enum logic [1:0] {
    FOI_M1 = 2'd0,
    FOI_M2 = 2'd1,
    FOI_M4 = 2'd2,
    FOI_M5 = 2'd3
  } foi_station_e;

  // decision word error flag bit positions
  typedef enum logic [2:0] {
    FLAG_SYNC     = 3'd0,
    FLAG_OVERFLOW = 3'd1,
    FLAG_BUSY     = 3'd2,
    FLAG_TIMEOUT  = 3'd3,
    FLAG_MISSING  = 3'd4,
    FLAG_MISMATCH = 3'd5,
    FLAG_LATE     = 3'd6,
    FLAG_RESYNC   = 3'd7
  } flag_e;

  // static table select for register writes
  typedef enum logic [1:0] {
    TBL_NBR   = 2'd0,
    TBL_GEO   = 2'd1,
    TBL_M1WIN = 2'd2
  } table_e;

  // ==========================================================================
  // Port words
  // ==========================================================================
  typedef struct packed {
    logic                   flag1;  // set on the restart identifier
    logic                   flag0;  // identifier bit 0
    logic [LANE_HITS_W-1:0] hits;
  } lane_word_t;

  typedef struct packed {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] sector;
  } req_word_t;

  typedef struct packed {
    logic [ID_W-1:0]       id;
    logic [ADDR_W-1:0]     sector;
    logic [PADS_SMALL-1:0] pads;
  } reply_word_t;

  typedef struct packed {
    logic [NUM_FLAGS-1:0] flags;     // indexed by flag_e
    logic                 decision;
    logic [PT_W-1:0]      pt2;
    logic [PT_W-1:0]      pt1;
    logic [ID_W-1:0]      id;
  } dec_word_t;

  typedef struct packed {
    logic [1:0]          reserved;
    logic                busy;
    logic                overflow;
    logic                sync;
    logic [CAND_N_W-1:0] n;
    logic [ID_W-1:0]     id;
  } count_word_t;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  typedef struct packed {
    opmode_e                         opmode;
    coinc_e                          coinc;
    logic [ID_W-1:0]                 restart_id;
    logic [LAT_W-1:0]                latency;
    logic [CAP_W-1:0]                cap;
    logic [PT_W-1:0]                 threshold;
    logic [NUM_FOI-1:0][FOI_Y_W-1:0] foi_y;       // indexed by foi_station_e
    logic [NUM_FOI-1:0][FOI_X_W-1:0] foi_x;       // indexed by foi_station_e
  } cfg_bank_t;

  typedef struct packed {
    logic [REGION_W-1:0] region;  // pad scale 1, 2, 4, 8
    logic [ORIGIN_W-1:0] oy;
    logic [ORIGIN_W-1:0] ox;
  } geo_t;

  typedef struct packed {
    logic                 valid;
    logic                 right;  // 0 left, 1 right
    logic [WIN_IDX_W-1:0] idx;
  } m2_nbr_t;

  typedef struct packed {
    m2_nbr_t [NUM_M2_NBR-1:0]               m2;
    logic [WIN_W-1:0]                       mask;     // M4 and M5 neighbours
    logic [WIN_SECTIONS-1:0][SECTION_W-1:0] section;
  } nbr_cfg_t;

  typedef struct packed {
    logic [NUM_M1_WIN-1:0][SECTOR_W-1:0] sector;  // NO_SECTOR when unused
  } m1_win_t;

  // static table write from the register file
  typedef struct packed {
    logic                   valid;
    table_e                 table_sel;
    logic [TBL_INDEX_W-1:0] index;      // entry
    logic [TBL_WORD_W-1:0]  word;       // word within a neighbour entry
    logic [APB_DATA_W-1:0]  data;
  } tbl_wr_t;

  // pT table write of four entries to the standby bank
  typedef struct packed {
    logic                  valid;
    logic                  bank;
    logic [PT_IDX_W-3:0]   addr;   // word address, entries 4a to 4a+3
    logic [APB_DATA_W-1:0] data;   // entry 4a in bits 7:0
  } pt_wr_t;

  // register file access to the spy window, held until ready
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [SPY_ADDR_W-1:0] addr;   // 0-31 row buffer words, 32 command
    logic [APB_DATA_W-1:0] data;
  } spy_req_t;

  typedef struct packed {
    logic                  ready;
    logic                  err;
    logic [APB_DATA_W-1:0] data;
  } spy_resp_t;

  // ==========================================================================
  // Datapath records
  // ==========================================================================

  // aligned crossing, broadcast for one cycle after its pop
  typedef struct packed {
    logic [TS_W-1:0] ts;        // pop cycle t
    logic [ID_W-1:0] id;
    logic            bank;
    logic            lut_bank;
    logic            sync_err;
    logic            resync;
  } xing_t;

  typedef struct packed {
    m2_side_e            side;
    logic [SECTOR_W-1:0] m5;
    logic [SECTOR_W-1:0] m4;
    logic [SECTOR_W-1:0] m2;
    logic [SECTOR_W-1:0] seed;  // M3 sector
  } cand_t;

  // identification result of one crossing
  typedef struct packed {
    cand_t [MAX_CAND-1:0]    cand;      // sector order, entry 0 first
    logic [CAND_N_W-1:0]     n;         // entries valid and to be issued
    logic [CAND_COUNT_W-1:0] count;     // all candidates found
    logic                    overflow;
    logic                    sync_err;
    logic                    bank;
    logic                    lut_bank;
    logic [TS_W-1:0]         ts;
    logic [ID_W-1:0]         id;
  } cand_list_t;

  // sector order within a candidate: M1 windows 0-3, then M2, M3, M4, M5
  typedef struct packed {
    geo_t [NUM_SECT_CAND-1:0]               geo;
    logic [NUM_M1_WIN-1:0][M1_LANE_W-1:0]   m1_lane;   // lane carrying M1 sector j
    logic [NUM_M1_WIN-1:0]                  m1_valid;
    logic [NUM_SECT_CAND-1:0][SECTOR_W-1:0] sector;
    logic                                   bank;
    logic                                   lut_bank;
    logic [ID_W-1:0]                        id;
  } slot_cand_t;

  // complete candidate from the gatherer to an engine
  typedef struct packed {
    logic [NUM_M1_WIN-1:0][PADS_LARGE-1:0] m1_pads;
    logic [PADS_SMALL-1:0]                 m5_pads;
    logic [PADS_SMALL-1:0]                 m4_pads;
    logic [PADS_SMALL-1:0]                 m3_pads;
    logic [PADS_LARGE-1:0]                 m2_pads;
    logic [NUM_M1_WIN-1:0]                 m1_valid;
    geo_t [NUM_SECT_CAND-1:0]              geo;
    logic                                  bank;
    logic                                  lut_bank;
    logic [ID_W-1:0]                       id;
  } eng_cand_t;

  // one tracked candidate
  typedef struct packed {
    logic [TRACKS_W-1:0] tracks;
    logic [PT_W-1:0]     pt2;
    logic [PT_W-1:0]     pt1;
    logic [ID_W-1:0]     id;
  } result_t;

  // ==========================================================================
  // Status to the register file
  // ==========================================================================
  // one output spy row and the decision word it records
  typedef struct packed {
    logic [SPY_RESERVED_W-1:0] reserved;
    logic [SPY_RESULTS_W-1:0] results;  // results received
    count_word_t count;
    dec_word_t word;
  } out_row_t;

  typedef struct packed {
    logic [NUM_LANES-1:0] lane_not_ready;  // empty, or no marker while hunting
    logic [NUM_LANES-1:0] lane_err;        // lanes in error at the last error read
    logic [ID_W-1:0]      last_id;
    logic                 hunting;
    logic                 reading;
  } align_status_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
