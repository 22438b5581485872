// ============================================================================
// vmt_ident_eval.sv
// One seed evaluator with its neighbour bank
// ============================================================================

module vmt_ident_eval
  import vmt_pkg::*;
#(
    parameter int unsigned EVAL = 0
) (
    input logic clk,
    input logic rst_n,

    // neighbour table writes
    input tbl_wr_t regs_ident_tbl_wr,

    // held crossing, one phase per cycle
    input logic                            phase_valid_s1,
    input logic   [$clog2(NUM_PHASES)-1:0] phase_s1,
    input coinc_e                          coinc_s1,
    input logic   [            HITS_W-1:0] align_ident_hits_s1,

    // evaluated seed
    output logic  eval_compact_hit_s5,
    output cand_t eval_compact_cand_s5
);

  localparam int unsigned STATION_W = NUM_SECTORS;
  localparam int unsigned NUM_STATIONS = 4;
  localparam int unsigned STA_M2 = 0;
  localparam int unsigned STA_M3 = 1;
  localparam int unsigned STA_M4 = 2;
  localparam int unsigned STA_M5 = 3;

  typedef logic [WIN_W-1:0] window_t;

  // ==========================================================================
  // Neighbour bank
  // ==========================================================================
  localparam int unsigned PHASE_W = $clog2(NUM_PHASES);
  localparam int unsigned SECTIONS_W = WIN_SECTIONS * SECTION_W;
  localparam int unsigned MASK_HALF_W = WIN_W / 2;
  localparam int unsigned M2_NBRS_W = NUM_M2_NBR * $bits(m2_nbr_t);

  logic [NUM_PHASES-1:0] phase_match;
  logic                  nbr_write;
  logic [   PHASE_W-1:0] write_phase;
  logic [   PHASE_W-1:0] write_phase_q;
  logic [APB_DATA_W-1:0] write_data_q;
  logic [ NBR_WORDS-1:0] word_write_q;

  for (genvar phase = 0; phase < NUM_PHASES; phase++) begin : g_match
    localparam int unsigned SEED = NUM_EVAL * phase + EVAL;

    assign phase_match[phase] = regs_ident_tbl_wr.valid &&
                         (regs_ident_tbl_wr.table_sel == TBL_NBR) &&
                         (regs_ident_tbl_wr.index == 10'(SEED));
  end

  always_comb begin
    write_phase = '0;
    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      if (phase_match[phase]) begin
        write_phase = write_phase | PHASE_W'(phase);
      end
    end
  end

  assign nbr_write = |phase_match;

  // The matched write is registered before it reaches the RAMs, because the
  // entry compare fans out to every evaluator. Table writes are refused unless
  // the block is idle, so the extra cycle is never seen by a crossing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_write_q <= '0;
    end else begin
      for (int word = 0; word < NBR_WORDS; word++) begin
        word_write_q[word] <= nbr_write && (regs_ident_tbl_wr.word == TBL_WORD_W'(word));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (nbr_write) begin
      write_phase_q <= write_phase;
      write_data_q  <= regs_ident_tbl_wr.data;
    end
  end

  // One RAM per entry word, as the words are written one at a time. The read
  // port runs in every cycle, because stage 2 ignores the entry outside valid
  // phases, and this keeps phase_valid_s1 off the RAM output enables.
  logic [ SECTIONS_W-1:0] sections_s2;
  logic [MASK_HALF_W-1:0] mask_low_s2;
  logic [MASK_HALF_W-1:0] mask_high_s2;
  logic [  M2_NBRS_W-1:0] m2_nbrs_s2;

  vmt_ram_1r1w #(
      .DEPTH(NUM_PHASES),
      .WIDTH(SECTIONS_W)
  ) u_sections_ram (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(phase_s1),
      .rd_data(sections_s2),
      .wr_en  (word_write_q[NBR_WORD_SECTIONS]),
      .wr_addr(write_phase_q),
      .wr_data(write_data_q[SECTIONS_W-1:0])
  );

  vmt_ram_1r1w #(
      .DEPTH(NUM_PHASES),
      .WIDTH(MASK_HALF_W)
  ) u_mask_low_ram (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(phase_s1),
      .rd_data(mask_low_s2),
      .wr_en  (word_write_q[NBR_WORD_MASK_LOW]),
      .wr_addr(write_phase_q),
      .wr_data(write_data_q[MASK_HALF_W-1:0])
  );

  vmt_ram_1r1w #(
      .DEPTH(NUM_PHASES),
      .WIDTH(MASK_HALF_W)
  ) u_mask_high_ram (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(phase_s1),
      .rd_data(mask_high_s2),
      .wr_en  (word_write_q[NBR_WORD_MASK_HIGH]),
      .wr_addr(write_phase_q),
      .wr_data(write_data_q[MASK_HALF_W-1:0])
  );

  vmt_ram_1r1w #(
      .DEPTH(NUM_PHASES),
      .WIDTH(M2_NBRS_W)
  ) u_m2_ram (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(phase_s1),
      .rd_data(m2_nbrs_s2),
      .wr_en  (word_write_q[NBR_WORD_M2]),
      .wr_addr(write_phase_q),
      .wr_data(write_data_q[M2_NBRS_W-1:0])
  );

  // ==========================================================================
  // Stations of the held crossing
  // ==========================================================================
  logic [NUM_STATIONS-1:0][STATION_W-1:0] station_map_s1;

  assign station_map_s1 = align_ident_hits_s1;

  // ==========================================================================
  // Stage 2: entry and central sectors
  // ==========================================================================
  logic     valid_s2;
  nbr_cfg_t nbr_s2;

  // Table contents, like every RAM, are not reset. Software writes every
  // entry before the first crossing.
  assign nbr_s2 = {m2_nbrs_s2, mask_high_s2, mask_low_s2, sections_s2};
  logic   [         3:0] central_s2;
  logic   [SECTOR_W-1:0] seed_s2;
  coinc_e                coinc_s2;
  logic   [SECTOR_W-1:0] seed_s1;

  assign seed_s1 = SECTOR_W'(phase_s1) * SECTOR_W'(NUM_EVAL) + SECTOR_W'(EVAL);

  // own seeds only, so the central select is an eight-way mux
  logic [NUM_STATIONS-1:0][NUM_PHASES-1:0] own_hit_s1;

  always_comb begin
    for (int station = 0; station < NUM_STATIONS; station++) begin
      for (int phase = 0; phase < NUM_PHASES; phase++) begin
        own_hit_s1[station][phase] = station_map_s1[station][NUM_EVAL*phase+EVAL];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= phase_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (phase_valid_s1) begin
      seed_s2  <= seed_s1;
      coinc_s2 <= coinc_s1;
      for (int station = 0; station < NUM_STATIONS; station++) begin
        central_s2[station] <= own_hit_s1[station][phase_s1];
      end
    end
  end

  // ==========================================================================
  // Stage 3: windows, mask and M2 neighbour hits
  // ==========================================================================
  window_t [NUM_STATIONS-1:0] window_s2;

  // Sections 14 and 15 read as empty, so an unused window part never hits.
  always_comb begin
    window_s2 = '0;
    for (int station = 0; station < NUM_STATIONS; station++) begin
      for (int part = 0; part < WIN_SECTIONS; part++) begin
        for (int section = 0; section < NUM_SECTIONS; section++) begin
          if (nbr_s2.section[part] == SECTION_W'(section)) begin
            window_s2[station][part*SECTORS_PER_SECTION+:SECTORS_PER_SECTION] =
                station_map_s1[station][section*SECTORS_PER_SECTION+:SECTORS_PER_SECTION];
          end
        end
      end
    end
  end

  logic [NUM_M2_NBR-1:0] m2_hit_s2;

  always_comb begin
    for (int nbr = 0; nbr < NUM_M2_NBR; nbr++) begin
      m2_hit_s2[nbr] = nbr_s2.m2[nbr].valid && window_s2[STA_M2][nbr_s2.m2[nbr].idx];
    end
  end

  logic                                      valid_s3;
  window_t                                   m4_masked_s3;
  window_t                                   m5_masked_s3;
  logic    [  NUM_M2_NBR-1:0]                m2_hit_s3;
  m2_nbr_t [  NUM_M2_NBR-1:0]                m2_nbr_s3;
  logic    [WIN_SECTIONS-1:0][SECTION_W-1:0] section_s3;
  logic    [             3:0]                central_s3;
  logic    [    SECTOR_W-1:0]                seed_s3;
  coinc_e                                    coinc_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      m4_masked_s3 <= window_s2[STA_M4] & nbr_s2.mask;
      m5_masked_s3 <= window_s2[STA_M5] & nbr_s2.mask;
      m2_hit_s3    <= m2_hit_s2;
      m2_nbr_s3    <= nbr_s2.m2;
      section_s3   <= nbr_s2.section;
      central_s3   <= central_s2;
      seed_s3      <= seed_s2;
      coinc_s3     <= coinc_s2;
    end
  end

  // ==========================================================================
  // Stage 4: exactly-one detection and encoding
  // ==========================================================================

  // Pairwise tree, so the depth stays at six levels for 64 positions.
  function automatic logic [1:0] count_class(input window_t bits);
    logic [WIN_W-1:0] any_level;
    logic [WIN_W-1:0] many_level;
    any_level  = bits;
    many_level = '0;
    for (int level = 1; level <= WIN_IDX_W; level++) begin
      for (int node = 0; node < (WIN_W >> level); node++) begin
        many_level[node] = many_level[2*node] || many_level[2*node+1] ||
                           (any_level[2*node] && any_level[2*node+1]);
        any_level[node] = any_level[2*node] || any_level[2*node+1];
      end
    end
    return {many_level[0], any_level[0]};
  endfunction

  function automatic logic [WIN_IDX_W-1:0] encode(input window_t bits);
    logic [WIN_IDX_W-1:0] index;
    index = '0;
    for (int position = 0; position < WIN_W; position++) begin
      if (bits[position]) begin
        index = index | WIN_IDX_W'(position);
      end
    end
    return index;
  endfunction

  logic [1:0] m4_class_s3;
  logic [1:0] m5_class_s3;
  logic       m2_any_s3;
  logic       m2_many_s3;
  logic [1:0] m2_first_s3;

  assign m4_class_s3 = count_class(m4_masked_s3);
  assign m5_class_s3 = count_class(m5_masked_s3);

  always_comb begin
    m2_any_s3   = |m2_hit_s3;
    m2_many_s3  = 1'b0;
    m2_first_s3 = '0;
    for (int nbr = NUM_M2_NBR - 1; nbr >= 0; nbr--) begin
      if (m2_hit_s3[nbr]) begin
        m2_first_s3 = 2'(nbr);
      end
    end
    for (int first = 0; first < NUM_M2_NBR; first++) begin
      for (int second = first + 1; second < NUM_M2_NBR; second++) begin
        m2_many_s3 = m2_many_s3 || (m2_hit_s3[first] && m2_hit_s3[second]);
      end
    end
  end

  logic                                     valid_s4;
  logic                                     m4_one_s4;
  logic                                     m5_one_s4;
  logic   [   WIN_IDX_W-1:0]                m4_index_s4;
  logic   [   WIN_IDX_W-1:0]                m5_index_s4;
  logic                                     m2_any_s4;
  logic                                     m2_one_s4;
  logic   [   WIN_IDX_W-1:0]                m2_first_index_s4;
  logic                                     m2_first_right_s4;
  logic   [WIN_SECTIONS-1:0][SECTION_W-1:0] section_s4;
  logic   [             3:0]                central_s4;
  logic   [    SECTOR_W-1:0]                seed_s4;
  coinc_e                                   coinc_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      m4_one_s4         <= m4_class_s3 == 2'b01;
      m5_one_s4         <= m5_class_s3 == 2'b01;
      m4_index_s4       <= encode(m4_masked_s3);
      m5_index_s4       <= encode(m5_masked_s3);
      m2_any_s4         <= m2_any_s3;
      m2_one_s4         <= m2_any_s3 && !m2_many_s3;
      m2_first_index_s4 <= m2_nbr_s3[m2_first_s3].idx;
      m2_first_right_s4 <= m2_nbr_s3[m2_first_s3].right;
      section_s4        <= section_s3;
      central_s4        <= central_s3;
      seed_s4           <= seed_s3;
      coinc_s4          <= coinc_s3;
    end
  end

  // ==========================================================================
  // Stage 5: sectors and coincidence
  // ==========================================================================
  function automatic logic [SECTOR_W-1:0] window_sector(
      input logic [WIN_SECTIONS-1:0][SECTION_W-1:0] section, input logic [WIN_IDX_W-1:0] index);
    return {section[index[5:4]], index[3:0]};
  endfunction

  logic  m2_match_s4;
  logic  m4_match_s4;
  logic  m5_match_s4;
  logic  hit_s4;
  cand_t cand_s4;

  always_comb begin
    m2_match_s4 = central_s4[STA_M2] || m2_one_s4;
    m4_match_s4 = central_s4[STA_M4] || m4_one_s4;
    m5_match_s4 = central_s4[STA_M5] || m5_one_s4;

    hit_s4 = central_s4[STA_M3] && m4_match_s4 && m5_match_s4 &&
             (m2_match_s4 || (coinc_s4 == COINC_THREE));

    cand_s4.seed = seed_s4;
    cand_s4.m4 = central_s4[STA_M4] ? seed_s4 : window_sector(section_s4, m4_index_s4);
    cand_s4.m5 = central_s4[STA_M5] ? seed_s4 : window_sector(section_s4, m5_index_s4);

    // The first hit neighbour is the single match in fourfold mode and the
    // fallback in threefold mode.
    if (central_s4[STA_M2] || !m2_any_s4) begin
      cand_s4.m2   = seed_s4;
      cand_s4.side = SIDE_CENTRAL;
    end else begin
      cand_s4.m2   = window_sector(section_s4, m2_first_index_s4);
      cand_s4.side = m2_first_right_s4 ? SIDE_RIGHT : SIDE_LEFT;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_compact_hit_s5 <= 1'b0;
    end else if (valid_s4) begin
      eval_compact_hit_s5 <= hit_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      eval_compact_cand_s5 <= cand_s4;
    end
  end

endmodule
