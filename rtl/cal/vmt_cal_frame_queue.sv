// ============================================================================
// vmt_cal_frame_queue.sv
// Frame queue in RAM with a head register
// ============================================================================

module vmt_cal_frame_queue
  import vmt_cal_pkg::*;
#(
    parameter  int unsigned PAYLOAD_W = 256,
    parameter  int unsigned DEPTH     = CAL_QUEUE_DEPTH,
    parameter  int unsigned TS_W      = CAL_TS_W,
    localparam int unsigned ADDR_W    = $clog2(DEPTH),
    localparam int unsigned LEVEL_W   = $clog2(DEPTH + 1)
) (
    input logic            clk,
    input logic            rst_n,
    input logic [TS_W-1:0] stamp,

    input logic                 write,
    input logic [     TS_W-1:0] write_release,
    input logic [PAYLOAD_W-1:0] write_payload,

    output logic                 head_valid,
    output logic [     TS_W-1:0] head_release,
    output logic [PAYLOAD_W-1:0] head_payload,
    output logic                 head_start,
    output logic                 fetch,
    output logic [  LEVEL_W-1:0] level
);

  localparam int unsigned ENTRY_W = TS_W + PAYLOAD_W;
  localparam logic [LEVEL_W-1:0] LEVEL_NONE = '0;

  // ==========================================================================
  // Pointers and level
  // ==========================================================================
  // The level counts the entries in the RAM, so the frame in the head
  // register is not part of it.
  logic [ ADDR_W-1:0] write_ptr_q;
  logic [ ADDR_W-1:0] read_ptr_q;
  logic [LEVEL_W-1:0] level_q;
  logic               fetch_q;

  assign level = level_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (write) begin
      write_ptr_q <= write_ptr_q + ADDR_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
    end else if (fetch) begin
      read_ptr_q <= read_ptr_q + ADDR_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (write != fetch) begin
      level_q <= write ? level_q + LEVEL_W'(1) : level_q - LEVEL_W'(1);
    end
  end

  // ==========================================================================
  // Head fetch
  // ==========================================================================
  // The write of a crossing has a fixed cycle, so the head read gives way to
  // it and goes one cycle later. The head register is free again from the
  // cycle after its frame starts, and the next frame starts six cycles later
  // at the earliest, so the delay never makes a frame late.
  logic head_due_q;

  assign head_start = head_valid && head_due_q;
  assign fetch = (level_q != LEVEL_NONE) && !write && !fetch_q && (!head_valid || head_start);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q <= 1'b0;
    end else begin
      fetch_q <= fetch;
    end
  end

  // ==========================================================================
  // RAM
  // ==========================================================================
  logic [ENTRY_W-1:0] ram_rdata;

  vmt_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W),
      .MACRO("64x256"),
      .HOLD (1'b0)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (write || fetch),
      .we   (write),
      .addr (write ? write_ptr_q : read_ptr_q),
      .wdata({write_release, write_payload}),
      .rdata(ram_rdata)
  );

  // ==========================================================================
  // Head register
  // ==========================================================================
  // The release compare is taken one cycle ahead, against the release that
  // the head holds in the next cycle and the stamp two ahead, so that the
  // stamp increment and the compare stay off the fetch and level logic.
  logic [TS_W-1:0] next_release;
  logic [TS_W-1:0] stamp_ahead;

  assign next_release = fetch_q ? ram_rdata[ENTRY_W-1-:TS_W] : head_release;
  assign stamp_ahead  = stamp + TS_W'(2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_due_q <= 1'b0;
    end else begin
      head_due_q <= (next_release == stamp_ahead);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (fetch_q || head_start) begin
      head_valid <= fetch_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_release <= '0;
      head_payload <= '0;
    end else if (fetch_q) begin
      {head_release, head_payload} <= ram_rdata;
    end
  end

endmodule
