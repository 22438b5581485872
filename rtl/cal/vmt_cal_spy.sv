// ============================================================================
// vmt_cal_spy.sv
// Input and output spy RAMs, injection and row buffer
// ============================================================================

module vmt_cal_spy
  import vmt_cal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // configuration
    /* verilator lint_off UNUSEDSIGNAL */
    // only the mode of the active bank is used here
    input cal_cfg_t [              1:0] regs_spy_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         regs_spy_active_bank,
    input logic                         regs_spy_freeze,
    /* verilator lint_off UNUSEDSIGNAL */
    // the register file turns a masked flag into regs_spy_freeze
    input logic     [CAL_NUM_FLAGS-1:0] regs_spy_freeze_mask,
    /* verilator lint_on UNUSEDSIGNAL */

    // register window
    input  cal_spy_req_t  regs_spy_req,
    output cal_spy_resp_t spy_regs_resp,
    output logic          spy_regs_frozen,

    // aligned crossings
    input logic                           align_xing_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the release stamp and LANE_OFF are not recorded
    input cal_xing_t                      align_xing,
    /* verilator lint_on UNUSEDSIGNAL */
    input cal_lane_word_t [CAL_LANES-1:0] align_lanes,

    // injection
    input  logic                              align_spy_fetch_valid,
    input  logic           [CAL_IN_ROW_W-1:0] align_spy_fetch_row,
    output cal_lane_word_t [   CAL_LANES-1:0] spy_grid_lanes,

    // frame port
    input logic                  frm_valid,
    input logic                  frm_first,
    input logic [CAL_BEAT_W-1:0] frm_data
);

  // ==========================================================================
  // Layout
  // ==========================================================================
  // Lane l of input row r sits in macro l mod 9 at address 4r + l / 9. A row
  // then moves in four steps, which leaves an injection fetch room to wait
  // for the writes of a recorded pop and still be complete by t - 2.
  localparam int unsigned IN_MACROS = 9;
  localparam int unsigned IN_STEPS = CAL_LANES / IN_MACROS;
  localparam int unsigned STEP_W = 2;
  localparam int unsigned IN_RAM_DEPTH = CAL_IN_SPY_ROWS * IN_STEPS;
  localparam int unsigned IN_RAM_ADDR_W = CAL_IN_ROW_W + STEP_W;
  localparam int unsigned MACRO_IDX_W = 4;
  localparam int unsigned WORD_W = CAL_APB_DATA_W;
  localparam int unsigned TOWER_WORDS = CAL_LANE_BITS / WORD_W;
  localparam int unsigned BUF_FLAGS = TOWER_WORDS;
  localparam int unsigned BUF_STATUS = TOWER_WORDS + 1;
  localparam int unsigned ADMIT_DEPTH = CAL_QUEUE_DEPTH;
  localparam int unsigned ADMIT_PTR_W = $clog2(ADMIT_DEPTH);
  localparam int unsigned ADMIT_LEVEL_W = ADMIT_PTR_W + 1;
  localparam logic [CAL_SPY_ADDR_W-1:0] CMD_ADDR = 5'd16;
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(IN_STEPS - 1);
  localparam logic [CAL_BEAT_IDX_W-1:0] LAST_BEAT = CAL_BEAT_IDX_W'(CAL_BEATS - 1);

  typedef struct packed {
    logic                bank;
    logic                resync;
    logic                sync;
    logic [CAL_ID_W-1:0] id;
  } row_status_t;

  typedef struct packed {
    logic                      write;
    logic                      output_ram;
    logic [CAL_LANE_IDX_W-1:0] lane;
    logic [CAL_ID_W-1:0]       row;
  } spy_cmd_t;

  // ==========================================================================
  // Recording state
  // ==========================================================================
  cal_opmode_e                                           active_opmode;
  logic                                                  in_record;
  logic                                                  admit;
  logic                                                  row_write_q;
  logic                                                  fetch_q;
  logic                                                  fetch_data_q;
  logic                                                  out_record_q;
  logic                                                  in_busy;
  logic                                                  out_busy;

  cal_lane_word_t [    CAL_LANES-1:0]                    staging_q;
  logic           [ CAL_IN_ROW_W-1:0]                    write_row_q;
  logic           [       STEP_W-1:0]                    write_step_q;
  logic           [ CAL_IN_ROW_W-1:0]                    fetch_row_q;
  logic           [       STEP_W-1:0]                    fetch_step_q;
  logic           [       STEP_W-1:0]                    fetch_data_step_q;
  logic                                                  fetch_read;
  logic           [    IN_MACROS-1:0][CAL_LANE_BITS-1:0] in_rdata;

  logic           [  ADMIT_DEPTH-1:0]                    admit_q;
  logic           [  ADMIT_PTR_W-1:0]                    admit_wr_q;
  logic           [  ADMIT_PTR_W-1:0]                    admit_rd_q;
  logic           [ADMIT_LEVEL_W-1:0]                    admitted_q;
  logic                                                  admit_head;

  assign active_opmode = regs_spy_cfg[regs_spy_active_bank].opmode;

  // A pop is recorded when FREEZE is clear in its own cycle. An injected
  // crossing records its output row only.
  assign in_record = align_xing_valid && align_xing.record && !align_xing.injected &&
      !regs_spy_freeze;
  assign admit = !regs_spy_freeze && (align_xing.injected || align_xing.record);

  assign in_busy = ((active_opmode == CAL_OP_SPY) && !regs_spy_freeze) ||
      (active_opmode == CAL_OP_INJECT) || row_write_q || fetch_q || fetch_data_q;
  assign out_busy = (((active_opmode == CAL_OP_SPY) || (active_opmode == CAL_OP_INJECT)) &&
      !regs_spy_freeze) || (admitted_q != '0) || out_record_q;

  assign spy_regs_frozen = regs_spy_freeze && !row_write_q && (admitted_q == '0) && !out_record_q;

  // ==========================================================================
  // Admission queue
  // ==========================================================================
  // One bit per kept crossing, in pop order, so that each frame finds whether
  // its output row is recorded when its first beat leaves.
  assign admit_head = admit_q[admit_rd_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_q    <= '0;
      admit_wr_q <= '0;
      admit_rd_q <= '0;
      admitted_q <= '0;
    end else begin
      if (align_xing_valid) begin
        admit_q[admit_wr_q] <= admit;
        admit_wr_q          <= admit_wr_q + ADMIT_PTR_W'(1);
      end
      if (frm_first) begin
        admit_rd_q <= admit_rd_q + ADMIT_PTR_W'(1);
      end
      admitted_q <= admitted_q + ADMIT_LEVEL_W'(align_xing_valid && admit) -
          ADMIT_LEVEL_W'(frm_first && admit_head);
    end
  end

  // ==========================================================================
  // Busy forecast
  // ==========================================================================
  logic [CAL_BEAT_IDX_W-1:0] out_beat_q;
  logic                      row_write_next;
  logic                      fetch_next;
  logic                      out_record_next;
  logic [ ADMIT_LEVEL_W-1:0] admitted_next;
  logic                      in_local_busy_next;
  logic                      out_local_busy_next;

  assign row_write_next = in_record || (row_write_q && (write_step_q != LAST_STEP));
  assign fetch_next = align_spy_fetch_valid ||
      (fetch_q && !(fetch_read && (fetch_step_q == LAST_STEP)));
  assign admitted_next = admitted_q + ADMIT_LEVEL_W'(align_xing_valid && admit) -
      ADMIT_LEVEL_W'(frm_first && admit_head);

  always_comb begin
    out_record_next = out_record_q;
    if (frm_valid && frm_first) begin
      out_record_next = admit_head;
    end else if (frm_valid && (out_beat_q == LAST_BEAT)) begin
      out_record_next = 1'b0;
    end
  end

  assign in_local_busy_next  = row_write_next || fetch_next || fetch_read;
  assign out_local_busy_next = (admitted_next != '0) || out_record_next;

  // ==========================================================================
  // Row buffer and command
  // ==========================================================================
  // The register file shows a request one cycle before its access cycle and
  // loads the answer into its reply flops, then raises valid in the access
  // cycle, where the access is taken. A command moves its row in that cycle,
  // which is safe because the datapath only starts on a RAM in the cycle
  // after a pop or a fetch request. Before valid the error is a forecast of
  // the busy state of the next cycle from this unit's own flops, to which the
  // register file adds the mode and FREEZE. With valid it is the decision.
  spy_cmd_t                                     cmd_q;
  spy_cmd_t                                     cmd_new;
  logic                                         cmd_write;
  logic                                         cmd_range_err;
  logic                                         cmd_busy;
  logic                                         cmd_busy_next;
  logic                                         cmd_go;
  logic                                         cmd_in_go;
  logic                                         cmd_out_go;
  logic                                         buf_write;
  logic                                         in_cmd_read_q;
  logic                                         in_cmd_write_q;
  logic                                         out_cmd_read_q;
  logic     [CAL_SPY_BUF_WORDS-1:0][WORD_W-1:0] buf_q;
  logic     [           WORD_W-1:0]             cmd_word;

  assign cmd_new.write = regs_spy_req.data[17];
  assign cmd_new.output_ram = regs_spy_req.data[16];
  assign cmd_new.lane = regs_spy_req.data[8+:CAL_LANE_IDX_W];
  assign cmd_new.row = regs_spy_req.data[CAL_ID_W-1:0];

  assign cmd_write = regs_spy_req.valid && regs_spy_req.write && (regs_spy_req.addr == CMD_ADDR);
  assign cmd_range_err = cmd_new.output_ram ? (cmd_new.lane != '0) :
      ((cmd_new.row >= CAL_ID_W'(CAL_IN_SPY_ROWS)) ||
       (cmd_new.lane >= CAL_LANE_IDX_W'(CAL_LANES)));
  assign cmd_busy = cmd_new.output_ram ? out_busy : in_busy;
  assign cmd_busy_next = cmd_new.output_ram ? out_local_busy_next : in_local_busy_next;
  assign cmd_go = cmd_write && !cmd_range_err && !cmd_busy;
  assign cmd_in_go = cmd_go && !cmd_new.output_ram;
  assign cmd_out_go = cmd_go && cmd_new.output_ram;

  assign buf_write = regs_spy_req.valid && regs_spy_req.write &&
      (regs_spy_req.addr < CAL_SPY_ADDR_W'(CAL_SPY_BUF_WORDS));

  assign cmd_word = {14'd0, cmd_q.write, cmd_q.output_ram, 2'd0, cmd_q.lane, 1'b0, cmd_q.row};

  always_comb begin
    spy_regs_resp.ready = regs_spy_req.valid;
    spy_regs_resp.err   = 1'b0;
    spy_regs_resp.data  = '0;
    if (regs_spy_req.addr == CMD_ADDR) begin
      if (regs_spy_req.write) begin
        spy_regs_resp.err = cmd_range_err || (regs_spy_req.valid ? cmd_busy : cmd_busy_next);
      end else begin
        spy_regs_resp.data = cmd_word;
      end
    end else if (regs_spy_req.addr < CAL_SPY_ADDR_W'(CAL_SPY_BUF_WORDS)) begin
      for (int word = 0; word < CAL_SPY_BUF_WORDS; word++) begin
        if (!regs_spy_req.write && (regs_spy_req.addr == CAL_SPY_ADDR_W'(word))) begin
          spy_regs_resp.data = buf_q[word];
        end
      end
    end else begin
      spy_regs_resp.err = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q          <= '0;
      in_cmd_read_q  <= 1'b0;
      in_cmd_write_q <= 1'b0;
      out_cmd_read_q <= 1'b0;
    end else begin
      if (cmd_go) begin
        cmd_q <= cmd_new;
      end
      in_cmd_read_q  <= cmd_in_go && !cmd_new.write;
      in_cmd_write_q <= cmd_in_go && cmd_new.write;
      out_cmd_read_q <= cmd_out_go && !cmd_new.write;
    end
  end

  // ==========================================================================
  // Input rows, flags and status
  // ==========================================================================
  // Flags and status are small and kept in flops beside the tower macros.
  // They are written with the first tower step and read by a command in the
  // cycle after it, so that a row read in the cycle of a recorded pop is old
  // in all its parts.
  logic        [CAL_IN_SPY_ROWS-1:0][CAL_LANES-1:0][1:0] flags_q;
  row_status_t [CAL_IN_SPY_ROWS-1:0]                     status_q;
  row_status_t                                           xing_status;
  row_status_t                                           staging_status_q;
  logic        [   CAL_IN_ROW_W-1:0]                     xing_row;
  logic        [   CAL_IN_ROW_W-1:0]                     cmd_new_row;
  logic        [   CAL_IN_ROW_W-1:0]                     cmd_row;
  logic        [CAL_IN_SPY_ROWS-1:0]                     first_step_row_q;

  assign xing_status.bank = align_xing.bank;
  assign xing_status.resync = align_xing.resync;
  assign xing_status.sync = align_xing.sync;
  assign xing_status.id = align_xing.id;
  assign xing_row = align_xing.id[CAL_IN_ROW_W-1:0];
  assign cmd_new_row = cmd_new.row[CAL_IN_ROW_W-1:0];
  assign cmd_row = cmd_q.row[CAL_IN_ROW_W-1:0];

  // The first step is decoded to one bit per row at the pop, so that the row
  // compare stays off the enables of the flag flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_step_row_q <= '0;
    end else begin
      for (int row = 0; row < CAL_IN_SPY_ROWS; row++) begin
        first_step_row_q[row] <= in_record && (xing_row == CAL_IN_ROW_W'(row));
      end
    end
  end

  // A recorded row wins over a command write to it in the same cycle, as it
  // does in the macros, whose step writes come later.
  always_ff @(posedge clk) begin
    if (in_record) begin
      staging_status_q <= xing_status;
    end
    for (int lane = 0; lane < CAL_LANES; lane++) begin
      if (in_cmd_write_q && (cmd_q.lane == CAL_LANE_IDX_W'(lane))) begin
        flags_q[cmd_row][lane] <= buf_q[BUF_FLAGS][1:0];
      end
    end
    for (int row = 0; row < CAL_IN_SPY_ROWS; row++) begin
      if (first_step_row_q[row]) begin
        status_q[row] <= staging_status_q;
        for (int lane = 0; lane < CAL_LANES; lane++) begin
          flags_q[row][lane] <= {staging_q[lane].flag1, staging_q[lane].flag0};
        end
      end
    end
  end

  // ==========================================================================
  // Staging register
  // ==========================================================================
  // A recorded pop is captured here and written out in steps 0 to 3. A fetch
  // waits behind those writes, and is still complete by t - 2.
  assign fetch_read = fetch_q && !row_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_write_q       <= 1'b0;
      write_row_q       <= '0;
      write_step_q      <= '0;
      fetch_q           <= 1'b0;
      fetch_row_q       <= '0;
      fetch_step_q      <= '0;
      fetch_data_q      <= 1'b0;
      fetch_data_step_q <= '0;
    end else begin
      if (in_record) begin
        row_write_q  <= 1'b1;
        write_row_q  <= xing_row;
        write_step_q <= '0;
      end else if (row_write_q) begin
        row_write_q  <= (write_step_q != LAST_STEP);
        write_step_q <= write_step_q + STEP_W'(1);
      end

      if (align_spy_fetch_valid) begin
        fetch_q      <= 1'b1;
        fetch_row_q  <= align_spy_fetch_row;
        fetch_step_q <= '0;
      end else if (fetch_read) begin
        fetch_q      <= (fetch_step_q != LAST_STEP);
        fetch_step_q <= fetch_step_q + STEP_W'(1);
      end

      fetch_data_q <= fetch_read;
      if (fetch_read) begin
        fetch_data_step_q <= fetch_step_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_record) begin
      staging_q <= align_lanes;
    end else begin
      if (fetch_read && (fetch_step_q == '0)) begin
        for (int lane = 0; lane < CAL_LANES; lane++) begin
          staging_q[lane].flag1 <= flags_q[fetch_row_q][lane][1];
          staging_q[lane].flag0 <= flags_q[fetch_row_q][lane][0];
        end
      end
      if (fetch_data_q) begin
        for (int step = 0; step < IN_STEPS; step++) begin
          if (fetch_data_step_q == STEP_W'(step)) begin
            for (int macro = 0; macro < IN_MACROS; macro++) begin
              staging_q[step*IN_MACROS+macro].towers <= in_rdata[macro];
            end
          end
        end
      end
    end
  end

  assign spy_grid_lanes = staging_q;

  // ==========================================================================
  // Input spy RAMs
  // ==========================================================================
  // The command lane is split into macro and step by compares, since 36 / 9
  // leaves only four steps.
  logic [       STEP_W-1:0] cmd_new_step;
  logic [  MACRO_IDX_W-1:0] cmd_new_macro;
  logic [  MACRO_IDX_W-1:0] cmd_macro_q;
  logic [CAL_LANE_BITS-1:0] buf_towers;

  always_comb begin
    cmd_new_step  = '0;
    cmd_new_macro = MACRO_IDX_W'(cmd_new.lane);
    for (int step = 1; step < IN_STEPS; step++) begin
      if (cmd_new.lane >= CAL_LANE_IDX_W'(step * IN_MACROS)) begin
        cmd_new_step  = STEP_W'(step);
        cmd_new_macro = MACRO_IDX_W'(cmd_new.lane - CAL_LANE_IDX_W'(step * IN_MACROS));
      end
    end
  end

  assign buf_towers = buf_q[TOWER_WORDS-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_macro_q <= '0;
    end else if (cmd_in_go) begin
      cmd_macro_q <= cmd_new_macro;
    end
  end

  for (genvar macro = 0; macro < IN_MACROS; macro++) begin : g_in_ram
    logic                     ram_en;
    logic                     ram_we;
    logic [IN_RAM_ADDR_W-1:0] ram_addr;
    logic [CAL_LANE_BITS-1:0] ram_wdata;

    always_comb begin
      ram_en    = 1'b0;
      ram_we    = 1'b0;
      ram_addr  = '0;
      ram_wdata = '0;
      if (row_write_q) begin
        ram_en   = 1'b1;
        ram_we   = 1'b1;
        ram_addr = {write_row_q, write_step_q};
        for (int step = 0; step < IN_STEPS; step++) begin
          if (write_step_q == STEP_W'(step)) begin
            ram_wdata = staging_q[step*IN_MACROS+macro].towers;
          end
        end
      end else if (fetch_read) begin
        ram_en   = 1'b1;
        ram_addr = {fetch_row_q, fetch_step_q};
      end else if (cmd_in_go && (cmd_new_macro == MACRO_IDX_W'(macro))) begin
        ram_en    = 1'b1;
        ram_we    = cmd_new.write;
        ram_addr  = {cmd_new_row, cmd_new_step};
        ram_wdata = buf_towers;
      end
    end

    vmt_ram_sp #(
        .DEPTH(IN_RAM_DEPTH),
        .WIDTH(CAL_LANE_BITS),
        .MACRO("64x256"),
        .HOLD (1'b0)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(in_rdata[macro])
    );
  end

  // ==========================================================================
  // Output spy RAMs
  // ==========================================================================
  logic [      CAL_ID_W-1:0]                 out_row_q;
  logic                                      beat_write;
  logic [CAL_BEAT_IDX_W-1:0]                 beat_index;
  logic [      CAL_ID_W-1:0]                 beat_row;
  logic [     CAL_BEATS-1:0][CAL_BEAT_W-1:0] out_rdata;

  assign beat_index = frm_first ? '0 : out_beat_q;
  assign beat_row   = frm_first ? frm_data[CAL_ID_W-1:0] : out_row_q;
  assign beat_write = frm_valid && (frm_first ? admit_head : out_record_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat_q   <= '0;
      out_row_q    <= '0;
      out_record_q <= 1'b0;
    end else if (frm_valid) begin
      out_beat_q <= beat_index + CAL_BEAT_IDX_W'(1);
      if (frm_first) begin
        out_row_q    <= frm_data[CAL_ID_W-1:0];
        out_record_q <= admit_head;
      end else if (out_beat_q == LAST_BEAT) begin
        out_record_q <= 1'b0;
      end
    end
  end

  for (genvar beat = 0; beat < CAL_BEATS; beat++) begin : g_out_ram
    logic                  ram_en;
    logic                  ram_we;
    logic [  CAL_ID_W-1:0] ram_addr;
    logic [CAL_BEAT_W-1:0] ram_wdata;

    always_comb begin
      ram_en    = 1'b0;
      ram_we    = 1'b0;
      ram_addr  = '0;
      ram_wdata = '0;
      if (beat_write && (beat_index == CAL_BEAT_IDX_W'(beat))) begin
        ram_en    = 1'b1;
        ram_we    = 1'b1;
        ram_addr  = beat_row;
        ram_wdata = frm_data;
      end else if (cmd_out_go) begin
        ram_en    = 1'b1;
        ram_we    = cmd_new.write;
        ram_addr  = cmd_new.row;
        ram_wdata = {buf_q[2*beat+1], buf_q[2*beat]};
      end
    end

    vmt_ram_sp #(
        .DEPTH(CAL_NUM_IDS),
        .WIDTH(CAL_BEAT_W),
        .MACRO("128x64"),
        .HOLD (1'b0)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(out_rdata[beat])
    );
  end

  // ==========================================================================
  // Buffer fills
  // ==========================================================================
  // An input row read fills the buffer in the cycle after the command, the
  // towers from the macro that was read. Its flags are taken in the command
  // cycle to keep the wide flag select off the buffer's load path. No flag
  // write lands in between, because a command is refused while a row is
  // written and no command follows another in the next cycle.
  logic [              1:0] cmd_new_flags;
  logic [              1:0] cmd_flags_q;
  logic [CAL_LANE_BITS-1:0] cmd_towers;

  always_comb begin
    cmd_new_flags = '0;
    for (int lane = 0; lane < CAL_LANES; lane++) begin
      if (cmd_new.lane == CAL_LANE_IDX_W'(lane)) begin
        cmd_new_flags = flags_q[cmd_new_row][lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_in_go) begin
      cmd_flags_q <= cmd_new_flags;
    end
  end

  always_comb begin
    cmd_towers = '0;
    for (int macro = 0; macro < IN_MACROS; macro++) begin
      if (cmd_macro_q == MACRO_IDX_W'(macro)) begin
        cmd_towers = in_rdata[macro];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_q <= '0;
    end else begin
      for (int word = 0; word < CAL_SPY_BUF_WORDS; word++) begin
        if (buf_write && (regs_spy_req.addr == CAL_SPY_ADDR_W'(word))) begin
          buf_q[word] <= regs_spy_req.data;
        end
      end
      if (in_cmd_read_q) begin
        for (int word = 0; word < TOWER_WORDS; word++) begin
          buf_q[word] <= cmd_towers[word*WORD_W+:WORD_W];
        end
        buf_q[BUF_FLAGS]  <= WORD_W'(cmd_flags_q);
        buf_q[BUF_STATUS] <= WORD_W'(status_q[cmd_row]);
        for (int word = BUF_STATUS + 1; word < CAL_SPY_BUF_WORDS; word++) begin
          buf_q[word] <= '0;
        end
      end
      if (out_cmd_read_q) begin
        for (int beat = 0; beat < CAL_BEATS; beat++) begin
          buf_q[2*beat]   <= out_rdata[beat][WORD_W-1:0];
          buf_q[2*beat+1] <= out_rdata[beat][CAL_BEAT_W-1:WORD_W];
        end
      end
    end
  end

endmodule
