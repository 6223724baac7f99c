// ============================================================================
// scd_train_checker.sv : training sequencer handshake and result assertions
// ============================================================================
`include "scd_defs.vh"

module scd_train_checker (
    input logic                        clk,
    input logic                        rst_n,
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
    input logic                        m_cap_req,
    input logic                        m_cap_valid,
    input logic                        queues_empty,
    input logic                        drift_busy,
    input logic                        drift_tap_valid,
    input logic                        train_done,
    input logic                        train_busy,
    input logic [                 1:0] train_hold,
    input logic                        int_train_fail,
    input logic                        restart_take,
    input logic                        halt,
    input logic                        applying_reg,
    input logic [                 4:0] state_reg,
    input logic [                 7:0] rd_value
);

  localparam logic [4:0] ST_RESULT = 5'd20;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  // A restart drops a request that recovery has made pointless, and a halt
  // drops it under the freeze.
  a_mnt_hold :
  assert property (m_mnt_valid && !m_mnt_ready && !restart_take && !halt |=> m_mnt_valid && $stable(
      {m_mnt_cmd, m_mnt_rank, m_mnt_bg, m_mnt_ba, m_mnt_addr, m_mnt_tag}
  ))
  else $error("training request changed before ready");

  a_tap_hold :
  assert property (m_tap_valid && !m_tap_ready |=> m_tap_valid && $stable(
      {m_tap_rank, m_tap_lane, m_tap_bit, m_tap_kind, m_tap_value}
  ))
  else $error("training tap write changed before ready");

  a_tap_kind :
  assert property (m_tap_valid |-> m_tap_kind <= 3'd5 && (m_tap_lane <= 4'd8 || m_tap_lane == 4'hF))
  else $error("tap write with a reserved kind or lane");

  a_cap_single :
  assert property (m_cap_req |=> !m_cap_req)
  else $error("capture request longer than one clock");

  // ==========================================================================
  // Status
  // ==========================================================================
  // An APPLY writes stored results while traffic may run
  a_busy_not_done :
  assert property (train_busy && !applying_reg |-> !train_done)
  else $error("train_done while training runs");

  a_commands_while_busy :
  assert property (m_mnt_valid || m_tap_valid || m_cap_req |-> train_busy)
  else $error("training activity while train_busy is low");

  // The tap port is never shared with drift
  a_start_after_drift :
  assert property ($rose(train_busy) && !applying_reg |-> $past(
      queues_empty && !drift_busy && !drift_tap_valid
  ))
  else $error("training started before the queues drained and drift let go");

  a_command_on_held_rank :
  assert property (m_mnt_valid |-> train_hold[m_mnt_rank])
  else $error("training command on a rank it does not hold");

  a_hold_one_rank :
  assert property (train_hold != 2'b11)
  else $error("training holds both ranks");

  a_int_pulse :
  assert property (int_train_fail |=> !int_train_fail)
  else $error("int_train_fail longer than one clock");

  // ==========================================================================
  // Results are never guessed
  // ==========================================================================
  // A result tap write carries the stored value of its register, which a
  // failed window never changes.
  a_result_from_register :
  assert property (state_reg == ST_RESULT && m_tap_valid |-> m_tap_value == rd_value)
  else $error("result tap write differs from its register");

endmodule
