// ============================================================================
// scd_tb_phy.sv : DFI 1:4 PHY model in front of the DDR4 ranks
// ============================================================================
`include "scd_defs.vh"

module scd_tb_phy #(
    parameter int RANKS = 2
) (
    input  logic                                        clk,

    input  logic [`SCD_PHASES*`SCD_DRAM_ADDR_W-1:0]      dfi_address,
    input  logic [`SCD_PHASES*`SCD_BA_W-1:0]             dfi_bank,
    input  logic [`SCD_PHASES*`SCD_BG_W-1:0]             dfi_bg,
    input  logic [`SCD_PHASES-1:0]                       dfi_act_n,
    input  logic [`SCD_PHASES-1:0]                       dfi_ras_n,
    input  logic [`SCD_PHASES-1:0]                       dfi_cas_n,
    input  logic [`SCD_PHASES-1:0]                       dfi_we_n,
    input  logic [`SCD_PHASES*RANKS-1:0]                 dfi_cs_n,
    input  logic [`SCD_PHASES*RANKS-1:0]                 dfi_cke,
    input  logic [`SCD_PHASES*RANKS-1:0]                 dfi_odt,
    input  logic [`SCD_PHASES-1:0]                       dfi_reset_n,
    input  logic [`SCD_PHASES-1:0]                       dfi_parity_in,

    input  logic [`SCD_PHASES*`SCD_PHASE_DATA_W-1:0]     dfi_wrdata,
    input  logic [`SCD_PHASES-1:0]                       dfi_wrdata_en,
    input  logic [`SCD_PHASES*`SCD_PHASE_MASK_W-1:0]     dfi_wrdata_mask,

    input  logic [`SCD_PHASES-1:0]                       dfi_rddata_en,
    output logic [`SCD_PHASES*`SCD_PHASE_DATA_W-1:0]     dfi_rddata,
    output logic [`SCD_PHASES-1:0]                       dfi_rddata_valid,
    output logic [`SCD_PHASES*`SCD_PHASE_MASK_W-1:0]     dfi_rddata_dbi_n,

    output logic [`SCD_PHASES-1:0]                       dfi_alert_n,
    input  logic                                        dfi_init_start,
    output logic                                        dfi_init_complete,
    input  logic                                        dfi_ctrlupd_req,
    output logic                                        dfi_ctrlupd_ack,
    output logic                                        dfi_phyupd_req,
    output logic [1:0]                                  dfi_phyupd_type,
    input  logic                                        dfi_phyupd_ack,

    input  logic                                        tap_valid,
    output logic                                        tap_ready,
    input  logic                                        tap_rank,
    input  logic [3:0]                                  tap_lane,
    input  logic [3:0]                                  tap_bit,
    input  logic [2:0]                                  tap_kind,
    input  logic [7:0]                                  tap_value,

    input  logic                                        cap_req,
    input  logic                                        cap_rank,
    input  logic [2:0]                                  cap_kind,
    output logic                                        cap_valid,
    output logic [`SCD_DQ_W-1:0]                        cap_dq,
    output logic [`SCD_DQ_BYTES-1:0]                    cap_dqs
);
  import scd_tb_pkg::*;
  import scd_tb_ddr4_pkg::*;
  import scd_tb_train_pkg::*;

  localparam int PW = `SCD_PHASE_DATA_W;
  localparam int MW = `SCD_PHASE_MASK_W;

  // ==========================================================================
  // State
  // ==========================================================================
  typedef struct {
    longint       due;
    bit [PW-1:0]  data;
    bit [MW-1:0]  dbi_n;
  } rd_word_t;

  typedef struct {
    longint       t;
    bit [71:0]    data;
    bit [8:0]     mask_n;
  } wr_log_t;

  scd_tb_env    env;
  int           exp_wren[longint];
  int           spare_wren[longint];
  int           exp_rden[longint];
  bit           cap_at[longint];
  rd_word_t     rd_fifo[$];
  wr_log_t      wr_log[$];
  bit           wr_log_en;

  // checks and measurement
  bit           check_rden;
  bit           measure;
  longint       busy_words;
  longint       measure_clocks;
  longint       rd_words_out;

  // read-return faults
  fault_e       fault_kind;
  longint       fault_word;
  int           fault_delay;
  bit           fault_done;
  longint       fault_cycle;

  // stray word before a run of bursts that are each one CK late
  bit           shift_run_armed;
  bit           shift_run_on;
  longint       shift_run_last;
  int           shift_run_words;
  longint       shift_run_cycle;

  // read runs at the DFI, by nominal window
  int           rd_run_limit;
  bit           rd_run_note;
  int           rd_run_len;
  longint       rd_run_end;
  longint       rd_run_first;
  int           rd_run_longest;
  longint       rd_run_breaches;

  // CA and write data flips, one per rate commands on average
  int           ca_flip_rate;
  int           wr_flip_rate;
  int           flip_gap;
  int           alert_ret;
  longint       flip_countdown;
  bit           flip_due;
  longint       last_flip_ck;
  longint       n_commands;
  longint       n_ca_flips;
  longint       n_wr_flips;
  int           wr_flip_lanes[$];
  int           wr_flip_at[longint];
  int           drop_rank;
  bit           drop_all;
  longint       n_rank_drops;

  // DFI init handshake
  int           init_count;
  bit           init_start_q;
  int           ctrlupd_count;
  int           reinit_delay;
  longint       init_ready_cycle;
  bit           reset_n_seen;
  bit           init_seen;

  initial begin
    env        = scd_tb_env::get();
    dram       = new(env);
    check_rden = 1;
    fault_kind = FAULT_NONE;
    fault_delay = 3;
    dfi_rddata        = '0;
    dfi_rddata_valid  = '0;
    dfi_rddata_dbi_n  = '1;
    dfi_init_complete = 1'b0;
    dfi_ctrlupd_ack   = 1'b0;
    dfi_phyupd_req    = 1'b0;
    dfi_phyupd_type   = 2'd0;
    dfi_alert_n       = '1;
    alert_ret         = 2;
    flip_gap          = 2000;
    rd_run_limit      = 12;
    rd_run_note       = $test$plusargs("rd_run_note");
    last_flip_ck      = NEVER;
    reinit_delay      = 0;
    init_ready_cycle  = NEVER;
    drop_rank         = -1;
    if (!$value$plusargs("ca_flip_rate=%d", ca_flip_rate)) ca_flip_rate = 0;
    if (!$value$plusargs("wr_flip_rate=%d", wr_flip_rate)) wr_flip_rate = 0;
  end

  // Per-bit skew, drift and sampling noise of the burst being returned
  bit [71:0]    eye_flips;

  function automatic bit [71:0] read_eye(bit [71:0] beat);
    return beat ^ eye_flips;
  endfunction

  scd_tb_phy_train u_train (
      .clk      (clk),
      .tap_valid(tap_valid),
      .tap_ready(tap_ready),
      .tap_rank (tap_rank),
      .tap_lane (tap_lane),
      .tap_bit  (tap_bit),
      .tap_kind (tap_kind),
      .tap_value(tap_value),
      .cap_req  (cap_req),
      .cap_rank (cap_rank),
      .cap_kind (cap_kind),
      .cap_valid(cap_valid),
      .cap_dq   (cap_dq),
      .cap_dqs  (cap_dqs)
  );

  function automatic longint wr_path();
    return longint'(env.cfg.cmd_lat + env.cfg.wl() - env.cfg.tphy_wrlat - env.cfg.tphy_wrdata);
  endfunction

  // ==========================================================================
  // Command and write data, one controller clock at a time
  // ==========================================================================
  always @(posedge clk) begin
    longint c;
    c = env.cycle;

    // A DRAM reset drops every write and read the controller had in flight.
    if (dfi_reset_n != '1 || !env.dut_reset_seen) begin
      exp_wren.delete();
      spare_wren.delete();
      exp_rden.delete();
      cap_at.delete();
      rd_fifo.delete();
      rd_run_len = 0;
    end

    for (int p = 0; p < 4; p++) begin
      longint td;
      dev_cmd_e cmd;
      int cmd_rank;
      bit [1:0] cs2, cke2, odt2;
      td = 4 * c + p;
      cs2  = 2'b11;
      cke2 = 2'b00;
      odt2 = 2'b00;
      for (int r = 0; r < RANKS && r < 2; r++) begin
        cs2[r]  = dfi_cs_n[p*RANKS + r];
        cke2[r] = dfi_cke[p*RANKS + r];
        odt2[r] = dfi_odt[p*RANKS + r];
      end
      if (env.dut_reset_seen && env.cfg.capar && env.cfg.build_capar && dfi_reset_n[p] && &dfi_cs_n[p*RANKS +: RANKS] && dfi_parity_in[p])
        env.error($sformatf("PHY: parity_in high on a deselect at DFI CK %0d", td));
      if (env.dut_reset_seen && dfi_reset_n[p] && cs2 != 2'b11) inject_flip(td, cs2[0] ? 1 : 0);
      // Outputs are not defined before the controller has seen its reset.
      cmd = dram.ck(td + env.cfg.cmd_lat, dfi_reset_n[p] && env.dut_reset_seen, cke2, cs2, odt2, dfi_act_n[p],
                    dfi_ras_n[p], dfi_cas_n[p], dfi_we_n[p], dfi_bg[p*2 +: 2], dfi_bank[p*2 +: 2],
                    dfi_address[p*`SCD_DRAM_ADDR_W +: `SCD_DRAM_ADDR_W], dfi_parity_in[p], cmd_rank);
      if (cmd == DEV_WR || (cmd == DEV_MRS && dram.wr_pend.size() > 0 &&
                            dram.wr_pend[dram.wr_pend.size()-1].pda &&
                            dram.wr_pend[dram.wr_pend.size()-1].t_cmd == td + env.cfg.cmd_lat)) begin
        int n;
        n = dram.burst_beats() / 2;
        for (int k = 0; k < n; k++) begin
          if (exp_wren.exists(td + env.cfg.tphy_wrlat + k))
            env.error($sformatf("PHY: write data windows overlap at DFI CK %0d", td + env.cfg.tphy_wrlat + k));
          exp_wren[td + env.cfg.tphy_wrlat + k] = 1;
        end
      end
      if (cmd == DEV_MRS && dram.pda_spare.size() > 0 &&
          dram.pda_spare[dram.pda_spare.size()-1].t_cmd == td + env.cfg.cmd_lat)
        for (int k = 0; k < dram.burst_beats() / 2; k++) spare_wren[td + env.cfg.tphy_wrlat + k] = 1;
      if (cmd == DEV_RD) begin
        for (int k = 0; k < 4; k++) exp_rden[td + env.cfg.trddata_en + k] = 1;
        read_run(td);
      end
      if (cmd == DEV_WR && wr_flip_lanes.size() > 0) begin
        wr_flip_at[td + env.cfg.tphy_wrlat + env.cfg.tphy_wrdata] = wr_flip_lanes.pop_front();
        n_wr_flips++;
      end
    end

    for (int p = 0; p < 4 && env.dut_reset_seen; p++) begin
      longint td;
      bit exp;
      td = 4 * c + p;
      exp = exp_wren.exists(td);
      if (spare_wren.exists(td)) begin
        if (dfi_wrdata_en[p] && !exp) exp = 1;
        spare_wren.delete(td);
      end
      if (dfi_wrdata_en[p] && !exp)
        env.error($sformatf("PHY: dfi_wrdata_en at DFI CK %0d (clock %0d phase %0d) with no write %0d CK before",
                            td, c, p, env.cfg.tphy_wrlat));
      if (!dfi_wrdata_en[p] && exp)
        env.error($sformatf("PHY: dfi_wrdata_en missing at DFI CK %0d (clock %0d phase %0d), tphy_wrlat %0d",
                            td, c, p, env.cfg.tphy_wrlat));
      if (exp) exp_wren.delete(td);
      if (dfi_wrdata_en[p]) cap_at[td + env.cfg.tphy_wrdata] = 1;
      if (cap_at.exists(td)) begin
        longint bt;
        cap_at.delete(td);
        bt = 2 * (td + wr_path());
        for (int h = 0; h < 2; h++) begin
          bit [71:0] d;
          bit [8:0] m;
          d = dfi_wrdata[p*PW + 72*h +: 72];
          m = dfi_wrdata_mask[p*MW + 9*h +: 9];
          if (h == 0 && wr_flip_at.exists(td)) begin
            // the bit is drawn once, because a compound assignment may
            // evaluate its index twice
            int flip_bit;
            flip_bit = 8 * wr_flip_at[td] + $urandom % 8;
            d[flip_bit] ^= 1'b1;
            wr_flip_at.delete(td);
          end
          dram.push_write_beat(bt + h, d, m);
          if (wr_log_en) wr_log.push_back('{td, d, m});
        end
      end
      if (check_rden) begin
        bit rexp;
        rexp = exp_rden.exists(td);
        if (dfi_rddata_en[p] != rexp)
          env.error($sformatf("PHY: dfi_rddata_en %0d at DFI CK %0d (clock %0d phase %0d), expected %0d (trddata_en %0d)",
                              dfi_rddata_en[p], td, c, p, rexp, env.cfg.trddata_en));
        if (rexp) exp_rden.delete(td);
      end
      if (measure) busy_words += dfi_wrdata_en[p];
    end
    if (measure) measure_clocks++;
  end

  // ==========================================================================
  // Read runs
  // ==========================================================================
  // A burst whose nominal start (RD plus RDLAT) is the nominal end of the
  // previous burst continues its run, across ranks too. +rd_run_note turns a
  // breach into a note so that the data path can be watched past it, and no
  // test of the list sets it.
  function automatic void read_run(longint td);
    longint nominal;
    nominal = td + env.cfg.rdlat();
    if (rd_run_len > 0 && nominal == rd_run_end) rd_run_len++;
    else begin
      rd_run_len   = 1;
      rd_run_first = td;
    end
    rd_run_end = nominal + 4;
    if (rd_run_len > rd_run_longest) rd_run_longest = rd_run_len;
    if (rd_run_len <= rd_run_limit) return;
    rd_run_breaches++;
    if (rd_run_note)
      env.note($sformatf("PHY: read %0d of one run at DFI CK %0d, the run started at DFI CK %0d", rd_run_len, td,
                         rd_run_first));
    else
      env.error($sformatf("PHY: %0d reads in one run of back-to-back bursts, more than %0d (RD at DFI CK %0d, run from DFI CK %0d)",
                          rd_run_len, rd_run_limit, td, rd_run_first));
  endfunction

  // ==========================================================================
  // Read return
  // ==========================================================================
  // Words due in the next clock are pulled from the device and driven with a
  // nonblocking assignment, so the controller samples them one clock later.
  always @(posedge clk) begin
    longint c, last_due;
    bit [PW-1:0]  data_next;
    bit [3:0]     valid_next;
    bit [MW-1:0]  dbi_next[4];
    bit [PW*4-1:0] data_bus;
    bit [MW*4-1:0] dbi_bus;
    c = env.cycle;
    last_due = 4 * (c + 1) + 3;

    forever begin
      longint first_beat;
      rd_word_t w;
      bit [80:0] b0, b1;
      first_beat = -1;
      foreach (dram.rd_dq[bt]) begin
        first_beat = bt;
        break;
      end
      if (first_beat < 0) break;
      if ((first_beat >> 1) + env.cfg.rd_delay > last_due) break;
      b0 = dram.rd_dq.exists(first_beat & ~64'd1) ? dram.rd_dq[first_beat & ~64'd1] : {9'h1FF, 72'h0};
      b1 = dram.rd_dq.exists(first_beat | 64'd1) ? dram.rd_dq[first_beat | 64'd1] : {9'h1FF, 72'h0};
      dram.rd_dq.delete(first_beat & ~64'd1);
      dram.rd_dq.delete(first_beat | 64'd1);
      w.due   = (first_beat >> 1) + env.cfg.rd_delay;
      if (dram.rd_eye.exists(first_beat & ~64'd1)) begin
        rd_eye_t e;
        e = dram.rd_eye[first_beat & ~64'd1];
        dram.rd_eye.delete(first_beat & ~64'd1);
        scd_tb_eye::get().apply_due(c);
        if (!e.mpr && !e.vref) begin
          string why;
          why = scd_tb_eye::get().probe_fault(e.rank);
          if (why != "") env.error($sformatf("PHY: read burst of rank %0d sampled with %s", e.rank, why));
        end
        eye_flips = scd_tb_eye::get().read_flips(e.rank, e.mpr, !e.vref, e.vref);
      end
      if (dram.errm.rd_rank.exists(first_beat & ~64'd1)) begin
        int word_rank;
        word_rank = dram.errm.rd_rank[first_beat & ~64'd1];
        dram.errm.rd_rank.delete(first_beat & ~64'd1);
        if (word_rank == drop_rank || drop_all) begin
          n_rank_drops++;
          continue;
        end
      end
      w.data  = {read_eye(b1[71:0]), read_eye(b0[71:0])};
      w.dbi_n = {b1[80:72], b0[80:72]};
      if (shift_run_armed || shift_run_on) shift_run_word(first_beat >> 1, c, w);
      if (!fault_done && fault_kind == FAULT_DROP && rd_words_out + rd_fifo.size() == fault_word) begin
        fault_done  = 1;
        fault_cycle = c;
        rd_words_out++;
        continue;
      end
      if (!fault_done && fault_kind == FAULT_LATE && rd_words_out + rd_fifo.size() == fault_word) begin
        fault_done  = 1;
        fault_cycle = c;
        w.due += fault_delay;
      end
      rd_fifo.push_back(w);
    end

    valid_next = '0;
    data_bus   = '0;
    dbi_bus    = '1;
    for (int p = 0; p < 4; p++) begin
      longint d;
      d = 4 * (c + 1) + p;
      if (rd_fifo.size() > 0 && rd_fifo[0].due <= d) begin
        rd_word_t w;
        w = rd_fifo.pop_front();
        valid_next[p] = 1'b1;
        data_bus[p*PW +: PW] = w.data;
        dbi_bus[p*MW +: MW]  = w.dbi_n;
        rd_words_out++;
      end else if (!fault_done && fault_kind == FAULT_SPURIOUS && rd_words_out >= fault_word) begin
        fault_done  = 1;
        fault_cycle = c;
        valid_next[p] = 1'b1;
        data_bus[p*PW +: PW] = {PW/32{32'hA5A5_5A5A}};
        dbi_bus[p*MW +: MW]  = '1;
      end
      if (measure && valid_next[p]) busy_words++;
    end
    dfi_rddata_valid <= valid_next;
    dfi_rddata       <= data_bus;
    dfi_rddata_dbi_n <= dbi_bus;
  end

  // The first word taken after arming gets a stray word on its own CK, and
  // every word that follows without a gap at the device comes one CK late.
  function automatic void shift_run_word(longint ck, longint c, inout rd_word_t w);
    if (shift_run_armed) begin
      rd_word_t stray;
      stray.due   = w.due;
      stray.data  = {72'h3C_5AA5_3CC3_5AA5_3CC3, 72'hC3_A55A_C33C_A55A_C33C};
      stray.dbi_n = '1;
      rd_fifo.push_back(stray);
      shift_run_armed = 0;
      shift_run_on    = 1;
      shift_run_words = 0;
      shift_run_cycle = c;
    end else if (ck != shift_run_last + 1) begin
      shift_run_on = 0;
      return;
    end
    w.due++;
    shift_run_last = ck;
    shift_run_words++;
  endfunction

  // ==========================================================================
  // DFI control handshakes
  // ==========================================================================
  // With reinit_delay set, a rising init_start after the first
  // initialization takes init_complete low for that many clocks, as a PHY
  // that retrains its own delay lines does. RESET_n must then stay low
  // INIT0 clocks from the new completion.
  always @(posedge clk) begin
    init_start_q <= dfi_init_start;
    if (dfi_init_start && !init_start_q) begin
      init_seen <= 1'b1;
      if (dfi_init_complete && reinit_delay > 0) begin
        dfi_init_complete <= 1'b0;
        init_count        <= reinit_delay;
      end else begin
        init_count <= 8;
      end
    end else if (init_count > 0) begin
      init_count <= init_count - 1;
    end
    if (init_count == 1) begin
      dfi_init_complete <= 1'b1;
      init_ready_cycle  <= env.cycle;
    end

    if (dfi_reset_n === '0) begin
      reset_n_seen <= 1'b0;
    end else if (!reset_n_seen && !$isunknown(dfi_reset_n)) begin
      reset_n_seen <= 1'b1;
      if (reinit_delay > 0 && init_seen) begin
        if (!dfi_init_complete || init_count > 0)
          env.error($sformatf("RESET_n rose at clock %0d while m_dfi_init_complete was low", env.cycle));
        else if (env.cycle - init_ready_cycle < env.cfg.reset_low_clk)
          env.error($sformatf("RESET_n rose at clock %0d, %0d clocks after m_dfi_init_complete rose at clock %0d, INIT0 is %0d",
                              env.cycle, env.cycle - init_ready_cycle, init_ready_cycle, env.cfg.reset_low_clk));
        else
          env.note($sformatf("RESET_n rose at clock %0d, %0d clocks after m_dfi_init_complete rose", env.cycle,
                             env.cycle - init_ready_cycle));
      end
    end

    if (dfi_ctrlupd_req) begin
      if (ctrlupd_count < 2) ctrlupd_count <= ctrlupd_count + 1;
      else dfi_ctrlupd_ack <= 1'b1;
    end else begin
      ctrlupd_count   <= 0;
      dfi_ctrlupd_ack <= 1'b0;
    end
  end

  // ==========================================================================
  // Fault injection on the CA bus and the write data lanes
  // ==========================================================================
  // The countdown runs over every command. On expiry it flips a CA bit at one
  // device of the addressed rank or, alternating, one DQ bit of the next
  // write burst on one lane. Faults stay flip_gap CK apart, so that each
  // recovery ends before the next fault.
  function automatic void inject_flip(longint td, int rank);
    int rate;
    bit ca_ok, wr_ok;
    n_commands++;
    ca_ok = ca_flip_rate > 0 && env.cfg.capar && env.cfg.build_capar && dram.init_complete(rank);
    wr_ok = wr_flip_rate > 0 && env.cfg.wcrc && env.cfg.build_wcrc && dram.init_complete(rank);
    if (!ca_ok && !wr_ok) return;
    rate = (ca_ok && wr_ok) ? (ca_flip_rate + wr_flip_rate) / 2 : (ca_ok ? ca_flip_rate : wr_flip_rate);
    if (!flip_due) begin
      if (flip_countdown <= 0) flip_countdown = env.rnd(rate / 2, 3 * rate / 2);
      flip_countdown--;
      flip_due = flip_countdown == 0;
    end
    if (!flip_due || td - last_flip_ck < flip_gap || wr_flip_lanes.size() > 0) return;
    flip_due     = 0;
    last_flip_ck = td;
    if (ca_ok && (!wr_ok || n_ca_flips <= n_wr_flips)) begin
      dram.errm.flip_mask = 9'h1 << env.rnd(0, 8);
      n_ca_flips++;
    end else begin
      wr_flip_lanes.push_back(env.rnd(0, 8));
    end
  endfunction

  // ==========================================================================
  // ALERT_n
  // ==========================================================================
  // The wired AND of every device reaches the DFI alert_ret CK after the
  // device drives it, one sample per phase.
  always @(posedge clk) begin
    bit [3:0] a;
    for (int p = 0; p < 4; p++) a[p] = !dram.errm.alert_low(4 * (env.cycle + 1) + p - alert_ret);
    dfi_alert_n <= a;
  end

endmodule
