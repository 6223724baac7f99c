// ============================================================================
// scd_tb_arb_probe.sv : per-port arbiter and read queue counts
// ============================================================================
`include "scd_defs.vh"

module scd_tb_arb_probe #(
    parameter int RD_ENTRIES = 64
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [`SCD_PORTS-1:0]       line_valid,
    input logic [`SCD_PORTS-1:0]       line_ready,
    input logic [`SCD_PORTS-1:0]       line_write,
    input logic                        rd_free_ge1,
    input logic                        info_wr_en,
    input logic                        info_wr_write,
    input logic [`SCD_IDX_W-1:0]       info_wr_entry,
    input logic [`SCD_REQ_PORT_W-1:0]  info_wr_port,
    input logic                        rd_done_valid,
    input logic [`SCD_IDX_W-1:0]       rd_done_entry
);
  import scd_tb_pkg::*;

  localparam int PORTS = `SCD_PORTS;

  // ==========================================================================
  // Read queue owners and counts
  // ==========================================================================
  // The counts of a clock are taken before its insert and release.
  int owner[RD_ENTRIES];
  int held[PORTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (owner[i]) owner[i] = -1;
      foreach (held[p]) held[p] = 0;
    end else begin
      quota_step();
      if (scd_tb_arb_stats::on) count();
      if (rd_done_valid && owner[rd_done_entry] >= 0) begin
        if (owner[rd_done_entry] < PORTS) held[owner[rd_done_entry]]--;
        owner[rd_done_entry] = -1;
      end
      if (info_wr_en && !info_wr_write) begin
        owner[info_wr_entry] = int'(info_wr_port);
        if (info_wr_port < PORTS) held[info_wr_port]++;
      end
    end
  end

  // ==========================================================================
  // Read queue quota
  // ==========================================================================
  // A port is active while it holds entries or has a read waiting, and W is
  // the sum of the active weights. A port holding an entry that one more
  // entry would take above RD_ENTRIES x weight / W is over its quota, and
  // must not take a non-urgent read while another active port is not over
  // its own. The quota may trail the queue by three clocks, so a grant
  // counts against it only when the rule forbade it in each of the last
  // four clocks.
  localparam int QUOTA_LAG = 4;

  bit forbid_hist[QUOTA_LAG][PORTS];

  function automatic void quota_forbid(input int weight[4], output bit forbid[PORTS]);
    int w[PORTS];
    int sum;
    bit active[PORTS], over[PORTS];
    sum = 0;
    for (int p = 0; p < PORTS; p++) begin
      w[p]      = (weight[p] == 0) ? 1 : weight[p];
      active[p] = held[p] > 0 || (line_valid[p] && !line_write[p]);
      if (active[p]) sum += w[p];
    end
    for (int p = 0; p < PORTS; p++)
      over[p] = held[p] > 0 && (held[p] + 1) * sum > RD_ENTRIES * w[p];
    for (int p = 0; p < PORTS; p++) begin
      forbid[p] = 0;
      if (over[p])
        for (int q = 0; q < PORTS; q++)
          if (q != p && active[q] && !over[q]) forbid[p] = 1;
    end
  endfunction

  function automatic void quota_step();
    scd_tb_env env;
    bit forbid[PORTS];
    env = scd_tb_env::get();
    if (env.cfg == null) return;
    quota_forbid(env.cfg.weight, forbid);
    for (int d = QUOTA_LAG - 1; d > 0; d--) forbid_hist[d] = forbid_hist[d-1];
    forbid_hist[0] = forbid;
  endfunction

  function automatic void count();
    scd_tb_env env;
    int waiting;
    env = scd_tb_env::get();
    waiting = 0;

    // quota reference
    for (int p = 0; p < PORTS; p++) begin
      bit all_lag;
      all_lag = 1;
      for (int d = 0; d < QUOTA_LAG; d++) if (!forbid_hist[d][p]) all_lag = 0;
      if (all_lag && line_valid[p] && line_ready[p] && !line_write[p]) scd_tb_arb_stats::quota_grants[p]++;
    end
    scd_tb_arb_stats::clocks++;
    if (!rd_free_ge1) scd_tb_arb_stats::full_clocks++;
    for (int p = 0; p < PORTS; p++) begin
      scd_tb_arb_stats::held[p] += held[p];
      scd_tb_arb_stats::open[p] += env.rd_open[p];
      if (line_valid[p] && !line_write[p]) begin
        scd_tb_arb_stats::waiting[p]++;
        waiting++;
      end
      if (line_valid[p] && line_ready[p] && !line_write[p]) scd_tb_arb_stats::grants[p]++;
    end
    if (waiting == PORTS) scd_tb_arb_stats::all_waiting++;
    if ((line_valid & line_ready & ~line_write) != '0) begin
      scd_tb_arb_stats::grant_clocks++;
      scd_tb_arb_stats::waiting_at_grant += waiting;
      if (waiting == PORTS) scd_tb_arb_stats::grants_all_waiting++;
    end
  endfunction

endmodule
