// ============================================================================
// vmt_spy.sv
// Input and output spy RAMs, injection and row buffer
// ============================================================================

module vmt_spy
  import vmt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // configuration
    input cfg_bank_t [          1:0] regs_spy_cfg_bank,
    input logic                      regs_spy_active_bank,
    input logic                      regs_spy_freeze,
    input logic      [NUM_FLAGS-1:0] regs_spy_freeze_mask,

    // register window
    input  spy_req_t  regs_spy_req,
    output spy_resp_t spy_regs_resp,
    output logic      spy_regs_frozen,
    output logic      spy_regs_busy,

    // aligned crossings
    input logic               align_spy_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the pop stamp is not recorded
    input xing_t              align_spy_xing,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  [HITS_W-1:0] align_spy_hits,

    // injection
    input  logic              align_spy_inj_req,
    input  logic [  ID_W-1:0] align_spy_inj_id,
    output logic [HITS_W-1:0] spy_align_inj_hits,

    // output rows
    input logic     dec_spy_row_valid,
    input logic     dec_spy_row_record,
    /* verilator lint_off UNUSEDSIGNAL */
    // reserved row bits are written as zero
    input out_row_t dec_spy_row
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ==========================================================================
  // Row layout
  // ==========================================================================
  localparam int unsigned CHUNK_W = 256;
  localparam int unsigned CHUNKS = 4;
  localparam int unsigned CHUNK_IDX_W = 2;
  localparam int unsigned IN_RAM_DEPTH = NUM_IDS * CHUNKS;
  localparam int unsigned IN_RAM_ADDR_W = ID_W + CHUNK_IDX_W;
  localparam int unsigned ROW_W = CHUNKS * CHUNK_W;
  localparam int unsigned OUT_ROW_W = 64;
  localparam int unsigned OUT_USED_W = 52;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned BUF_WORDS = 29;
  localparam int unsigned WORDS_PER_CHUNK = CHUNK_W / WORD_W;
  localparam int unsigned LAST_CHUNK_HITS = HITS_W - (CHUNKS - 1) * CHUNK_W;
  localparam int unsigned BUF_IDX_W = 5;
  localparam logic [SPY_ADDR_W-1:0] CMD_ADDR = 6'd32;

  // input row, zero above
  typedef struct packed {
    logic              lut_bank;
    logic              bank;
    logic              resync;
    logic              sync;
    logic [ID_W-1:0]   id;
    logic [HITS_W-1:0] hits;
  } in_row_t;

  localparam int unsigned IN_ROW_W = $bits(in_row_t);
  localparam logic [ROW_W-1:0] IN_ROW_MASK = ROW_W'({IN_ROW_W{1'b1}});

  // row buffer command
  typedef struct packed {
    logic            write;
    logic            output_ram;
    logic [ID_W-1:0] row;
  } spy_cmd_t;

  typedef enum logic [1:0] {
    CMD_IDLE,
    CMD_RUN,
    CMD_RESP
  } cmd_state_e;

  typedef enum logic [1:0] {
    READ_NONE,
    READ_INJECT,
    READ_COMMAND
  } read_owner_e;

  // ==========================================================================
  // Recording state
  // ==========================================================================
  opmode_e               active_opmode;
  opmode_e               xing_opmode;
  logic                  frozen_q;
  logic                  freeze_hit;
  logic                  recording;
  logic                  xing_admit;
  logic                  xing_record_in;

  logic    [NUM_IDS-1:0] admitted_q;
  logic                  out_wait_q;
  logic    [   ID_W-1:0] out_last_id_q;
  logic                  row_done_last;

  assign active_opmode = regs_spy_cfg_bank[regs_spy_active_bank].opmode;
  assign xing_opmode = regs_spy_cfg_bank[align_spy_xing.bank].opmode;
  assign freeze_hit = regs_spy_freeze ||
      (dec_spy_row_valid && ((dec_spy_row.word.flags & regs_spy_freeze_mask) != '0));
  assign recording = ((active_opmode == OP_SPY) || (active_opmode == OP_INJECT)) && !frozen_q;

  // A crossing popped in cycle t is seen here in t + 1, so the freeze state
  // of cycle t decides whether it is recorded.
  assign xing_admit = align_spy_valid && !frozen_q &&
      ((xing_opmode == OP_SPY) || (xing_opmode == OP_INJECT));
  assign xing_record_in = xing_admit && (xing_opmode == OP_SPY);
  assign row_done_last = dec_spy_row_valid && (dec_spy_row.word.id == out_last_id_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_q <= 1'b0;
    end else begin
      frozen_q <= freeze_hit;
    end
  end

  // admitted crossings, output rows recorded only for these
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admitted_q <= '0;
    end else if (align_spy_valid) begin
      admitted_q[align_spy_xing.id] <= xing_admit;
    end
  end

  // last admitted crossing still waiting for its word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wait_q    <= 1'b0;
      out_last_id_q <= '0;
    end else if (xing_admit) begin
      out_wait_q    <= 1'b1;
      out_last_id_q <= align_spy_xing.id;
    end else if (row_done_last) begin
      out_wait_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Input RAM requests
  // ==========================================================================
  // Port priority is injection read, then row recording, then the command.
  // Injection reads take cycles p to p + 3 so that the hits are complete well
  // before p + 8. A row recorded in the same window waits behind them.
  logic                        inj_active_q;
  logic    [  CHUNK_IDX_W-1:0] inj_chunk_q;
  logic    [         ID_W-1:0] inj_row_q;
  logic                        inj_read;
  logic    [  CHUNK_IDX_W-1:0] inj_read_chunk;
  logic    [         ID_W-1:0] inj_read_row;

  in_row_t                     stage_q;
  logic                        stage_active_q;
  logic    [  CHUNK_IDX_W-1:0] stage_chunk_q;
  logic                        stage_write;
  logic    [        ROW_W-1:0] stage_row;

  logic                        cmd_in_grant;
  logic                        cmd_out_grant;
  logic                        in_ram_en;
  logic                        in_ram_we;
  logic    [IN_RAM_ADDR_W-1:0] in_ram_addr;
  logic    [      CHUNK_W-1:0] in_ram_wdata;
  logic    [      CHUNK_W-1:0] in_ram_rdata;

  logic                        out_row_write;
  logic                        out_ram_en;
  logic                        out_ram_we;
  logic    [         ID_W-1:0] out_ram_addr;
  logic    [    OUT_ROW_W-1:0] out_ram_wdata;
  /* verilator lint_off UNUSEDSIGNAL */
  // reserved row bits read back as zero
  logic    [    OUT_ROW_W-1:0] out_ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  assign inj_read = align_spy_inj_req || inj_active_q;
  assign inj_read_chunk = align_spy_inj_req ? '0 : inj_chunk_q;
  assign inj_read_row = align_spy_inj_req ? align_spy_inj_id : inj_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_active_q <= 1'b0;
      inj_chunk_q  <= '0;
      inj_row_q    <= '0;
    end else if (inj_read) begin
      inj_active_q <= (inj_read_chunk != CHUNK_IDX_W'(CHUNKS - 1));
      inj_chunk_q  <= inj_read_chunk + CHUNK_IDX_W'(1);
      if (align_spy_inj_req) begin
        inj_row_q <= align_spy_inj_id;
      end
    end
  end

  // row staging
  assign stage_write = stage_active_q && !inj_read;
  assign stage_row   = ROW_W'(stage_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_active_q <= 1'b0;
      stage_chunk_q  <= '0;
    end else if (xing_record_in) begin
      stage_active_q <= 1'b1;
      stage_chunk_q  <= '0;
    end else if (stage_write) begin
      stage_active_q <= (stage_chunk_q != CHUNK_IDX_W'(CHUNKS - 1));
      stage_chunk_q  <= stage_chunk_q + CHUNK_IDX_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (xing_record_in) begin
      stage_q.hits     <= align_spy_hits;
      stage_q.id       <= align_spy_xing.id;
      stage_q.sync     <= align_spy_xing.sync_err;
      stage_q.resync   <= align_spy_xing.resync;
      stage_q.bank     <= align_spy_xing.bank;
      stage_q.lut_bank <= align_spy_xing.lut_bank;
    end
  end

  // ==========================================================================
  // Row buffer command
  // ==========================================================================
  cmd_state_e                                cmd_state_q;
  spy_cmd_t                                  cmd_q;
  logic        [  CHUNK_IDX_W:0]             cmd_issued_q;
  logic                                      cmd_in_busy;
  logic                                      cmd_out_busy;
  logic                                      cmd_target_busy;
  logic                                      cmd_issue_done;
  logic                                      resp_err_q;
  logic        [     WORD_W-1:0]             resp_data_q;

  logic        [  BUF_WORDS-1:0][WORD_W-1:0] buf_q;
  logic        [      ROW_W-1:0]             buf_row;

  read_owner_e                               in_read_owner_s1;
  logic        [CHUNK_IDX_W-1:0]             in_read_chunk_s1;
  logic                                      out_read_s1;

  // RAMs in use by the datapath
  assign cmd_in_busy = ((active_opmode == OP_SPY) && !frozen_q) || (active_opmode == OP_INJECT) ||
      stage_active_q || inj_read;
  assign cmd_out_busy = recording || out_wait_q;
  assign spy_regs_busy = cmd_in_busy || cmd_out_busy;
  assign cmd_target_busy = regs_spy_req.data[8] ? cmd_out_busy : cmd_in_busy;

  assign buf_row = ROW_W'(buf_q) & IN_ROW_MASK;
  assign cmd_issue_done = cmd_q.output_ram ? (cmd_issued_q != '0) :
      (cmd_issued_q == (CHUNK_IDX_W + 1)'(CHUNKS));
  assign cmd_in_grant = (cmd_state_q == CMD_RUN) && !cmd_q.output_ram && !cmd_issue_done &&
      !inj_read && !stage_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_state_q  <= CMD_IDLE;
      cmd_q        <= '0;
      cmd_issued_q <= '0;
      resp_err_q   <= 1'b0;
      resp_data_q  <= '0;
    end else begin
      unique case (cmd_state_q)
        CMD_IDLE: begin
          if (regs_spy_req.valid) begin
            resp_err_q  <= 1'b0;
            resp_data_q <= '0;
            cmd_state_q <= CMD_RESP;
            if (regs_spy_req.addr == CMD_ADDR) begin
              if (!regs_spy_req.write) begin
                resp_data_q <= {19'd0, cmd_q.write, 3'd0, cmd_q.output_ram, 1'b0, cmd_q.row};
              end else if (cmd_target_busy) begin
                resp_err_q <= 1'b1;
              end else begin
                cmd_q.write      <= regs_spy_req.data[12];
                cmd_q.output_ram <= regs_spy_req.data[8];
                cmd_q.row        <= regs_spy_req.data[ID_W-1:0];
                cmd_issued_q     <= '0;
                cmd_state_q      <= CMD_RUN;
              end
            end else if (regs_spy_req.addr < 6'(BUF_WORDS)) begin
              if (!regs_spy_req.write) begin
                resp_data_q <= buf_q[regs_spy_req.addr[BUF_IDX_W-1:0]];
              end
            end else begin
              resp_err_q <= 1'b1;
            end
          end
        end
        CMD_RUN: begin
          if (cmd_in_grant || cmd_out_grant) begin
            cmd_issued_q <= cmd_issued_q + 1'b1;
          end
          if (cmd_issue_done && (in_read_owner_s1 != READ_COMMAND) && !out_read_s1) begin
            cmd_state_q <= CMD_RESP;
          end
        end
        default: begin
          cmd_state_q <= CMD_IDLE;
        end
      endcase
    end
  end

  assign spy_regs_resp.ready = (cmd_state_q == CMD_RESP);
  assign spy_regs_resp.err   = resp_err_q;
  assign spy_regs_resp.data  = resp_data_q;

  // buffer fills from APB words and from row reads
  logic buf_apb_write;

  assign buf_apb_write = (cmd_state_q == CMD_IDLE) && regs_spy_req.valid &&
      regs_spy_req.write && (regs_spy_req.addr < 6'(BUF_WORDS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_q <= '0;
    end else begin
      if (buf_apb_write) begin
        buf_q[regs_spy_req.addr[BUF_IDX_W-1:0]] <= regs_spy_req.data &
            IN_ROW_MASK[regs_spy_req.addr[BUF_IDX_W-1:0]*WORD_W+:WORD_W];
      end
      if (in_read_owner_s1 == READ_COMMAND) begin
        for (int word = 0; word < WORDS_PER_CHUNK; word++) begin
          if (in_read_chunk_s1 * WORDS_PER_CHUNK + word < BUF_WORDS) begin
            buf_q[in_read_chunk_s1*WORDS_PER_CHUNK+word] <= in_ram_rdata[word*WORD_W+:WORD_W] &
                IN_ROW_MASK[(in_read_chunk_s1*WORDS_PER_CHUNK+word)*WORD_W+:WORD_W];
          end
        end
      end
      if (out_read_s1) begin
        buf_q[0] <= out_ram_rdata[WORD_W-1:0];
        buf_q[1] <= WORD_W'(out_ram_rdata[OUT_USED_W-1:WORD_W]);
      end
    end
  end

  // ==========================================================================
  // Input spy RAM
  // ==========================================================================
  logic [CHUNK_IDX_W-1:0] cmd_chunk;

  assign cmd_chunk = cmd_issued_q[CHUNK_IDX_W-1:0];

  always_comb begin
    in_ram_en    = 1'b0;
    in_ram_we    = 1'b0;
    in_ram_addr  = '0;
    in_ram_wdata = '0;
    if (inj_read) begin
      in_ram_en   = 1'b1;
      in_ram_addr = {inj_read_row, inj_read_chunk};
    end else if (stage_write) begin
      in_ram_en    = 1'b1;
      in_ram_we    = 1'b1;
      in_ram_addr  = {stage_q.id, stage_chunk_q};
      in_ram_wdata = stage_row[stage_chunk_q*CHUNK_W+:CHUNK_W];
    end else if (cmd_in_grant) begin
      in_ram_en    = 1'b1;
      in_ram_we    = cmd_q.write;
      in_ram_addr  = {cmd_q.row, cmd_chunk};
      in_ram_wdata = buf_row[cmd_chunk*CHUNK_W+:CHUNK_W];
    end
  end

  vmt_ram_sp #(
      .DEPTH(IN_RAM_DEPTH),
      .WIDTH(CHUNK_W),
      .MACRO("256x256")
  ) u_in_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (in_ram_en),
      .we   (in_ram_we),
      .addr (in_ram_addr),
      .wdata(in_ram_wdata),
      .rdata(in_ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_read_owner_s1 <= READ_NONE;
      in_read_chunk_s1 <= '0;
    end else begin
      if (inj_read) begin
        in_read_owner_s1 <= READ_INJECT;
        in_read_chunk_s1 <= inj_read_chunk;
      end else if (cmd_in_grant && !cmd_q.write) begin
        in_read_owner_s1 <= READ_COMMAND;
        in_read_chunk_s1 <= cmd_chunk;
      end else begin
        in_read_owner_s1 <= READ_NONE;
      end
    end
  end

  // injected hits, complete by p + 5 and held until the next request
  logic [HITS_W-1:0] inj_hits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_hits_q <= '0;
    end else if (in_read_owner_s1 == READ_INJECT) begin
      if (in_read_chunk_s1 == CHUNK_IDX_W'(CHUNKS - 1)) begin
        inj_hits_q[(CHUNKS-1)*CHUNK_W+:LAST_CHUNK_HITS] <= in_ram_rdata[LAST_CHUNK_HITS-1:0];
      end else begin
        inj_hits_q[in_read_chunk_s1*CHUNK_W+:CHUNK_W] <= in_ram_rdata;
      end
    end
  end

  assign spy_align_inj_hits = inj_hits_q;

  // ==========================================================================
  // Output spy RAM
  // ==========================================================================
  assign out_row_write = dec_spy_row_valid && dec_spy_row_record && admitted_q[dec_spy_row.word.id];
  assign cmd_out_grant = (cmd_state_q == CMD_RUN) && cmd_q.output_ram && !cmd_issue_done &&
      !out_row_write;

  always_comb begin
    out_ram_en    = 1'b0;
    out_ram_we    = 1'b0;
    out_ram_addr  = '0;
    out_ram_wdata = '0;
    if (out_row_write) begin
      out_ram_en    = 1'b1;
      out_ram_we    = 1'b1;
      out_ram_addr  = dec_spy_row.word.id;
      out_ram_wdata = OUT_ROW_W'(dec_spy_row[OUT_USED_W-1:0]);
    end else if (cmd_out_grant) begin
      out_ram_en    = 1'b1;
      out_ram_we    = cmd_q.write;
      out_ram_addr  = cmd_q.row;
      out_ram_wdata = OUT_ROW_W'({buf_q[1][OUT_USED_W-WORD_W-1:0], buf_q[0]});
    end
  end

  vmt_ram_sp #(
      .DEPTH(NUM_IDS),
      .WIDTH(OUT_ROW_W),
      .MACRO("128x64")
  ) u_out_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (out_ram_en),
      .we   (out_ram_we),
      .addr (out_ram_addr),
      .wdata(out_ram_wdata),
      .rdata(out_ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_read_s1 <= 1'b0;
    end else begin
      out_read_s1 <= cmd_out_grant && !cmd_q.write;
    end
  end

  // both sides stopped
  assign spy_regs_frozen = frozen_q && !stage_active_q && !out_wait_q;

endmodule
