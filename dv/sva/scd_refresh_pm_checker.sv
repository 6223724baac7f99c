// ============================================================================
// scd_refresh_pm_checker.sv : refresh and power state assertions
// ============================================================================
`include "scd_defs.vh"

module scd_refresh_pm_checker #(
    parameter RANKS = 2
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        init_done,
    input logic                        m_mnt_valid,
    input logic [      `SCD_CMD_W-1:0] m_mnt_cmd,
    input logic                        m_mnt_rank,
    input logic [`SCD_DRAM_ADDR_W-1:0] m_mnt_addr,
    input logic                        m_mnt_ready,
    input logic                        m_mnt_urgent,
    input logic [           RANKS-1:0] rank_hold,
    input logic [           RANKS-1:0] rank_sr,
    input logic [           RANKS-1:0] rank_pd,
    input logic [           RANKS-1:0] err_exit,
    input logic [           RANKS-1:0] maint_ok,
    input logic [           RANKS-1:0] maint_abort
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire awake_cmd = m_mnt_cmd inside {`SCD_CMD_PREA, `SCD_CMD_REF, `SCD_CMD_ZQCS,
                                     `SCD_CMD_PDE, `SCD_CMD_SRE};

  // An exit placed by error recovery cancels a pending exit of that rank,
  // and a re-initialization drops the request with its sequence.
  a_hold_request :
  assert property (m_mnt_valid && !m_mnt_ready && !(|err_exit) |=> !init_done || (m_mnt_valid
      && $stable(m_mnt_cmd) && $stable(m_mnt_rank) && $stable(m_mnt_addr)))
  else $error("maintenance request changed before ready");

  a_after_init :
  assert property (!init_done |-> !m_mnt_valid)
  else $error("refresh request before init_done");

  a_rank_held :
  assert property (m_mnt_valid |-> rank_hold[m_mnt_rank])
  else $error("request on a rank that is not held");

  a_urgent_held :
  assert property (m_mnt_urgent |-> rank_hold[m_mnt_rank])
  else $error("urgent refresh without a hold");

  a_awake_only :
  assert property (m_mnt_valid && awake_cmd |-> !rank_sr[m_mnt_rank] && !rank_pd[m_mnt_rank])
  else $error("command to a rank in power-down or self-refresh");

  a_srx_state :
  assert property (m_mnt_valid && m_mnt_cmd == `SCD_CMD_SRX |-> rank_sr[m_mnt_rank])
  else $error("SRX to a rank not in self-refresh");

  a_pdx_state :
  assert property (m_mnt_valid && m_mnt_cmd == `SCD_CMD_PDX |-> rank_pd[m_mnt_rank])
  else $error("PDX to a rank not in power-down");

  a_prea_a10 :
  assert property (m_mnt_valid && m_mnt_cmd == `SCD_CMD_PREA |-> m_mnt_addr[10])
  else $error("PREA without A10");

  for (genvar rank = 0; rank < RANKS; rank++) begin : g_rank
    a_one_state :
    assert property (!(rank_sr[rank] && rank_pd[rank]))
    else $error("rank %0d in power-down and self-refresh", rank);

    a_drift_window :
    assert property (maint_ok[rank] |-> !rank_sr[rank] && !rank_pd[rank] && !maint_abort[rank])
    else $error("drift window on rank %0d while asleep or aborting", rank);

    a_sleep_held :
    assert property (rank_sr[rank] || rank_pd[rank] |-> rank_hold[rank])
    else $error("sleeping rank %0d not held", rank);
  end

endmodule

bind scd_refresh_pm scd_refresh_pm_checker #(.RANKS(RANKS)) u_scd_refresh_pm_checker (.*);
