// ============================================================================
// vmt_decision_formal.sv
// Four-slot decision builder under proof
// ============================================================================

module vmt_decision_formal
  import vmt_pkg::*;
#(
    parameter int unsigned NUM_RING  = 4,
    parameter int unsigned RING_ID_W = 2
) (
    input logic                            clk,
    // The assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic                            rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic        [         TS_W-1:0] now,
    input cfg_bank_t   [              1:0] regs_dec_cfg_bank,
    input logic                            align_dec_valid,
    input xing_t                           align_dec_xing,
    input logic                            disp_dec_count_valid,
    input count_word_t                     disp_dec_count,
    input logic                            pool_dec_valid,
    input result_t                         pool_dec_result,
    input logic        [     NUM_RING-1:0] gath_dec_mismatch,
    input logic        [NUM_REQ_LANES-1:0] gath_dec_late,
    input logic        [     NUM_RING-1:0] gath_dec_waiting,
    input logic        [     CAND_N_W-1:0] plan_n
);

  localparam int unsigned QUEUE_DEPTH = NUM_RING;

  logic                      dec_valid;
  dec_word_t                 dec_data;
  logic      [ NUM_RING-1:0] dec_all_open;
  logic                      dec_disp_close_valid;
  logic      [RING_ID_W-1:0] dec_disp_close_id;
  logic                      dec_all_abort_valid;
  logic      [RING_ID_W-1:0] dec_all_abort_id;
  logic      [          1:0] dec_regs_bank_busy;
  logic      [          1:0] dec_regs_lut_busy;
  logic                      dec_spy_row_valid;
  // The record bit is not part of the proof.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      dec_spy_row_record;
  /* verilator lint_on UNUSEDSIGNAL */
  out_row_t                  dec_spy_row;

  vmt_decision #(
      .NUM_RING (NUM_RING),
      .RING_ID_W(RING_ID_W)
  ) u_decision (
      .clk                 (clk),
      .rst_n               (rst_n),
      .now                 (now),
      .regs_dec_cfg_bank   (regs_dec_cfg_bank),
      .align_dec_valid     (align_dec_valid),
      .align_dec_xing      (align_dec_xing),
      .disp_dec_count_valid(disp_dec_count_valid),
      .disp_dec_count      (disp_dec_count),
      .pool_dec_valid      (pool_dec_valid),
      .pool_dec_result     (pool_dec_result),
      .gath_dec_mismatch   (gath_dec_mismatch),
      .gath_dec_late       (gath_dec_late),
      .gath_dec_waiting    (gath_dec_waiting),
      .dec_valid           (dec_valid),
      .dec_data            (dec_data),
      .dec_all_open        (dec_all_open),
      .dec_disp_close_valid(dec_disp_close_valid),
      .dec_disp_close_id   (dec_disp_close_id),
      .dec_all_abort_valid (dec_all_abort_valid),
      .dec_all_abort_id    (dec_all_abort_id),
      .dec_regs_bank_busy  (dec_regs_bank_busy),
      .dec_regs_lut_busy   (dec_regs_lut_busy),
      .dec_spy_row_valid   (dec_spy_row_valid),
      .dec_spy_row_record  (dec_spy_row_record),
      .dec_spy_row         (dec_spy_row)
  );

  vmt_decision_props #(
      .NUM_RING   (NUM_RING),
      .RING_ID_W  (RING_ID_W),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_props (
      .clk                 (clk),
      .rst_n               (rst_n),
      .now                 (now),
      .regs_dec_cfg_bank   (regs_dec_cfg_bank),
      .align_dec_valid     (align_dec_valid),
      .align_dec_xing      (align_dec_xing),
      .disp_dec_count_valid(disp_dec_count_valid),
      .disp_dec_count      (disp_dec_count),
      .pool_dec_valid      (pool_dec_valid),
      .pool_dec_result     (pool_dec_result),
      .plan_n              (plan_n),
      .dec_valid           (dec_valid),
      .dec_data            (dec_data),
      .dec_all_open        (dec_all_open),
      .dec_disp_close_valid(dec_disp_close_valid),
      .dec_disp_close_id   (dec_disp_close_id),
      .dec_all_abort_valid (dec_all_abort_valid),
      .dec_all_abort_id    (dec_all_abort_id),
      .dec_regs_bank_busy  (dec_regs_bank_busy),
      .dec_regs_lut_busy   (dec_regs_lut_busy),
      .dec_spy_row_valid   (dec_spy_row_valid),
      .dec_spy_row         (dec_spy_row),
      .ring_count          (u_decision.ring_count),
      .ring_results        (u_decision.ring_results),
      .ring_tags           (u_decision.ring_tags),
      .queue_entries       (u_decision.u_queue.entries),
      .queue_read_ptr      (u_decision.u_queue.read_ptr),
      .queue_write_ptr     (u_decision.u_queue.write_ptr),
      .queue_level         (u_decision.u_queue.level),
      .queue_head_valid    (u_decision.queue_head_valid),
      .queue_head_time     (u_decision.queue_head_time),
      .queue_head_due      (u_decision.queue_head_due),
      .due_valid_s1        (u_decision.due_valid_s1),
      .due_slot_s1         (u_decision.due_slot_s1),
      .due_valid_s2        (u_decision.due_valid_s2),
      .due_slot_s2         (u_decision.due_slot_s2),
      .due_timeout_s2      (u_decision.due_timeout_s2),
      .due_valid_s3        (u_decision.due_valid_s3),
      .due_slot_s3         (u_decision.due_slot_s3),
      .due_timeout_s3      (u_decision.due_timeout_s3),
      .valid_s4            (u_decision.valid_s4),
      .gather_slot         (u_decision.gather_s4.slot),
      .gather_timeout      (u_decision.gather_s4.timeout),
      .gather_seen         (u_decision.gather_s4.count.seen),
      .gather_n            (u_decision.gather_s4.count.n),
      .gather_results      (u_decision.gather_s4.results),
      .gather_bank         (u_decision.gather_s4.tags.bank),
      .gather_lut_bank     (u_decision.gather_s4.tags.lut_bank),
      .valid_s5            (u_decision.valid_s5),
      .judge_slot          (u_decision.judge_s5.slot),
      .judge_timeout       (u_decision.judge_s5.flags[FLAG_TIMEOUT]),
      .judge_seen          (u_decision.judge_s5.count.seen),
      .judge_n             (u_decision.judge_s5.count.n),
      .judge_results       (u_decision.judge_s5.results),
      .judge_bank          (u_decision.judge_s5.tags.bank),
      .judge_lut_bank      (u_decision.judge_s5.tags.lut_bank),
      .out_bank            (u_decision.out_bank),
      .out_lut_bank        (u_decision.out_lut_bank),
      .bank_dec            (u_decision.bank_dec),
      .lut_dec             (u_decision.lut_dec),
      .bank_inflight       (u_decision.bank_inflight),
      .lut_inflight        (u_decision.lut_inflight)
  );

endmodule
