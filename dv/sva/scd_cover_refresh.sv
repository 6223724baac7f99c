// ============================================================================
// scd_cover_refresh.sv : refresh and power state cover points
// ============================================================================
`include "scd_defs.vh"

module scd_cover_refresh #(
    parameter int RANKS = 2
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [`SCD_CFG_TIM_W-1:0]            cfg_tim,
    input logic [`SCD_CFG_REF_W-1:0]            cfg_ref,
    input logic [`SCD_FEAT_W-1:0]               cfg_feat,
    input logic [`SCD_PHASES-1:0]               slot_valid,
    input logic [`SCD_PHASES*`SCD_CMD_W-1:0]    slot_cmd,
    input logic [`SCD_PHASES-1:0]               slot_rank,
    input logic                                 sr_req,
    input logic [RANKS-1:0]                     rank_pending,
    input logic [RANKS-1:0]                     rank_sr,
    input logic [RANKS-1:0]                     drift_busy,
    input logic [RANKS-1:0]                     maint_abort
);
  localparam int PH = `SCD_PHASES;
  localparam int CW = `SCD_CMD_W;

  // ==========================================================================
  // Commands of this clock per rank
  // ==========================================================================
  int ref_now[RANKS];
  bit [RANKS-1:0] sre_now, srx_now, pde_now, cas_now;

  always_comb begin
    for (int r = 0; r < RANKS; r++) ref_now[r] = 0;
    sre_now = '0;
    srx_now = '0;
    pde_now = '0;
    cas_now = '0;
    for (int p = 0; p < PH; p++) begin
      if (slot_valid[p] && int'(slot_rank[p]) < RANKS) begin
        case (slot_cmd[p*CW+:CW])
          `SCD_CMD_REF: ref_now[slot_rank[p]]++;
          `SCD_CMD_SRE: sre_now[slot_rank[p]] = 1'b1;
          `SCD_CMD_SRX: srx_now[slot_rank[p]] = 1'b1;
          `SCD_CMD_PDE: pde_now[slot_rank[p]] = 1'b1;
          `SCD_CMD_RD, `SCD_CMD_RDA, `SCD_CMD_WR, `SCD_CMD_WRA: cas_now[slot_rank[p]] = 1'b1;
          default: ;
        endcase
      end
    end
  end

  // ==========================================================================
  // Refresh debt per rank
  // ==========================================================================
  // The debt counts tREFI intervals from the first REF of a rank against
  // the REFs placed since, so an on-time REF is placed at a debt of 1 and a
  // REF postponed k times at k + 1. Self-refresh restarts the count. The
  // estimate drifts when a refresh is delayed by training or recovery, so a
  // pull-in is only counted on an idle rank with REF2.PULLIN set.
  int     interval;
  bit     started [RANKS];
  int     debt    [RANKS];
  int     phase   [RANKS];
  longint now;
  longint cas_time[RANKS];

  always_comb interval = int'(cfg_tim[`SCD_TIM_REFI]) >> int'(cfg_feat[`SCD_FEAT_FGR]);

  always @(posedge clk) begin
    if (!rst_n) begin
      now <= 0;
      for (int r = 0; r < RANKS; r++) begin
        started[r]  <= 0;
        debt[r]     <= 0;
        phase[r]    <= 0;
        cas_time[r] <= -1000;
      end
    end else begin
      now <= now + 1;
      for (int r = 0; r < RANKS; r++) begin
        if (cas_now[r]) cas_time[r] <= now;
        if (sre_now[r] || rank_sr[r] || interval <= 0) begin
          started[r] <= 0;
        end else if (!started[r]) begin
          if (ref_now[r] > 0) begin
            started[r] <= 1;
            debt[r]    <= 0;
            phase[r]   <= 0;
          end
        end else if (phase[r] + PH >= interval) begin
          phase[r] <= phase[r] + PH - interval;
          debt[r]  <= debt[r] + 1 - ref_now[r];
        end else begin
          phase[r] <= phase[r] + PH;
          debt[r]  <= debt[r] - ref_now[r];
        end
      end
    end
  end

  function automatic bit debt_at_least(int k);
    for (int r = 0; r < RANKS; r++) if (started[r] && debt[r] >= k) return 1;
    return 0;
  endfunction

  bit pulled_in, per_rank;

  always_comb begin
    pulled_in = 0;
    per_rank  = 0;
    for (int r = 0; r < RANKS; r++) begin
      if (started[r] && ref_now[r] > 0 && debt[r] <= 0 && interval - phase[r] > interval / 4 &&
          !rank_pending[r] && cfg_ref[`SCD_REF_PULLIN] != 0)
        pulled_in = 1;
      for (int o = 0; o < RANKS; o++)
        if (o != r && ref_now[r] > 0 && now - cas_time[o] <= 16) per_rank = 1;
    end
  end

  // ==========================================================================
  // Refresh
  // ==========================================================================
  cover_ref_postponed_1: cover property (@(posedge clk) disable iff (!rst_n) debt_at_least(2));
  cover_ref_postponed_4: cover property (@(posedge clk) disable iff (!rst_n) debt_at_least(5));
  cover_ref_postponed_8: cover property (@(posedge clk) disable iff (!rst_n) debt_at_least(9));
  cover_ref_pulled_in: cover property (@(posedge clk) disable iff (!rst_n) pulled_in);
  cover_ref_fine_granularity: cover property (@(posedge clk) disable iff (!rst_n)
                                              ref_now[0] + ref_now[RANKS-1] > 0 && cfg_feat[`SCD_FEAT_FGR] != 0);
  cover_ref_per_rank: cover property (@(posedge clk) disable iff (!rst_n) per_rank);
  cover_ref_urgent_while_held: cover property (@(posedge clk) disable iff (!rst_n)
                                               !sr_req && |(maint_abort & drift_busy));

  // ==========================================================================
  // Power-down and self-refresh
  // ==========================================================================
  cover_pm_power_down: cover property (@(posedge clk) disable iff (!rst_n) |pde_now);
  cover_pm_self_refresh_entry: cover property (@(posedge clk) disable iff (!rst_n) |sre_now);
  cover_pm_self_refresh_exit: cover property (@(posedge clk) disable iff (!rst_n) |srx_now);
  cover_pm_self_refresh_idle: cover property (@(posedge clk) disable iff (!rst_n) |sre_now && !sr_req);
  cover_drift_during_sr_entry: cover property (@(posedge clk) disable iff (!rst_n)
                                               sr_req && |(drift_busy & ~rank_sr));
endmodule
