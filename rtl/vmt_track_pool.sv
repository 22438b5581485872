// ============================================================================
// vmt_track_pool.sv
// Tracking pool, eight engines and the pT table
// ============================================================================

module vmt_track_pool
  import vmt_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES
) (
    input logic clk,
    input logic rst_n,

    // configuration and pT table writes
    input cfg_bank_t [1:0] regs_pool_cfg_bank,
    input pt_wr_t          regs_pool_pt_wr,

    // candidates from the gatherer
    input  logic      gath_pool_valid,
    input  eng_cand_t gath_pool_cand,
    output logic      pool_gath_ready,

    // abort broadcast
    input logic            dec_pool_abort_valid,
    input logic [ID_W-1:0] dec_pool_abort_id,

    // results
    output logic    pool_dec_valid,
    output result_t pool_dec_result
);

  localparam int unsigned COPIES = ENGINES / 2;

  // ==========================================================================
  // Cycle parity
  // ==========================================================================
  logic phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= 1'b0;
    end else begin
      phase <= !phase;
    end
  end

  // ==========================================================================
  // Load into the lowest free engine
  // ==========================================================================
  // A candidate of a crossing aborted in this or the previous cycle is taken
  // and dropped, because the gatherer may still present it until the abort
  // has reached its slots.
  logic      [ENGINES-1:0] eng_pool_busy;
  logic      [ENGINES-1:0] load_target;
  logic      [ENGINES-1:0] pool_eng_load;
  logic                    load_take;
  logic                    load_drop;
  logic                    abort_valid_s1;
  logic      [   ID_W-1:0] abort_id_s1;
  // only the field registers of the bank are used here
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_bank_t               load_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    load_target = '0;
    for (int eng = ENGINES - 1; eng >= 0; eng--) begin
      if (!eng_pool_busy[eng]) begin
        load_target = '0;
        load_target[eng] = 1'b1;
      end
    end
  end

  // Loads are refused while the pool is in reset and in the cycle after.
  logic pool_live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_live_q <= 1'b0;
    end else begin
      pool_live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_valid_s1 <= 1'b0;
      abort_id_s1    <= '0;
    end else begin
      abort_valid_s1 <= dec_pool_abort_valid;
      if (dec_pool_abort_valid) begin
        abort_id_s1 <= dec_pool_abort_id;
      end
    end
  end

  assign pool_gath_ready = pool_live_q && !(&eng_pool_busy);
  assign load_drop = (dec_pool_abort_valid && (dec_pool_abort_id == gath_pool_cand.id))
                   || (abort_valid_s1 && (abort_id_s1 == gath_pool_cand.id));
  assign load_take = gath_pool_valid && pool_gath_ready && !load_drop;
  assign pool_eng_load = load_take ? load_target : '0;
  assign load_cfg = regs_pool_cfg_bank[gath_pool_cand.bank];

  // ==========================================================================
  // Engines
  // ==========================================================================
  logic    [ENGINES-1:0]               eng_lut_valid;
  logic    [ENGINES-1:0]               eng_lut_bank;
  logic    [ENGINES-1:0][PT_IDX_W-1:0] eng_lut_index;
  logic    [ COPIES-1:0][    PT_W-1:0] lut_eng_pt;
  logic    [ENGINES-1:0]               eng_pool_result_valid;
  result_t [ENGINES-1:0]               eng_pool_result;
  logic    [ENGINES-1:0]               pool_eng_grant;

  for (genvar eng = 0; eng < ENGINES; eng++) begin : g_eng
    vmt_track_engine #(
        .LOOKUP_PHASE(1'(eng % 2))
    ) u_engine (
        .clk                  (clk),
        .rst_n                (rst_n),
        .pool_eng_load        (pool_eng_load[eng]),
        .pool_eng_cand        (gath_pool_cand),
        .pool_eng_foi_x       (load_cfg.foi_x),
        .pool_eng_foi_y       (load_cfg.foi_y),
        .eng_pool_busy        (eng_pool_busy[eng]),
        .pool_eng_phase       (phase),
        .eng_lut_valid        (eng_lut_valid[eng]),
        .eng_lut_bank         (eng_lut_bank[eng]),
        .eng_lut_index        (eng_lut_index[eng]),
        .lut_eng_pt           (lut_eng_pt[eng/2]),
        .dec_eng_abort_valid  (dec_pool_abort_valid),
        .dec_eng_abort_id     (dec_pool_abort_id),
        .eng_pool_result_valid(eng_pool_result_valid[eng]),
        .eng_pool_result      (eng_pool_result[eng]),
        .pool_eng_grant       (pool_eng_grant[eng])
    );
  end

  // ==========================================================================
  // pT table
  // ==========================================================================
  vmt_pt_lut #(
      .ENGINES(ENGINES)
  ) u_pt_lut (
      .clk           (clk),
      .rst_n         (rst_n),
      .pool_lut_phase(phase),
      .eng_lut_valid (eng_lut_valid),
      .eng_lut_bank  (eng_lut_bank),
      .eng_lut_index (eng_lut_index),
      .regs_lut_wr   (regs_pool_pt_wr),
      .lut_eng_pt    (lut_eng_pt)
  );

  // ==========================================================================
  // Result arbitration, oldest load first
  // ==========================================================================
  // Oldest-first keeps every result within the longest engine latency of its
  // load: a younger result never delays an older one, and at most one load
  // per cycle bounds the older results ahead of it.
  logic [ENGINES-1:0][ENGINES-1:0] older;  // older[i][j]: i loaded before j

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ENGINES; i++) begin
        for (int j = 0; j < ENGINES; j++) begin
          older[i][j] <= (i < j);
        end
      end
    end else if (load_take) begin
      for (int i = 0; i < ENGINES; i++) begin
        for (int j = 0; j < ENGINES; j++) begin
          if (load_target[i] && (i != j)) begin
            older[i][j] <= 1'b0;
          end else if (load_target[j] && (i != j)) begin
            older[i][j] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < ENGINES; i++) begin
      pool_eng_grant[i] = eng_pool_result_valid[i];
      for (int j = 0; j < ENGINES; j++) begin
        if ((i != j) && eng_pool_result_valid[j] && !older[i][j]) begin
          pool_eng_grant[i] = 1'b0;
        end
      end
    end
  end

  result_t grant_result;

  always_comb begin
    grant_result = '0;
    for (int eng = 0; eng < ENGINES; eng++) begin
      if (pool_eng_grant[eng]) begin
        grant_result = grant_result | eng_pool_result[eng];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_dec_valid  <= 1'b0;
      pool_dec_result <= '0;
    end else begin
      pool_dec_valid <= |pool_eng_grant;
      if (|pool_eng_grant) begin
        pool_dec_result <= grant_result;
      end
    end
  end

endmodule
