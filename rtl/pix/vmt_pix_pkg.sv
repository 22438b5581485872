// ============================================================================
// vmt_pix_pkg.sv
// Widths, words and records of the pixel readout
// ============================================================================

/* verilator lint_off UNUSEDPARAM */
package vmt_pix_pkg;

  // ==========================================================================
  // Matrix
  // ==========================================================================
  // Pixel (row, col) is pix_hit bit PIX_COLS * row + col. Both sides are
  // multiples of eight and at most 64, the reach of the record's fields.
  localparam int unsigned PIX_COLS = 64;
  localparam int unsigned PIX_ROWS = 64;
  localparam int unsigned PIX_PIXELS = PIX_COLS * PIX_ROWS;

  localparam int unsigned PIX_REGION_SIDE = 2;  // pixels
  localparam int unsigned PIX_REGION_PIXELS = PIX_REGION_SIDE * PIX_REGION_SIDE;
  localparam int unsigned PIX_REGION_COLS = PIX_COLS / PIX_REGION_SIDE;
  localparam int unsigned PIX_REGION_ROWS = PIX_ROWS / PIX_REGION_SIDE;
  localparam int unsigned PIX_REGIONS = PIX_REGION_COLS * PIX_REGION_ROWS;

  localparam int unsigned PIX_CORE_SIDE = 4;  // regions
  localparam int unsigned PIX_CORE_REGIONS = PIX_CORE_SIDE * PIX_CORE_SIDE;
  localparam int unsigned PIX_CORE_PIXEL_SIDE = PIX_CORE_SIDE * PIX_REGION_SIDE;  // 8
  localparam int unsigned PIX_CORE_INDEX_W = $clog2(PIX_CORE_REGIONS);
  localparam int unsigned PIX_COLUMNS = PIX_COLS / PIX_CORE_PIXEL_SIDE;  // readers
  localparam int unsigned PIX_CORE_ROWS = PIX_ROWS / PIX_CORE_PIXEL_SIDE;  // cores a reader
  localparam int unsigned PIX_COLUMN_IDX_W = (PIX_COLUMNS > 1) ? $clog2(PIX_COLUMNS) : 1;
  localparam int unsigned PIX_CORE_ROW_W = (PIX_CORE_ROWS > 1) ? $clog2(PIX_CORE_ROWS) : 1;
  localparam int unsigned PIX_COORD_W = 5;  // region column or row in a record

  // ==========================================================================
  // Crossing timing
  // ==========================================================================
  localparam int unsigned PIX_XING_CYCLES = 10;
  localparam int unsigned PIX_GAP_W = 4;  // cycles since the applied strobe
  localparam int unsigned PIX_TICK_W = 9;
  localparam int unsigned PIX_RING_DEPTH = 1 << PIX_TICK_W;
  localparam int unsigned PIX_BCID_W = 12;
  localparam int unsigned PIX_L1ID_W = 16;
  localparam int unsigned PIX_LAT_W = 9;
  localparam int unsigned PIX_LAT_MIN = 16;
  localparam int unsigned PIX_LAT_MAX = 511;
  localparam int unsigned PIX_LAT_RESET = 100;

  // ==========================================================================
  // Region
  // ==========================================================================
  localparam int unsigned PIX_SLOTS = 8;
  localparam int unsigned PIX_SLOT_IDX_W = $clog2(PIX_SLOTS);
  localparam int unsigned PIX_TOT_W = 4;
  localparam int unsigned PIX_TOT_MAX = 15;
  localparam int unsigned PIX_INJ_WIDTH_W = 4;  // 1 to 15 crossings

  typedef enum logic [1:0] {
    PIX_SLOT_FREE      = 2'd0,
    PIX_SLOT_WAITING   = 2'd1,
    PIX_SLOT_TRIGGERED = 2'd2
  } pix_slot_state_e;

  // ==========================================================================
  // Tags and counts
  // ==========================================================================
  localparam int unsigned PIX_TAG_W = 5;
  localparam int unsigned PIX_TAGS = 1 << PIX_TAG_W;
  localparam int unsigned PIX_TAG_PTR_W = PIX_TAG_W + 1;
  localparam int unsigned PIX_CORE_COUNT_W = $clog2(PIX_CORE_REGIONS + 1);  // 5
  localparam int unsigned PIX_COLUMN_COUNT_W = $clog2(PIX_CORE_ROWS * PIX_CORE_REGIONS + 1);  // 8
  localparam int unsigned PIX_EVENT_COUNT_W = 11;  // up to 1,024 records
  localparam int unsigned PIX_LOST_COUNT_W = $clog2(PIX_REGIONS + 1);  // 11

  // ==========================================================================
  // Column FIFO and output
  // ==========================================================================
  localparam int unsigned PIX_FIFO_DEPTH = 16;
  localparam int unsigned PIX_FIFO_LEVEL_W = $clog2(PIX_FIFO_DEPTH + 1);
  localparam int unsigned PIX_OUT_W = 64;
  localparam int unsigned PIX_NUM_FLAGS = 4;

  typedef enum logic [1:0] {
    PIX_WORD_NONE    = 2'b00,
    PIX_WORD_HEADER  = 2'b01,
    PIX_WORD_HITS    = 2'b10,
    PIX_WORD_TRAILER = 2'b11
  } pix_word_e;

  // event flag bit positions
  typedef enum logic [1:0] {
    PIX_FLAG_HIT_LOST   = 2'd0,
    PIX_FLAG_TRIG_LOST  = 2'd1,
    PIX_FLAG_INJECTED   = 2'd2,
    PIX_FLAG_STROBE_ERR = 2'd3
  } pix_flag_e;

  // ==========================================================================
  // Registers
  // ==========================================================================
  localparam int unsigned PIX_APB_ADDR_W = 16;
  localparam int unsigned PIX_APB_DATA_W = 32;
  localparam int unsigned PIX_APB_STRB_W = PIX_APB_DATA_W / 8;
  localparam int unsigned PIX_CNT_W = 32;
  localparam int unsigned PIX_MASK_WORDS = PIX_PIXELS / PIX_APB_DATA_W;  // 128
  localparam int unsigned PIX_MASK_WORD_W = $clog2(PIX_MASK_WORDS);
  localparam logic [31:0] PIX_ID_VALUE = 32'h5058_0100;

  localparam logic [PIX_APB_ADDR_W-1:0] PIX_REG_ID = 16'h0000;
  localparam logic [PIX_APB_ADDR_W-1:0] PIX_REG_CTRL = 16'h0004;
  localparam logic [PIX_APB_ADDR_W-1:0] PIX_REG_LATENCY = 16'h0008;
  localparam logic [PIX_APB_ADDR_W-1:0] PIX_REG_STATUS = 16'h000C;
  localparam logic [PIX_APB_ADDR_W-1:0] PIX_REG_FIFO_LEVEL0 = 16'h0010;
  localparam logic [PIX_APB_ADDR_W-1:0] PIX_REG_FIFO_LEVEL1 = 16'h0014;
  localparam logic [PIX_APB_ADDR_W-1:0] PIX_REG_ERR = 16'h0018;
  localparam logic [PIX_APB_ADDR_W-1:0] PIX_REG_IRQ_EN = 16'h001C;
  localparam logic [PIX_APB_ADDR_W-1:0] PIX_REG_INJ_CTRL = 16'h0020;
  localparam logic [PIX_APB_ADDR_W-1:0] PIX_REG_INJ_CMD = 16'h0024;
  localparam logic [PIX_APB_ADDR_W-1:0] PIX_REG_MASK_ADDR = 16'h0028;
  localparam logic [PIX_APB_ADDR_W-1:0] PIX_REG_MASK_DATA = 16'h002C;
  localparam logic [PIX_APB_ADDR_W-1:0] PIX_REG_CNT_TRIG = 16'h0030;
  localparam logic [PIX_APB_ADDR_W-1:0] PIX_REG_CNT_REFUSED = 16'h0034;
  localparam logic [PIX_APB_ADDR_W-1:0] PIX_REG_CNT_EVENTS = 16'h0038;
  localparam logic [PIX_APB_ADDR_W-1:0] PIX_REG_CNT_HIT_LOST = 16'h003C;

  // CTRL and error bits
  localparam int unsigned PIX_CTRL_ENABLE = 0;
  localparam int unsigned PIX_CTRL_TRIG_EN = 1;
  localparam int unsigned PIX_ERR_STROBE = 0;
  localparam int unsigned PIX_ERR_TRIG_REFUSED = 1;
  localparam int unsigned PIX_ERR_HIT_LOST = 2;
  localparam int unsigned PIX_NUM_ERRS = 3;

  typedef enum logic {
    PIX_MASK_ENABLE = 1'b0,
    PIX_MASK_INJECT = 1'b1
  } pix_mask_e;

  // ==========================================================================
  // Output words
  // ==========================================================================
  // Pixel p of a region is 2 * (row % 2) + (col % 2) of its pixel
  // coordinates; tot[p] is 0 where hit_map[p] is clear.
  typedef struct packed {
    logic [PIX_COORD_W-1:0]                      col;      // region column
    logic [PIX_COORD_W-1:0]                      row;      // region row
    logic [PIX_REGION_PIXELS-1:0]                hit_map;
    logic [PIX_REGION_PIXELS-1:0][PIX_TOT_W-1:0] tot;
  } pix_record_t;  // 30 bits

  typedef struct packed {
    logic        valid;
    pix_record_t record;
  } pix_half_t;  // 31 bits

  typedef struct packed {
    pix_word_e kind;
    pix_half_t first;
    pix_half_t second;
  } pix_hits_word_t;

  typedef struct packed {
    pix_word_e                    kind;
    logic [PIX_TAG_W-1:0]         tag;
    logic [PIX_L1ID_W-1:0]        l1id;
    logic [PIX_BCID_W-1:0]        bcid;
    logic [PIX_EVENT_COUNT_W-1:0] count;
    logic [13:0]                  zero;
    logic [PIX_NUM_FLAGS-1:0]     flags;
  } pix_header_t;

  typedef struct packed {
    pix_word_e                    kind;
    logic [PIX_TAG_W-1:0]         tag;
    logic [7:0]                   l1id_low;
    logic [PIX_EVENT_COUNT_W-1:0] count;
    logic [33:0]                  zero;
    logic [PIX_NUM_FLAGS-1:0]     flags;
  } pix_trailer_t;

  // ==========================================================================
  // Configuration, as applied with a sampled strobe
  // ==========================================================================
  typedef struct packed {
    logic                       enable;     // CTRL.ENABLE
    logic                       trig_en;    // CTRL.TRIG_EN
    logic [PIX_LAT_W-1:0]       latency;
    logic [PIX_INJ_WIDTH_W-1:0] inj_width;
    logic                       inj_trig;
    logic                       inj_start;  // INJ_CMD written, held until taken
  } pix_config_t;

  // ==========================================================================
  // Broadcast to the regions, one entry a cycle
  // ==========================================================================
  typedef struct packed {
    logic                  strobe;  // applied strobe
    logic [PIX_TICK_W-1:0] tick;    // this crossing
    logic [PIX_TICK_W-1:0] expiry;  // tick - L
    logic                  accept;  // expiring slots are triggered
    logic [PIX_TAG_W-1:0]  tag;
    logic                  enable;  // samples are taken
    logic                  inject;  // injection pulse of this crossing
  } pix_strobe_t;

  // Mask word w bit i is the pixel of pix_hit bit 32 * w + i.
  typedef struct packed {
    logic                       write;
    logic                       read;
    pix_mask_e                  select;
    logic [PIX_MASK_WORD_W-1:0] word;
    logic [PIX_APB_DATA_W-1:0]  data;
  } pix_mask_cmd_t;

  typedef struct packed {
    pix_strobe_t   strobe;
    pix_mask_cmd_t mask;
  } pix_bcast_t;

  // a mask read, each level ORing its part of the word
  typedef struct packed {
    logic                      valid;
    logic [PIX_APB_DATA_W-1:0] data;
  } pix_mask_rd_t;

  // ==========================================================================
  // Count and OR trees back from the regions
  // ==========================================================================
  typedef struct packed {
    logic                        valid;      // result of an applied strobe
    logic                        accept;
    logic [PIX_CORE_COUNT_W-1:0] triggered;  // regions that triggered a slot
    logic [PIX_CORE_COUNT_W-1:0] lost;       // regions that lost hits
  } pix_core_count_t;

  typedef struct packed {
    logic                          valid;
    logic                          accept;
    logic [PIX_COLUMN_COUNT_W-1:0] triggered;
    logic [PIX_COLUMN_COUNT_W-1:0] lost;
  } pix_column_count_t;

  // ==========================================================================
  // Readout
  // ==========================================================================
  typedef struct packed {
    logic        valid;
    logic        last;    // last record of its tag in this core
    pix_record_t record;
  } pix_core_head_t;

  // ==========================================================================
  // Crossing ring and trigger requests
  // ==========================================================================
  typedef struct packed {
    logic [PIX_BCID_W-1:0] bcid;
    logic                  lost;
    logic                  injected;
    logic                  inj_trig;  // internal trigger L crossings later
  } pix_ring_t;

  typedef struct packed {
    logic      strobe;      // applied strobe
    logic      trigger;     // trig with TRIG_EN, or the injection trigger
    logic      ecr;
    logic      strobe_err;  // late, or an early strobe ignored before it
    pix_ring_t ring;        // triggered crossing, zero where not written
  } pix_bx_trig_t;

  typedef struct packed {
    logic                 accept;
    logic [PIX_TAG_W-1:0] tag;
  } pix_trig_grant_t;

  typedef struct packed {
    logic                                           valid;         // an open tag waits
    logic [PIX_TAG_W-1:0]                           tag;
    logic [PIX_L1ID_W-1:0]                          l1id;
    logic [PIX_BCID_W-1:0]                          bcid;
    logic [PIX_NUM_FLAGS-1:0]                       flags;
    logic [PIX_EVENT_COUNT_W-1:0]                   count;
    logic [PIX_COLUMNS-1:0][PIX_COLUMN_COUNT_W-1:0] column_count;
  } pix_event_t;

  // ==========================================================================
  // Status and counter events
  // ==========================================================================
  typedef struct packed {
    logic                        trig_received;
    logic                        trig_refused;
    logic                        event_sent;
    logic [PIX_LOST_COUNT_W-1:0] hits_lost;      // regions, at one strobe
    logic                        strobe_err;
  } pix_events_t;

  // ==========================================================================
  // Crossing timing unit
  // ==========================================================================
  // cycles from a sampled bx_strobe to its trigger request and to its entry
  // on the broadcast
  localparam int unsigned PIX_BX_REQ_STAGES = 3;
  localparam int unsigned PIX_BX_BCAST_STAGES = 5;

endpackage
/* verilator lint_on UNUSEDPARAM */
