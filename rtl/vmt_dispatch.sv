// ============================================================================
// vmt_dispatch.sv
// Candidate dispatcher, M1 windows and request lanes
// ============================================================================

module vmt_dispatch
  import vmt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ident_disp_valid,
    // The found count and the pop time are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input cand_list_t ident_disp_list,
    // Word select only addresses the neighbour table.
    input tbl_wr_t regs_disp_tbl_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic regs_disp_half,

    input logic [NUM_IDS-1:0] dec_disp_open,
    input logic               dec_disp_close_valid,
    input logic [   ID_W-1:0] dec_disp_close_id,
    input logic               dec_disp_abort_valid,
    input logic [   ID_W-1:0] dec_disp_abort_id,

    input  logic       [        NUM_SLOTS-1:0] gath_disp_free,
    output logic                               disp_gath_wr_valid,
    output logic       [$clog2(NUM_SLOTS)-1:0] disp_gath_wr_slot,
    output slot_cand_t                         disp_gath_wr_cand,

    output logic      [NUM_REQ_LANES-1:0] req_valid,
    input  logic      [NUM_REQ_LANES-1:0] req_ready,
    output req_word_t [NUM_REQ_LANES-1:0] req_data,

    output logic        disp_dec_count_valid,
    output count_word_t disp_dec_count,
    output logic        disp_regs_idle
);

  // ==========================================================================
  // Local types
  // ==========================================================================
  localparam int unsigned QUEUE_PTR_W = $clog2(DISP_QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = QUEUE_PTR_W + 1;
  localparam int unsigned SLOT_W = $clog2(NUM_SLOTS);
  localparam int unsigned FREE_COUNT_W = $clog2(NUM_SLOTS + 1);
  localparam int unsigned FIFO_COUNT_W = $clog2(REQ_FIFO_DEPTH) + 1;
  localparam int unsigned ROW_W = $bits(cand_t) * MAX_CAND;
  localparam int unsigned MAP_DEPTH = 1 << SECTOR_W;
  localparam int unsigned LANE_SEL_W = $clog2(NUM_M1_WIN);

  typedef struct packed {
    logic [ID_W-1:0]     id;
    logic [CAND_N_W-1:0] n;
    logic                bank;
    logic                lut_bank;
  } xing_head_t;

  typedef enum logic [1:0] {
    DISP_IDLE,
    DISP_RUN,
    DISP_DRAIN
  } disp_state_e;

  // ==========================================================================
  // Abort, registered
  // ==========================================================================
  logic            abort_valid_s1;
  logic [ID_W-1:0] abort_id_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_valid_s1 <= 1'b0;
      abort_id_s1    <= '0;
    end else begin
      abort_valid_s1 <= dec_disp_abort_valid;
      if (dec_disp_abort_valid) begin
        abort_id_s1 <= dec_disp_abort_id;
      end
    end
  end

  // ==========================================================================
  // List intake
  // ==========================================================================
  logic                               queue_full;
  logic                               list_direct;
  logic                               list_queue;
  count_word_t                        list_count;
  logic                               list_empty;

  logic        [   QUEUE_COUNT_W-1:0] queue_count_q;
  logic        [     QUEUE_PTR_W-1:0] queue_rd_ptr_q;
  logic        [     QUEUE_PTR_W-1:0] queue_wr_ptr_q;
  xing_head_t                         queue_head_q   [DISP_QUEUE_DEPTH];
  logic        [DISP_QUEUE_DEPTH-1:0] queue_dead_q;

  assign queue_full = (queue_count_q == QUEUE_COUNT_W'(DISP_QUEUE_DEPTH));
  assign list_empty = (ident_disp_list.n == '0) || ident_disp_list.overflow ||
                      ident_disp_list.sync_err;
  assign list_direct = ident_disp_valid && (list_empty || queue_full);
  assign list_queue = ident_disp_valid && !list_empty && !queue_full;

  always_comb begin
    list_count          = '0;
    list_count.id       = ident_disp_list.id;
    list_count.sync     = ident_disp_list.sync_err;
    list_count.overflow = ident_disp_list.overflow;
    list_count.busy     = !list_empty;
  end

  // ==========================================================================
  // Crossing queue
  // ==========================================================================
  // Headers sit in flops and the candidate rows in a RAM of one row per
  // crossing. The row is read when the crossing starts and stays on the RAM
  // output until it ends, because no other read is issued meanwhile.
  xing_head_t                 head;
  logic                       head_valid;
  logic                       head_drop;
  logic                       head_fits;
  logic                       xing_start;
  logic                       queue_pop;
  logic                       row_read;
  logic        [   ROW_W-1:0] row_rdata;
  cand_t       [MAX_CAND-1:0] row_cand;
  disp_state_e                disp_state_q;

  // The head is judged one cycle ahead, and the verdict holds while the head
  // stays. Free slots and FIFO room only grow while the dispatcher is idle,
  // so a fit found in the previous cycle still holds.
  logic                       head_check;
  logic                       head_fits_q;
  logic                       head_drop_q;

  assign head = queue_head_q[queue_rd_ptr_q];
  assign head_valid = (queue_count_q != '0);
  assign head_check = (disp_state_q == DISP_IDLE) && head_valid && !queue_pop;
  assign head_drop = (disp_state_q == DISP_IDLE) && head_valid && head_drop_q;
  assign row_read = (disp_state_q == DISP_IDLE) && head_valid && !head_drop_q && !list_queue;
  assign xing_start = row_read && head_fits_q;
  assign queue_pop = xing_start || head_drop;
  assign row_cand = row_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_fits_q <= 1'b0;
      head_drop_q <= 1'b0;
    end else begin
      head_fits_q <= head_check && head_fits;
      head_drop_q <= head_check && (queue_dead_q[queue_rd_ptr_q] || !dec_disp_open[head.id]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q  <= '0;
      queue_rd_ptr_q <= '0;
      queue_wr_ptr_q <= '0;
    end else begin
      if (queue_pop) begin
        queue_rd_ptr_q <= queue_rd_ptr_q + QUEUE_PTR_W'(1);
      end
      if (list_queue) begin
        queue_wr_ptr_q <= queue_wr_ptr_q + QUEUE_PTR_W'(1);
      end
      if (list_queue != queue_pop) begin
        queue_count_q <= list_queue ? queue_count_q + QUEUE_COUNT_W'(1) :
                                      queue_count_q - QUEUE_COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < DISP_QUEUE_DEPTH; entry++) begin
        queue_head_q[entry] <= '0;
      end
      queue_dead_q <= '0;
    end else begin
      for (int entry = 0; entry < DISP_QUEUE_DEPTH; entry++) begin
        if (list_queue && (queue_wr_ptr_q == QUEUE_PTR_W'(entry))) begin
          queue_head_q[entry].id       <= ident_disp_list.id;
          queue_head_q[entry].n        <= ident_disp_list.n;
          queue_head_q[entry].bank     <= ident_disp_list.bank;
          queue_head_q[entry].lut_bank <= ident_disp_list.lut_bank;
          queue_dead_q[entry]          <= 1'b0;
        end else if (abort_valid_s1 && (queue_head_q[entry].id == abort_id_s1)) begin
          queue_dead_q[entry] <= 1'b1;
        end
      end
    end
  end

  vmt_ram_sp #(
      .DEPTH(DISP_QUEUE_DEPTH),
      .WIDTH(ROW_W),
      .MACRO("64x256")
  ) u_row_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (list_queue || row_read),
      .we   (list_queue),
      .addr (list_queue ? queue_wr_ptr_q : queue_rd_ptr_q),
      .wdata(ident_disp_list.cand),
      .rdata(row_rdata)
  );

  // ==========================================================================
  // Start check
  // ==========================================================================
  logic [ FREE_COUNT_W-1:0] free_count;
  logic [NUM_REQ_LANES-1:0] lane_room;
  logic [ FIFO_COUNT_W-1:0] fifo_count [NUM_REQ_LANES];
  logic [NUM_REQ_LANES-1:0] lane_empty;

  always_comb begin
    free_count = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      free_count = free_count + FREE_COUNT_W'(gath_disp_free[slot]);
    end
  end

  for (genvar lane = 0; lane < NUM_REQ_LANES; lane++) begin : g_room
    assign lane_room[lane] = (FIFO_COUNT_W'(REQ_FIFO_DEPTH) - fifo_count[lane]) >=
                             FIFO_COUNT_W'(head.n);
  end

  assign head_fits = (free_count >= FREE_COUNT_W'(head.n)) && (&lane_room);

  // ==========================================================================
  // Crossing control
  // ==========================================================================
  xing_head_t                cur_q;
  logic       [CAND_N_W-1:0] cur_index_q;
  logic                      cur_closed;
  logic                      cur_issue;
  logic                      cur_last;
  logic                      cur_finish;
  logic                      fifo_release;
  logic                      wr_last_q;

  assign cur_closed = (disp_state_q != DISP_IDLE) && !dec_disp_open[cur_q.id];
  assign cur_issue = (disp_state_q == DISP_RUN) && !cur_closed;
  assign cur_last = (cur_index_q == cur_q.n - CAND_N_W'(1));
  assign cur_finish   = (disp_state_q == DISP_DRAIN) && !cur_closed && disp_gath_wr_valid &&
                        wr_last_q;
  assign fifo_release = cur_finish || cur_closed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_state_q <= DISP_IDLE;
      cur_q        <= '0;
      cur_index_q  <= '0;
    end else begin
      unique case (disp_state_q)
        DISP_IDLE: begin
          if (xing_start) begin
            disp_state_q <= DISP_RUN;
            cur_q        <= head;
            cur_index_q  <= '0;
          end
        end
        DISP_RUN: begin
          if (cur_closed) begin
            disp_state_q <= DISP_IDLE;
          end else begin
            cur_index_q <= cur_index_q + CAND_N_W'(1);
            if (cur_last) begin
              disp_state_q <= DISP_DRAIN;
            end
          end
        end
        DISP_DRAIN: begin
          if (cur_closed || cur_finish) begin
            disp_state_q <= DISP_IDLE;
          end
        end
        default: disp_state_q <= DISP_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Stage 0, candidate and M1 window read
  // ==========================================================================
  cand_t                       issue_cand;
  logic                        m1_tbl_write;
  logic    [M1_WIN_ADDR_W-1:0] m1_addr;
  m1_win_t                     m1_rdata;

  assign issue_cand = (cur_index_q < CAND_N_W'(MAX_CAND)) ? row_cand[cur_index_q] : '0;
  // The RAM spans the whole 10-bit index so that no read passes its end. Side 3
  // is never written or read.
  assign m1_tbl_write = regs_disp_tbl_wr.valid && (regs_disp_tbl_wr.table_sel == TBL_M1WIN) &&
                        (regs_disp_tbl_wr.index < TBL_INDEX_W'(M1_WIN_ENTRIES));
  assign m1_addr = m1_tbl_write ? regs_disp_tbl_wr.index : {issue_cand.side, issue_cand.seed};

  vmt_ram_sp #(
      .DEPTH(1 << M1_WIN_ADDR_W),
      .WIDTH($bits(m1_win_t)),
      .MACRO("256x32")
  ) u_m1_win_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (m1_tbl_write || cur_issue),
      .we   (m1_tbl_write),
      .addr (m1_addr),
      .wdata(regs_disp_tbl_wr.data),
      .rdata(m1_rdata)
  );

  logic  valid_s1;
  logic  last_s1;
  cand_t cand_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      last_s1  <= 1'b0;
      cand_s1  <= '0;
    end else begin
      valid_s1 <= cur_issue;
      if (cur_issue) begin
        last_s1 <= cur_last;
        cand_s1 <= issue_cand;
      end
    end
  end

  // ==========================================================================
  // Stage 1, M1 window register
  // ==========================================================================
  // The window is registered before the duplicate search, which would not fit
  // behind the macro read in one cycle. Side 3 has no window entry, so such a
  // candidate gets no M1 sector.
  logic                                 stage1_go;
  logic                                 valid_s2;
  logic                                 last_s2;
  // The side is folded into the window and not used after stage 1.
  /* verilator lint_off UNUSEDSIGNAL */
  cand_t                                cand_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [NUM_M1_WIN-1:0][SECTOR_W-1:0] m1_sector_s2;

  assign stage1_go = valid_s1 && !cur_closed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2     <= 1'b0;
      last_s2      <= 1'b0;
      cand_s2      <= '0;
      m1_sector_s2 <= '0;
    end else begin
      valid_s2 <= stage1_go;
      if (stage1_go) begin
        last_s2 <= last_s1;
        cand_s2 <= cand_s1;
        for (int pos = 0; pos < NUM_M1_WIN; pos++) begin
          m1_sector_s2[pos] <= m1_rdata.sector[pos];
        end
      end
    end
  end

  // ==========================================================================
  // Stage 2, duplicate drop and requests
  // ==========================================================================
  logic      [   NUM_M1_WIN-1:0]                 m1_valid_s2;
  logic      [   NUM_M1_WIN-1:0]                 m1_seen_s2;
  logic      [   NUM_M1_WIN-1:0]                 m1_new_s2;
  logic      [   NUM_M1_WIN-1:0][LANE_SEL_W-1:0] m1_lane_s2;
  logic                                          stage2_go;
  logic                                          map_clear;
  logic      [NUM_REQ_LANES-1:0]                 lane_push;
  req_word_t [NUM_REQ_LANES-1:0]                 lane_word;
  logic      [NUM_REQ_LANES-1:0]                 lane_push_s3;
  req_word_t [NUM_REQ_LANES-1:0]                 lane_word_s3;

  logic      [    MAP_DEPTH-1:0]                 m1_map_q;
  logic      [    MAP_DEPTH-1:0][LANE_SEL_W-1:0] m1_lane_map_q;
  logic      [    MAP_DEPTH-1:0]                 m2_map_q;
  logic      [    MAP_DEPTH-1:0]                 m3_map_q;
  logic      [    MAP_DEPTH-1:0]                 m4_map_q;
  logic      [    MAP_DEPTH-1:0]                 m5_map_q;

  assign stage2_go = valid_s2 && !cur_closed;
  assign map_clear = xing_start;

  always_comb begin
    for (int pos = 0; pos < NUM_M1_WIN; pos++) begin
      m1_valid_s2[pos] = (m1_sector_s2[pos] != NO_SECTOR);
      m1_seen_s2[pos]  = m1_map_q[m1_sector_s2[pos]];
    end
  end

  // A sector listed twice in one window is requested once, on the lane of
  // its first position.
  always_comb begin
    for (int pos = 0; pos < NUM_M1_WIN; pos++) begin
      m1_lane_s2[pos] = LANE_SEL_W'(pos);
      m1_new_s2[pos]  = m1_valid_s2[pos];
      for (int prior = pos - 1; prior >= 0; prior--) begin
        if (m1_valid_s2[prior] && (m1_sector_s2[prior] == m1_sector_s2[pos])) begin
          m1_lane_s2[pos] = LANE_SEL_W'(prior);
          m1_new_s2[pos]  = 1'b0;
        end
      end
      if (m1_seen_s2[pos]) begin
        m1_lane_s2[pos] = m1_lane_map_q[m1_sector_s2[pos]];
        m1_new_s2[pos]  = 1'b0;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_M1_WIN; lane++) begin
      lane_push[lane]        = stage2_go && m1_new_s2[lane];
      lane_word[lane].id     = cur_q.id;
      lane_word[lane].sector = {regs_disp_half, m1_sector_s2[lane]};
    end
    lane_push[LANE_M2]        = stage2_go && !m2_map_q[cand_s2.m2];
    lane_word[LANE_M2].id     = cur_q.id;
    lane_word[LANE_M2].sector = {regs_disp_half, cand_s2.m2};
    lane_push[LANE_M3]        = stage2_go && !m3_map_q[cand_s2.seed];
    lane_word[LANE_M3].id     = cur_q.id;
    lane_word[LANE_M3].sector = {regs_disp_half, cand_s2.seed};
    lane_push[LANE_M4]        = stage2_go && !m4_map_q[cand_s2.m4];
    lane_word[LANE_M4].id     = cur_q.id;
    lane_word[LANE_M4].sector = {regs_disp_half, cand_s2.m4};
    lane_push[LANE_M5]        = stage2_go && !m5_map_q[cand_s2.m5];
    lane_word[LANE_M5].id     = cur_q.id;
    lane_word[LANE_M5].sector = {regs_disp_half, cand_s2.m5};
  end

  // requested maps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m1_map_q      <= '0;
      m1_lane_map_q <= '0;
      m2_map_q      <= '0;
      m3_map_q      <= '0;
      m4_map_q      <= '0;
      m5_map_q      <= '0;
    end else if (map_clear) begin
      m1_map_q <= '0;
      m2_map_q <= '0;
      m3_map_q <= '0;
      m4_map_q <= '0;
      m5_map_q <= '0;
    end else if (stage2_go) begin
      // Each entry decides from its own map bit, not from the looked-up one,
      // to keep the search off the path into the 256 lane entries.
      for (int sector = 0; sector < MAP_DEPTH; sector++) begin
        for (int pos = NUM_M1_WIN - 1; pos >= 0; pos--) begin
          if (m1_valid_s2[pos] && (m1_sector_s2[pos] == SECTOR_W'(sector))) begin
            m1_map_q[sector] <= 1'b1;
            if (!m1_map_q[sector]) begin
              m1_lane_map_q[sector] <= LANE_SEL_W'(pos);
            end
          end
        end
      end
      m2_map_q[cand_s2.m2]   <= 1'b1;
      m3_map_q[cand_s2.seed] <= 1'b1;
      m4_map_q[cand_s2.m4]   <= 1'b1;
      m5_map_q[cand_s2.m5]   <= 1'b1;
    end
  end

  // ==========================================================================
  // Request FIFOs
  // ==========================================================================
  // Pushes are registered, so they land one cycle after the search. The last
  // push of a crossing still comes before its release.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_push_s3 <= '0;
      lane_word_s3 <= '0;
    end else begin
      lane_push_s3 <= lane_push;
      for (int lane = 0; lane < NUM_REQ_LANES; lane++) begin
        if (lane_push[lane]) begin
          lane_word_s3[lane] <= lane_word[lane];
        end
      end
    end
  end

  for (genvar lane = 0; lane < NUM_REQ_LANES; lane++) begin : g_lane
    vmt_dispatch_req_fifo u_req_fifo (
        .clk                 (clk),
        .rst_n               (rst_n),
        .disp_fifo_push      (lane_push_s3[lane]),
        .disp_fifo_word      (lane_word_s3[lane]),
        .disp_fifo_release   (fifo_release),
        .disp_fifo_kill_valid(abort_valid_s1),
        .disp_fifo_kill_id   (abort_id_s1),
        .dec_fifo_open       (dec_disp_open),
        .dec_fifo_close_valid(dec_disp_close_valid),
        .dec_fifo_close_id   (dec_disp_close_id),
        .req_valid           (req_valid[lane]),
        .req_ready           (req_ready[lane]),
        .req_data            (req_data[lane]),
        .fifo_disp_count     (fifo_count[lane]),
        .fifo_disp_empty     (lane_empty[lane])
    );
  end

  // ==========================================================================
  // Stage 3, geometry and slot
  // ==========================================================================
  logic                                     valid_s3;
  logic                                     last_s3;
  logic [NUM_SECT_CAND-1:0][  SECTOR_W-1:0] sector_s3;
  logic [   NUM_M1_WIN-1:0]                 m1_valid_s3;
  logic [   NUM_M1_WIN-1:0][LANE_SEL_W-1:0] m1_lane_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3    <= 1'b0;
      last_s3     <= 1'b0;
      sector_s3   <= '0;
      m1_valid_s3 <= '0;
      m1_lane_s3  <= '0;
    end else begin
      valid_s3 <= stage2_go;
      if (stage2_go) begin
        last_s3 <= last_s2;
        for (int pos = 0; pos < NUM_M1_WIN; pos++) begin
          sector_s3[pos] <= m1_sector_s2[pos];
        end
        sector_s3[NUM_M1_WIN]   <= cand_s2.m2;
        sector_s3[NUM_M1_WIN+1] <= cand_s2.seed;
        sector_s3[NUM_M1_WIN+2] <= cand_s2.m4;
        sector_s3[NUM_M1_WIN+3] <= cand_s2.m5;
        m1_valid_s3             <= m1_valid_s2;
        m1_lane_s3              <= m1_lane_s2;
      end
    end
  end

  // geometry table
  geo_t geo_q[NUM_SECTORS];
  geo_t [NUM_SECT_CAND-1:0] geo_s3;
  logic geo_tbl_write;

  assign geo_tbl_write = regs_disp_tbl_wr.valid && (regs_disp_tbl_wr.table_sel == TBL_GEO) &&
                         (regs_disp_tbl_wr.index < TBL_INDEX_W'(NUM_SECTORS));

  // The table is not reset, like every static table.
  always_ff @(posedge clk) begin
    for (int sector = 0; sector < NUM_SECTORS; sector++) begin
      if (geo_tbl_write && (regs_disp_tbl_wr.index[SECTOR_W-1:0] == SECTOR_W'(sector))) begin
        geo_q[sector] <= regs_disp_tbl_wr.data[$bits(geo_t)-1:0];
      end
    end
  end

  always_comb begin
    for (int sect = 0; sect < NUM_SECT_CAND; sect++) begin
      geo_s3[sect] = (sector_s3[sect] < SECTOR_W'(NUM_SECTORS)) ? geo_q[sector_s3[sect]] : '0;
    end
  end

  // lowest free slot, not counting the one written this cycle
  logic [NUM_SLOTS-1:0] slot_free_s3;
  logic [   SLOT_W-1:0] slot_s3;

  always_comb begin
    slot_free_s3 = gath_disp_free;
    if (disp_gath_wr_valid) begin
      slot_free_s3[disp_gath_wr_slot] = 1'b0;
    end
    slot_s3 = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (slot_free_s3[slot]) begin
        slot_s3 = SLOT_W'(slot);
      end
    end
  end

  // ==========================================================================
  // Stage 4, slot write
  // ==========================================================================
  logic stage3_go;

  assign stage3_go = valid_s3 && !cur_closed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_gath_wr_valid <= 1'b0;
      disp_gath_wr_slot  <= '0;
      disp_gath_wr_cand  <= '0;
      wr_last_q          <= 1'b0;
    end else begin
      disp_gath_wr_valid <= stage3_go;
      if (stage3_go) begin
        disp_gath_wr_slot          <= slot_s3;
        disp_gath_wr_cand.geo      <= geo_s3;
        disp_gath_wr_cand.m1_lane  <= m1_lane_s3;
        disp_gath_wr_cand.m1_valid <= m1_valid_s3;
        disp_gath_wr_cand.sector   <= sector_s3;
        disp_gath_wr_cand.bank     <= cur_q.bank;
        disp_gath_wr_cand.lut_bank <= cur_q.lut_bank;
        disp_gath_wr_cand.id       <= cur_q.id;
        wr_last_q                  <= last_s3;
      end
    end
  end

  // ==========================================================================
  // Count words
  // ==========================================================================
  // A finished crossing owns the output. The direct word of an empty or
  // rejected list waits at most one cycle behind it, because two crossings
  // never finish in adjacent cycles.
  logic        direct_valid_q;
  count_word_t direct_q;
  count_word_t finish_count;

  always_comb begin
    finish_count    = '0;
    finish_count.id = cur_q.id;
    finish_count.n  = cur_q.n;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_dec_count_valid <= 1'b0;
      disp_dec_count       <= '0;
      direct_valid_q       <= 1'b0;
      direct_q             <= '0;
    end else begin
      disp_dec_count_valid <= cur_finish || direct_valid_q || list_direct;
      if (cur_finish) begin
        disp_dec_count <= finish_count;
        if (list_direct) begin
          direct_valid_q <= 1'b1;
          direct_q       <= list_count;
        end
      end else if (direct_valid_q) begin
        disp_dec_count <= direct_q;
        direct_valid_q <= list_direct;
        if (list_direct) begin
          direct_q <= list_count;
        end
      end else if (list_direct) begin
        disp_dec_count <= list_count;
      end
    end
  end

  // ==========================================================================
  // Idle
  // ==========================================================================
  assign disp_regs_idle = (disp_state_q == DISP_IDLE) && !head_valid &&
                          !valid_s1 && !valid_s2 && !valid_s3 && (lane_push_s3 == '0) &&
                          !disp_gath_wr_valid && !disp_dec_count_valid && !direct_valid_q &&
                          (&lane_empty);

endmodule
