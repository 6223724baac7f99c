// ============================================================================
// scd_train.v : per-rank training engine
// ============================================================================
`include "scd_defs.vh"

module scd_train #(
    parameter RANKS = 2
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire [`SCD_CFG_TIM_W-1:0]            cfg_tim,
    /* verilator lint_off UNUSEDSIGNAL */  // DFI timing is not needed by training
    input  wire [`SCD_CFG_DFI_W-1:0]            cfg_dfi,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`SCD_CFG_MR_W-1:0]             cfg_mr,
    input  wire [`SCD_FEAT_W-1:0]               cfg_feat,
    input  wire                                 init_done,
    input  wire                                 train_start,
    input  wire [RANKS-1:0]                     maint_abort,
    input  wire [RANKS-1:0]                     train_restart,

    // slot bus
    input  wire [`SCD_PHASES-1:0]               slot_valid,
    input  wire [`SCD_PHASES*`SCD_CMD_W-1:0]    slot_cmd,
    input  wire [`SCD_PHASES-1:0]               slot_rank,
    input  wire [`SCD_PHASES*`SCD_SRC_W-1:0]    slot_src,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`SCD_PHASES*`SCD_TAG_W-1:0]    slot_tag,
    /* verilator lint_on UNUSEDSIGNAL */

    // maintenance reads
    input  wire                                 mrd_valid,
    input  wire [`SCD_SRC_W-1:0]                mrd_src,
    input  wire [`SCD_BURST_W-1:0]              mrd_data,
    input  wire [`SCD_BURST_MASK_W-1:0]         mrd_dbi_n,

    // maintenance port
    output wire                                 m_mnt_valid,
    output wire [`SCD_CMD_W-1:0]                m_mnt_cmd,
    output wire                                 m_mnt_rank,
    output wire [`SCD_BG_W-1:0]                 m_mnt_bg,
    output wire [`SCD_BA_W-1:0]                 m_mnt_ba,
    output wire [`SCD_DRAM_ADDR_W-1:0]          m_mnt_addr,
    output wire [`SCD_TAG_W-1:0]                m_mnt_tag,
    input  wire                                 m_mnt_ready,

    // training write data
    output wire [`SCD_BURST_W-1:0]              trn_wdata,
    output wire [`SCD_DQ_BYTES-1:0]             trn_pda_mask,

    // PHY tap and capture ports
    output wire                                 m_tap_valid,
    input  wire                                 m_tap_ready,
    output wire                                 m_tap_rank,
    output wire [3:0]                           m_tap_lane,
    output wire [3:0]                           m_tap_bit,
    output wire [2:0]                           m_tap_kind,
    output wire [7:0]                           m_tap_value,
    output wire                                 m_cap_req,
    output wire                                 m_cap_rank,
    output wire [2:0]                           m_cap_kind,
    input  wire                                 m_cap_valid,
    input  wire [`SCD_DQ_W-1:0]                 m_cap_dq,
    input  wire [`SCD_DQ_BYTES-1:0]             m_cap_dqs,

    // registers
    input  wire                                 trn_reg_wr,
    input  wire [`SCD_APB_ADDR_W-1:0]           xreg_addr,
    input  wire [31:0]                          xreg_wdata,
    output wire [31:0]                          trn_reg_rdata,
    output wire                                 trn_reg_hit,

    // status
    output wire                                 train_done,
    output wire                                 train_busy,
    output wire [RANKS-1:0]                     train_hold,
    output wire                                 int_train_fail
);

  localparam LANES = `SCD_DQ_BYTES;
  localparam BITS = `SCD_DQ_W;
  localparam BEATS = `SCD_BEATS;

  // ==========================================================================
  // Registers
  // ==========================================================================
  wire [             1:0] rank_en;
  wire [             3:0] step_en;
  wire [             1:0] apply_req;
  wire [             1:0] apply_taken;
  wire [            31:0] cfg0;
  wire [            31:0] cfg1;
  wire [            31:0] cfg2;
  wire [            31:0] wait0;
  wire [            31:0] wait1;
  wire [             7:0] pattern;
  wire [            31:0] wpat;
  wire                    result_rank;
  wire [             1:0] result_step;
  wire [             1:0] lane_wr_field;
  wire [             1:0] rd_field;
  wire                    rd_rdq;
  wire [             6:0] rd_index;
  wire [             7:0] rd_value;
  wire                    fail_clear;
  wire                    fail_wr;
  wire [       LANES-1:0] lane_wr_mask;
  wire [     LANES*8-1:0] lane_wr_value;
  wire [        BITS-1:0] rdq_wr_mask;
  wire [      BITS*8-1:0] rdq_wr_value;
  wire [       LANES-1:0] lane_newly;
  wire [       LANES-1:0] lane_pending;
  wire [     LANES*3-1:0] lane_code;

  scd_train_regs #(
      .RANKS(RANKS)
  ) u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .trn_reg_wr   (trn_reg_wr),
      .xreg_addr    (xreg_addr),
      .xreg_wdata   (xreg_wdata),
      .trn_reg_rdata(trn_reg_rdata),
      .trn_reg_hit  (trn_reg_hit),
      .rank_en_reg  (rank_en),
      .step_en_reg  (step_en),
      .apply_reg    (apply_req),
      .apply_taken  (apply_taken),
      .cfg0_reg     (cfg0),
      .cfg1_reg     (cfg1),
      .cfg2_reg     (cfg2),
      .wait0_reg    (wait0),
      .wait1_reg    (wait1),
      .pattern_reg  (pattern),
      .wpat_reg     (wpat),
      .res_rank     (result_rank),
      .lane_wr_mask (lane_wr_mask),
      .lane_wr_field(lane_wr_field),
      .lane_wr_value(lane_wr_value),
      .rdq_wr_mask  (rdq_wr_mask),
      .rdq_wr_value (rdq_wr_value),
      .rd_rank      (result_rank),
      .rd_field     (rd_field),
      .rd_rdq       (rd_rdq),
      .rd_index     (rd_index),
      .rd_value     (rd_value),
      .fail_clear   (fail_clear),
      .fail_wr      (fail_wr),
      .fail_step    (result_step),
      .fail_mask    (lane_pending),
      .fail_code    (lane_code),
      .stat_busy    (train_busy),
      .stat_done    (train_done),
      .stat_step    (result_step),
      .stat_rank    (result_rank)
  );

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  wire       sweep_clear;
  wire       sample_valid;
  wire       decide;
  wire       sweep_end;
  wire       accept_clear;
  wire [7:0] point;
  wire [7:0] first_point;
  wire [7:0] last_point;
  wire [7:0] step_min;

  scd_train_seq #(
      .RANKS(RANKS)
  ) u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_tim       (cfg_tim),
      .cfg_mr        (cfg_mr),
      .cfg_feat      (cfg_feat),
      .init_done     (init_done),
      .train_start   (train_start),
      .maint_abort   (maint_abort),
      .train_restart (train_restart),
      .slot_valid    (slot_valid),
      .slot_cmd      (slot_cmd),
      .slot_rank     (slot_rank),
      .slot_src      (slot_src),
      .mrd_valid     (mrd_valid),
      .mrd_src       (mrd_src),
      .m_mnt_valid   (m_mnt_valid),
      .m_mnt_cmd     (m_mnt_cmd),
      .m_mnt_rank    (m_mnt_rank),
      .m_mnt_bg      (m_mnt_bg),
      .m_mnt_ba      (m_mnt_ba),
      .m_mnt_addr    (m_mnt_addr),
      .m_mnt_tag     (m_mnt_tag),
      .m_mnt_ready   (m_mnt_ready),
      .trn_pda_mask  (trn_pda_mask),
      .m_tap_valid   (m_tap_valid),
      .m_tap_ready   (m_tap_ready),
      .m_tap_rank    (m_tap_rank),
      .m_tap_lane    (m_tap_lane),
      .m_tap_bit     (m_tap_bit),
      .m_tap_kind    (m_tap_kind),
      .m_tap_value   (m_tap_value),
      .m_cap_req     (m_cap_req),
      .m_cap_rank    (m_cap_rank),
      .m_cap_kind    (m_cap_kind),
      .m_cap_valid   (m_cap_valid),
      .rank_en       (rank_en),
      .step_en       (step_en),
      .apply_req     (apply_req),
      .apply_taken   (apply_taken),
      .cfg0          (cfg0),
      .cfg1          (cfg1),
      .cfg2          (cfg2),
      .wait0         (wait0),
      .wait1         (wait1),
      .result_rank   (result_rank),
      .result_step   (result_step),
      .lane_wr_field (lane_wr_field),
      .rd_field      (rd_field),
      .rd_rdq        (rd_rdq),
      .rd_index      (rd_index),
      .rd_value      (rd_value),
      .fail_clear    (fail_clear),
      .fail_wr       (fail_wr),
      .sweep_clear   (sweep_clear),
      .sample_valid  (sample_valid),
      .decide        (decide),
      .sweep_end     (sweep_end),
      .accept_clear  (accept_clear),
      .point         (point),
      .first_point   (first_point),
      .last_point    (last_point),
      .step_min      (step_min),
      .lane_newly    (lane_newly),
      .lane_pending  (lane_pending),
      .train_done    (train_done),
      .train_busy    (train_busy),
      .train_hold    (train_hold),
      .int_train_fail(int_train_fail)
  );

  // ==========================================================================
  // Sweep
  // ==========================================================================
  scd_train_sweep u_sweep (
      .clk          (clk),
      .rst_n        (rst_n),
      .step         (result_step),
      .sweep_clear  (sweep_clear),
      .sample_valid (sample_valid),
      .decide       (decide),
      .point        (point),
      .first_point  (first_point),
      .last_point   (last_point),
      .samples      (cfg0[3:0]),
      .toggle_gap   (cfg0[27:24]),
      .min_width    (step_min),
      .sweep_end    (sweep_end),
      .accept_clear (accept_clear),
      .pattern      (pattern),
      .wpat         (wpat),
      .mrd_data     (mrd_data),
      .mrd_dbi_n    (mrd_dbi_n),
      .cap_dq       (m_cap_dq),
      .cap_dqs      (m_cap_dqs),
      .lane_wr_mask (lane_wr_mask),
      .lane_wr_value(lane_wr_value),
      .rdq_wr_mask  (rdq_wr_mask),
      .rdq_wr_value (rdq_wr_value),
      .lane_newly   (lane_newly),
      .lane_pending (lane_pending),
      .lane_code    (lane_code)
  );

  // ==========================================================================
  // Training write data
  // ==========================================================================
  genvar beat;
  generate
    for (beat = 0; beat < BEATS; beat = beat + 1) begin : g_wdata
      assign trn_wdata[beat*BITS+:BITS] = {LANES{wpat[(beat%4)*8+:8]}};
    end
  endgenerate

endmodule
