// ============================================================================
// scd_drift_checker.sv : drift one-tap limit and abort assertions
// ============================================================================
`include "scd_defs.vh"

module scd_drift_checker #(
    parameter RANKS = 2
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [  `SCD_CFG_TIM_W-1:0] cfg_tim,
    input logic                        train_done,
    input logic [           RANKS-1:0] maint_ok,
    input logic [           RANKS-1:0] drift_restart,
    input logic                        halt,
    input logic                        m_mnt_valid,
    input logic [      `SCD_CMD_W-1:0] m_mnt_cmd,
    input logic                        m_mnt_rank,
    input logic [       `SCD_BG_W-1:0] m_mnt_bg,
    input logic [       `SCD_BA_W-1:0] m_mnt_ba,
    input logic [`SCD_DRAM_ADDR_W-1:0] m_mnt_addr,
    input logic [      `SCD_TAG_W-1:0] m_mnt_tag,
    input logic                        m_mnt_ready,
    input logic                        m_tap_valid,
    input logic                        m_tap_ready,
    input logic                        m_tap_rank,
    input logic [                 3:0] m_tap_lane,
    input logic [                 3:0] m_tap_bit,
    input logic [                 2:0] m_tap_kind,
    input logic [                 7:0] m_tap_value,
    input logic [           RANKS-1:0] drift_busy,
    input logic [           RANKS-1:0] drift_hold,
    input logic                        rank_reg,
    input logic                        mpr_on_reg,
    input logic                        probe_dirty_reg
);

  localparam logic [2:0] KIND_RDOFS = 3'd4;
  localparam logic [2:0] KIND_PROBE = 3'd5;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  // A restart of the held rank or a halt may withdraw the waiting command
  a_mnt_hold :
  assert property (m_mnt_valid && !m_mnt_ready && !drift_restart[m_mnt_rank] && !halt |=> m_mnt_valid && $stable(
      {m_mnt_cmd, m_mnt_rank, m_mnt_bg, m_mnt_ba, m_mnt_addr, m_mnt_tag}
  ))
  else $error("drift request changed before ready");

  a_tap_hold :
  assert property (m_tap_valid && !m_tap_ready |=> m_tap_valid && $stable(
      {m_tap_rank, m_tap_lane, m_tap_bit, m_tap_kind, m_tap_value}
  ))
  else $error("drift tap write changed before ready");

  a_tap_kinds :
  assert property (m_tap_valid |-> m_tap_kind == KIND_RDOFS || m_tap_kind == KIND_PROBE)
  else $error("drift wrote a tap kind it does not own");

  // ==========================================================================
  // Rank ownership (DR-12)
  // ==========================================================================
  a_command_on_held_rank :
  assert property (m_mnt_valid |-> drift_busy[m_mnt_rank])
  else $error("drift command on a rank it does not hold");

  a_release_after_exit :
  assert property (|($past(drift_busy) & ~drift_busy) |-> !mpr_on_reg)
  else $error("rank released in MPR mode");

  a_probe_held :
  assert property (probe_dirty_reg |-> drift_hold[rank_reg])
  else $error("PROBE away from 0 with traffic not held off the rank");

  a_mpr_held :
  assert property (mpr_on_reg && $past(mpr_on_reg) |-> drift_hold[rank_reg])
  else $error("MPR mode with traffic not held off the rank");

  a_exit_probe_zero :
  assert property (m_mnt_valid && m_mnt_cmd == `SCD_CMD_MRS && !m_mnt_addr[2] |-> !probe_dirty_reg)
  else $error("MPR exit with PROBE away from 0");

  // Once training has started, drift writes only PROBE back to 0 on the rank
  // it still holds. A write is chosen in the clock before it is offered, so
  // train_done is taken from that clock, and a PROBE step chosen in the clock
  // in which training starts is legal.
  a_tap_start_trained :
  assert property (m_tap_valid && !$past(m_tap_valid) && !$past(train_done) |-> m_tap_kind == KIND_PROBE
                   && m_tap_value == 8'd0 && drift_busy[m_tap_rank])
  else $error("drift tap write other than the PROBE clear started while training waits");

  // ==========================================================================
  // One-tap limit against a shadow of every RDOFS
  // ==========================================================================
  // Training writes RDOFS to 0, so the shadow is held at 0 while train_done
  // is low, also over an RDOFS write that completes after the fall. The step
  // is checked when the write is offered, and a_tap_hold keeps it stable.
  logic signed [7:0] shadow[RANKS][`SCD_DQ_BYTES];

  always @(posedge clk) begin
    if (!rst_n || !train_done) begin
      for (int r = 0; r < RANKS; r++)
        for (int l = 0; l < `SCD_DQ_BYTES; l++) shadow[r][l] <= 8'sd0;
    end else if (m_tap_valid && m_tap_ready && m_tap_kind == KIND_RDOFS && m_tap_lane < 4'd9) begin
      shadow[m_tap_rank][m_tap_lane] <= $signed(m_tap_value);
    end
  end

  logic signed [8:0] step;
  always_comb begin
    step = 9'sd0;
    if (m_tap_lane < 4'd9)
      step = $signed({m_tap_value[7], m_tap_value}) - $signed({shadow[m_tap_rank][m_tap_lane][7],
                                                              shadow[m_tap_rank][m_tap_lane]});
  end

  a_one_tap :
  assert property (m_tap_valid && !$past(m_tap_valid) && m_tap_kind == KIND_RDOFS |-> m_tap_lane < 4'd9
                   && (step == 9'sd1 || step == -9'sd1))
  else $error("drift moved RDOFS by more than one tap");

  a_no_move_while_measuring :
  assert property (m_tap_valid && m_tap_kind == KIND_RDOFS |-> drift_busy == '0)
  else $error("RDOFS written while a measurement is open");

endmodule
