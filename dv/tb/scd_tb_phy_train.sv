// ============================================================================
// scd_tb_phy_train.sv : PHY tap and capture ports with planted eyes
// ============================================================================
`include "scd_defs.vh"

module scd_tb_phy_train (
    input  logic                     clk,

    input  logic                     tap_valid,
    output logic                     tap_ready,
    input  logic                     tap_rank,
    input  logic [3:0]               tap_lane,
    input  logic [3:0]               tap_bit,
    input  logic [2:0]               tap_kind,
    input  logic [7:0]               tap_value,

    input  logic                     cap_req,
    input  logic                     cap_rank,
    input  logic [2:0]               cap_kind,
    output logic                     cap_valid,
    output logic [`SCD_DQ_W-1:0]     cap_dq,
    output logic [`SCD_DQ_BYTES-1:0] cap_dqs
);
  import scd_tb_pkg::*;
  import scd_tb_ddr4_pkg::*;
  import scd_tb_train_pkg::*;

  scd_tb_env   env;
  scd_tb_eye   eye;
  int          ready_pct;
  int          cap_lat_lo;
  int          cap_lat_hi;

  bit          cap_open;
  longint      cap_due;
  int          cap_kind_q;
  int          cap_rank_q;
  longint      cap_ck_q;
  bit [`SCD_DQ_W-1:0]     cap_dq_next;
  bit [`SCD_DQ_BYTES-1:0] cap_dqs_next;
  longint      n_taps;
  longint      n_caps;

  initial begin
    env         = scd_tb_env::get();
    eye         = scd_tb_eye::get();
    ready_pct   = 100;
    cap_lat_lo  = 2;
    cap_lat_hi  = 8;
    tap_ready   = 1'b1;
    cap_valid   = 1'b0;
    cap_dq      = '0;
    cap_dqs     = '0;
    // The PHY's settle time, at the reset TRN_WAIT1.SETTLE unless given
    if ($value$plusargs("tap_settle_delay=%d", eye.apply_delay))
      env.note($sformatf("PHY: taps take effect %0d clocks after their handshake", eye.apply_delay));
  end

  // ==========================================================================
  // Tap port
  // ==========================================================================
  always @(posedge clk) begin
    if (!env.dut_reset_seen) begin
      eye.pend.delete();
    end else begin
      if (tap_valid && tap_ready) begin
        eye.take_tap(env.cycle, tap_rank, tap_lane, tap_bit, tap_kind, tap_value);
        n_taps++;
        if ($isunknown({tap_rank, tap_lane, tap_bit, tap_kind, tap_value}))
          env.error("PHY: tap write with unknown fields");
      end
      eye.apply_due(env.cycle);
    end
    eye.step_drift(env.cycle);
    tap_ready <= env.coin(ready_pct);
  end

  // ==========================================================================
  // Capture port
  // ==========================================================================
  // Samples are taken in the clock of the request and returned after a
  // random latency.
  always @(posedge clk) begin
    cap_valid <= 1'b0;
    if (!env.dut_reset_seen) begin
      cap_open = 0;
    end else begin
      if (cap_open && env.cycle >= cap_due) begin
        cap_open = 0;
        // the MPR read is on the DFI in the clock of the request
        if (cap_kind_q == CAP_GATE && (dram.mpr_rd_t[cap_rank_q] == NEVER || dram.mpr_rd_t[cap_rank_q] < cap_ck_q - 64))
          env.error($sformatf("PHY: gate capture on rank %0d with no MPR read just before it", cap_rank_q));
        cap_valid <= 1'b1;
        cap_dq    <= cap_dq_next;
        cap_dqs   <= cap_dqs_next;
      end
      if (cap_req) begin
        eye.apply_due(env.cycle);
        if (cap_open) env.error("PHY: capture request while another is open");
        if ($isunknown({cap_rank, cap_kind})) env.error("PHY: capture request with unknown fields");
        take_sample(cap_rank, cap_kind);
        cap_kind_q = cap_kind;
        cap_rank_q = cap_rank;
        cap_ck_q   = 4 * env.cycle;
        cap_open = 1;
        cap_due  = env.cycle + env.rnd(cap_lat_lo, cap_lat_hi);
        n_caps++;
      end
    end
  end

  function automatic void take_sample(int rank, int kind);
    longint now_ck;
    now_ck = 4 * env.cycle + env.cfg.cmd_lat;
    cap_dq_next  = '0;
    cap_dqs_next = '0;
    case (kind)
      CAP_WLVL: begin
        if (!dram.wlvl_mode(rank))
          env.error($sformatf("PHY: write leveling capture on rank %0d, which is not in write leveling mode", rank));
        else if (now_ck < dram.wlvl_entry_t[rank] + TWLMRD_CK)
          env.error($sformatf("PHY: write leveling capture %0d CK after MR1, tWLMRD is %0d CK",
                              now_ck - dram.wlvl_entry_t[rank], TWLMRD_CK));
        for (int l = 0; l < LANES; l++) begin
          bit s;
          s = eye.wlvl_sample(rank, l);
          eye.train_samples++;
          if (eye.noisy()) begin
            s = !s;
            eye.noise_flips++;
          end
          cap_dq_next[8*l +: 8] = {8{s}};
        end
      end
      CAP_GATE: begin
        for (int l = 0; l < LANES; l++) begin
          bit s;
          s = eye.gate_pass(rank, l);
          eye.train_samples++;
          if (eye.noisy()) begin
            s = !s;
            eye.noise_flips++;
          end
          cap_dqs_next[l] = s;
        end
      end
      default: env.error($sformatf("PHY: capture request of reserved kind %0d", kind));
    endcase
  endfunction

endmodule
