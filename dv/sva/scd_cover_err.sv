// ============================================================================
// scd_cover_err.sv : alert, replay and read recovery cover points
// ============================================================================
`include "scd_defs.vh"

module scd_cover_err #(
    parameter int RANKS = 2
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [`SCD_PHASES-1:0]                  alert_n,
    input logic [`SCD_PHASES-1:0]                  slot_valid,
    input logic [`SCD_PHASES*`SCD_CMD_W-1:0]       slot_cmd,
    input logic [`SCD_PHASES-1:0]                  slot_rank,
    input logic [`SCD_PHASES*`SCD_BG_W-1:0]        slot_bg,
    input logic [`SCD_PHASES*`SCD_BA_W-1:0]        slot_ba,
    input logic [`SCD_PHASES*`SCD_DRAM_ADDR_W-1:0] slot_addr,
    input logic [`SCD_PHASES*`SCD_SRC_W-1:0]       slot_src,
    input logic                                    rb_valid,
    input logic                                    rb_rd_all,
    input logic                                    rb_wr_en,
    input logic                                    rd_fault_valid,
    input logic                                    init_redo_valid,
    input logic [RANKS-1:0]                        train_restart,
    input logic [RANKS-1:0]                        drift_restart,
    input logic                                    int_par_replay,
    input logic                                    int_crc_replay,
    input logic                                    int_replay_limit,
    input logic                                    int_alert_stuck,
    input logic                                    int_rd_fatal
);
  localparam int PH = `SCD_PHASES;
  localparam int CW = `SCD_CMD_W;
  localparam int AW = `SCD_DRAM_ADDR_W;
  localparam int SW = `SCD_SRC_W;

  // an alert this soon after a read-to-write turn belongs to the turn
  localparam longint TURN_GAP = 32;
  // a REF this soon after that alert was due while it was raised
  localparam longint REF_GAP  = 512;

  // ==========================================================================
  // Slot bus decode
  // ==========================================================================
  bit ref_now, rd_now, wr_now, vref_entry;

  always_comb begin
    ref_now    = 0;
    rd_now     = 0;
    wr_now     = 0;
    vref_entry = 0;
    for (int p = 0; p < PH; p++) begin
      if (slot_valid[p]) begin
        case (slot_cmd[p*CW+:CW])
          `SCD_CMD_REF: ref_now = 1;
          `SCD_CMD_RD, `SCD_CMD_RDA: rd_now = 1;
          `SCD_CMD_WR, `SCD_CMD_WRA: wr_now = 1;
          `SCD_CMD_MRS:
          if (slot_src[p*SW+:SW] == `SCD_SRC_TRAIN && slot_bg[p*`SCD_BG_W] &&
              slot_ba[p*`SCD_BA_W+:`SCD_BA_W] == 2'd2 && slot_addr[p*AW+7])
            vref_entry = 1;
          default: ;
        endcase
      end
    end
  end

  // ==========================================================================
  // Alert after a read-to-write turn
  // ==========================================================================
  longint now, turn_time, turn_alert_time;
  bit     last_read, alert_low_q, turn_alert_seen;

  wire alert_low  = alert_n != '1;
  wire alert_fall = alert_low && !alert_low_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      now             <= 0;
      turn_time       <= -1000;
      turn_alert_time <= -1000;
      last_read       <= 0;
      alert_low_q     <= 0;
      turn_alert_seen <= 0;
    end else begin
      now         <= now + 1;
      alert_low_q <= alert_low;
      if (wr_now && last_read) turn_time <= now;
      if (rd_now) last_read <= 1;
      else if (wr_now) last_read <= 0;
      if (alert_fall && now - turn_time <= TURN_GAP) begin
        turn_alert_seen <= 1;
        turn_alert_time <= now;
      end
    end
  end

  // ==========================================================================
  // Alerts and replay
  // ==========================================================================
  cover_err_parity_replay: cover property (@(posedge clk) disable iff (!rst_n) int_par_replay);
  cover_err_crc_replay: cover property (@(posedge clk) disable iff (!rst_n) int_crc_replay);
  cover_err_write_rollback: cover property (@(posedge clk) disable iff (!rst_n) rb_valid && rb_wr_en);
  cover_err_replay_limit: cover property (@(posedge clk) disable iff (!rst_n) int_replay_limit);
  cover_err_alert_stuck: cover property (@(posedge clk) disable iff (!rst_n) int_alert_stuck);
  cover_err_init_mrs_parity: cover property (@(posedge clk) disable iff (!rst_n) init_redo_valid);
  cover_err_alert_rtw_refresh: cover property (@(posedge clk) disable iff (!rst_n)
                                               ref_now && turn_alert_seen && now - turn_alert_time <= REF_GAP);
  cover_err_train_restart: cover property (@(posedge clk) disable iff (!rst_n) |train_restart);
  cover_err_drift_restart: cover property (@(posedge clk) disable iff (!rst_n) |drift_restart);

  // ==========================================================================
  // Read faults
  // ==========================================================================
  cover_err_read_fault: cover property (@(posedge clk) disable iff (!rst_n) rd_fault_valid);
  cover_err_read_recovery: cover property (@(posedge clk) disable iff (!rst_n) rb_valid && rb_rd_all);
  cover_err_read_fatal: cover property (@(posedge clk) disable iff (!rst_n) int_rd_fatal);

  // ==========================================================================
  // Training mode seen by the error unit
  // ==========================================================================
  cover_train_vrefdq_entry: cover property (@(posedge clk) disable iff (!rst_n) vref_entry);
endmodule
