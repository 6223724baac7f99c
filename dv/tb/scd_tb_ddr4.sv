// ============================================================================
// scd_tb_ddr4.sv : DDR4 rank model with timing and protocol checks
// ============================================================================
// Mode register decoding is limited to the fields that could be cited: the MR
// select on BG0/BA1/BA0 (the DDR4 reference document, "The command truth
// table"), write CRC in MR2 A12 (Alliance Memory AS4C256M16D4 data sheet,
// "Mode Register MR2"), and the MR3 mode bits listed below. CL, CWL, AL, PL,
// DBI and DM enables come from the test configuration, which also writes them
// into the firmware opcodes.
package scd_tb_ddr4_pkg;
  import scd_tb_pkg::*;
  import scd_tb_train_pkg::*;

  // --------------------------------------------------------------------------
  // Command codes seen at the device
  // --------------------------------------------------------------------------
  typedef enum int {
    DEV_NONE = 0,
    DEV_ACT,
    DEV_RD,
    DEV_WR,
    DEV_PRE,
    DEV_PREA,
    DEV_REF,
    DEV_MRS,
    DEV_ZQCL,
    DEV_ZQCS,
    DEV_NOP,
    DEV_SRE,
    DEV_PDE,
    DEV_PDX,
    DEV_SRX
  } dev_cmd_e;

  // MR3 mode bits (JESD79-4 MR3 layout)
  localparam int MR3_MPR  = 2;
  localparam int MR3_GEAR = 3;
  localparam int MR3_PDA  = 4;
  localparam int MR2_WCRC = 12;

  // gear-down entry of JESD79-4, Gear-down Mode
  localparam int GEAR_1N   = 0;
  localparam int GEAR_SYNC = 1;
  localparam int GEAR_CMD  = 2;
  localparam int GEAR_2N   = 3;

  // CA parity faults placed around the gear-down entry after a self-refresh
  // exit: the gear-down MRS, the first REF after the exit, or the first
  // command after tCMD_GEAR
  localparam int GEAR_ARM_NONE  = 0;
  localparam int GEAR_ARM_MRS   = 1;
  localparam int GEAR_ARM_REF   = 2;
  localparam int GEAR_ARM_FIRST = 3;

  localparam int INIT_RESET   = 0;
  localparam int INIT_CKE_LOW = 1;
  localparam int INIT_MRS     = 2;
  localparam int INIT_ZQ      = 9;
  localparam int INIT_DONE    = 10;

  typedef struct {
    longint   t;
    int       rank;
    dev_cmd_e cmd;
    int       bg;
    int       ba;
    int       row;
    int       col;
    bit       ap;
    bit [17:0] addr;
  } cmd_rec_t;

  typedef struct {
    longint start;
    longint stop;
    int     rank;
    bit     write;
  } burst_t;

  typedef struct {
    int        rank;
    longint    key;
    longint    start_beat;
    int        beats;
    bit        pda;
    int        pda_index;
    bit [17:0] pda_op;
    longint    t_cmd;
    bit [8:0]  drop;
  } wr_pend_t;

  typedef struct {
    int rank;
    bit mpr;
    bit vref;
  } rd_eye_t;

`include "scd_tb_ddr4_err.svh"

  class scd_tb_ddr4;
    scd_tb_env env;
    scd_tb_cfg cfg;
    scd_tb_ddr4_err errm;

    // power and reset
    bit        reset_n_q;
    longint    reset_fall_t;
    longint    reset_rise_t;
    bit        cke_q[2];
    longint    cke_fall_t[2];
    longint    cke_rise_t[2];
    int        init_step[2];
    longint    xpr_until[2];
    bit        sr[2];
    bit        pd[2];
    longint    ref_until[2];
    longint    last_ref_t[2];
    bit        ref_overdue[2];
    longint    mrs_t[2];
    longint    mod_until[2];
    longint    pda_mod_until[2];
    longint    pda_mrd_until[2];
    longint    zq_until[2];
    longint    xp_until[2];
    longint    xs_until[2];
    longint    xsdll_until[2];
    longint    dll_until[2];

    // banks, index bg*4+ba
    bit        open[2][16];
    int        row[2][16];
    longint    act_t[2][16];
    longint    pre_t[2][16];
    longint    rd_t[2][16];
    longint    wr_end_t[2][16];
    longint    last_act_rank[2];
    longint    last_act_bg[2][4];
    longint    faw[2][$];
    longint    last_cas_rank[2];
    longint    last_cas_bg[2][4];
    longint    last_wr_end_rank[2];
    longint    last_wr_end_bg[2][4];
    longint    last_rd_cmd;
    longint    last_wr_cmd;
    longint    last_wr_stop;
    int        last_rd_rank;
    int        last_wr_rank;

    // mode registers per rank and device
    bit [17:0] mr[2][9][7];
    bit        gear[2];
    int        gear_state[2];
    longint    gear_phase[2];
    longint    gear_mrs_t[2];
    bit [31:0] gear_mrs_pins[2];
    bit        gear_mrs_held[2];
    longint    gear_sync_t[2];
    longint    gear_exit_t[2];
    longint    gear_dll_until[2];
    bit        gear_first[2];
    bit        gear_lag[2][9];
    longint    gear_lag_t[2];
    int        gear_arm_kind[2];
    bit [8:0]  gear_arm_mask[2];
    longint    gear_arm_t[2];
    longint    gear_arm_hit_t[2];
    dev_cmd_e  gear_arm_hit_cmd[2];
    bit        gear_arm_hit_1n[2];
    longint    cs_low_t[2];
    bit [31:0] cs_low_pins[2];
    bit [31:0] cur_pins;
    bit [31:0] last_pins;
    longint    last_pins_t;
    bit        held_valid[2];
    bit [31:0] held_pins[2];
    bit [17:0] held_addr[2];

    // storage and data bus
    bit [575:0] mem[longint];
    bit [80:0]  rd_dq[longint];
    bit [80:0]  wr_dq[longint];
    wr_pend_t   wr_pend[$];
    // PDA bursts that may follow an MR3 write to a rank with no device in
    // PDA mode, which the devices ignore
    wr_pend_t   pda_spare[$];
    burst_t     bursts[$];
    longint     now;

    // statistics and logs
    bit         log_en;
    cmd_rec_t   log[$];
    longint     n_act, n_rd, n_wr, n_pre, n_ref, n_mrs, n_pde, n_sre;
    longint     read_beats_out;
    bit         parity_check_en;
    bit         trace_en;
    bit         print_en;
    longint     trace_key;

    function new(scd_tb_env e);
      env = e;
      cfg = e.cfg;
      errm = new(e);
      reset_n_q = 0;
      reset_fall_t = 0;
      parity_check_en = 1;
      power_on_state();
    endfunction

    function void power_on_state();
      for (int r = 0; r < 2; r++) begin
        cke_q[r]       = 0;
        cke_fall_t[r]  = 0;
        cke_rise_t[r]  = NEVER;
        init_step[r]   = INIT_RESET;
        sr[r]          = 0;
        pd[r]          = 0;
        ref_until[r]   = NEVER;
        last_ref_t[r]  = NEVER;
        ref_overdue[r] = 0;
        mrs_t[r]       = NEVER;
        mod_until[r]   = NEVER;
        pda_mod_until[r] = NEVER;
        pda_mrd_until[r] = NEVER;
        pda_wait_until[r] = NEVER;
        zq_until[r]    = NEVER;
        xp_until[r]    = NEVER;
        xs_until[r]    = NEVER;
        xsdll_until[r] = NEVER;
        dll_until[r]   = NEVER;
        xpr_until[r]   = NEVER;
        gear_reset(r);
        gear_exit_t[r]      = NEVER;
        gear_arm_kind[r]    = GEAR_ARM_NONE;
        gear_arm_t[r]       = NEVER;
        gear_arm_hit_t[r]   = NEVER;
        gear_arm_hit_cmd[r] = DEV_NONE;
        gear_arm_hit_1n[r]  = 0;
        last_act_rank[r]    = NEVER;
        last_cas_rank[r]    = NEVER;
        last_wr_end_rank[r] = NEVER;
        faw[r].delete();
        for (int g = 0; g < 4; g++) begin
          last_act_bg[r][g]    = NEVER;
          last_cas_bg[r][g]    = NEVER;
          last_wr_end_bg[r][g] = NEVER;
        end
        for (int b = 0; b < 16; b++) begin
          open[r][b]     = 0;
          row[r][b]      = 0;
          act_t[r][b]    = NEVER;
          pre_t[r][b]    = NEVER;
          ap_last[r][b]  = 0;
          rd_t[r][b]     = NEVER;
          wr_end_t[r][b] = NEVER;
        end
        for (int d = 0; d < 9; d++)
          for (int i = 0; i < 7; i++) mr[r][d][i] = '0;
      end
      wr_pend.delete();
      pda_spare.delete();
      rd_dq.delete();
      wr_dq.delete();
      errm.reset();
      train_reset();
      odt_reset();
      last_rd_cmd  = NEVER;
      last_wr_cmd  = NEVER;
      last_wr_stop = NEVER;
      last_rd_rank = 0;
      last_wr_rank = 0;
    endfunction

    // ------------------------------------------------------------------------
    // Helpers
    // ------------------------------------------------------------------------
    function void fail(int rank, string what);
      env.error($sformatf("DRAM rank %0d CK %0d: %s", rank, now, what));
    endfunction

    function void need(int rank, longint ready, string what);
      if (now < ready) fail(rank, $sformatf("%s violated (legal from CK %0d)", what, ready));
    endfunction

    static function longint key(int rank, int bg, int ba, int row, int col);
      return (longint'(rank) << 36) | (longint'(bg) << 34) | (longint'(ba) << 32) |
             (longint'(row) << 12) | longint'(col & 12'hFF8);
    endfunction

    function bit mpr_mode(int rank);
      return mr[rank][0][3][MR3_MPR];
    endfunction

    function bit pda_mode(int rank);
      for (int d = 0; d < 9; d++) if (mr[rank][d][3][MR3_PDA]) return 1;
      return 0;
    endfunction

    function int burst_beats();
      return mr[0][0][2][MR2_WCRC] ? 10 : 8;
    endfunction

    function bit all_closed(int rank);
      for (int b = 0; b < 16; b++) if (open[rank][b]) return 0;
      return 1;
    endfunction

    function bit idle();
      return wr_pend.size() == 0 && rd_dq.size() == 0 && wr_dq.size() == 0;
    endfunction

    function int refi_ck();
      case (cfg.fgr)
        1: return cfg.trefi / 2;
        2: return cfg.trefi / 4;
        default: return cfg.trefi;
      endcase
    endfunction

    // Longest REF interval: eight postponed REFs in 1x mode, 16 of tREFI/2
    // in 2x and 32 of tREFI/4 in 4x, plus the interval of the REF itself.
    function longint ref_limit_ck();
      case (cfg.fgr)
        1: return 17 * longint'(refi_ck());
        2: return 33 * longint'(refi_ck());
        default: return 9 * longint'(refi_ck());
      endcase
    endfunction

    function int rfc_ck();
      case (cfg.fgr)
        1: return cfg.trfc2;
        2: return cfg.trfc4;
        default: return cfg.trfc1;
      endcase
    endfunction

    // Rank 1 of a mirrored module sees A3/A4, A5/A6, A7/A8, A11/A13, BA0/BA1
    // and BG0/BG1 swapped, so the model swaps them back.
    static function void unmirror(ref bit [17:0] a, ref bit [1:0] ba, ref bit [1:0] bg);
      bit [17:0] m;
      m = a;
      m[3] = a[4];  m[4] = a[3];
      m[5] = a[6];  m[6] = a[5];
      m[7] = a[8];  m[8] = a[7];
      m[11] = a[13]; m[13] = a[11];
      a  = m;
      ba = {ba[0], ba[1]};
      bg = {bg[0], bg[1]};
    endfunction

    // ------------------------------------------------------------------------
    // Gear-down entry
    // ------------------------------------------------------------------------
    // JESD79-4, Gear-down Mode: the device is in 1N mode after reset and after
    // self-refresh exit. The gear-down MRS (MR3 A3) is qualified by a 1N
    // chip select with its pins held for two CK, a 1N sync pulse (a NOP)
    // follows an even number of CK and at least tSYNC_GEAR later, and 2N
    // commands are taken from tCMD_GEAR after the pulse, in the CK parity of
    // the pulse. Both waits are tMOD + 4 CK.
    function int tsync_gear();
      return cfg.tmod + 4;
    endfunction

    function int tcmd_gear();
      return cfg.tmod + 4;
    endfunction

    function void gear_reset(int r);
      gear[r]          = 0;
      gear_state[r]    = GEAR_1N;
      gear_phase[r]    = 0;
      gear_mrs_t[r]    = NEVER;
      gear_mrs_held[r] = 0;
      gear_sync_t[r]   = NEVER;
      gear_dll_until[r] = NEVER;
      gear_first[r]    = 0;
      gear_lag_t[r]    = NEVER;
      for (int d = 0; d < 9; d++) gear_lag[r][d] = 0;
      held_valid[r]    = 0;
      cs_low_t[r]      = NEVER;
    endfunction

    // A repeated NOP or precharge decodes the same in 1N and 2N mode.
    static function bit gear_repeat_harmless(bit [31:0] pins);
      return pins[26:23] == 4'b1111 || pins[26:23] == 4'b1010;
    endfunction

    function bit gear_any_listening(int r);
      for (int d = 0; d < 9; d++) if (now >= errm.ignore_until[r][d]) return 1;
      return 0;
    endfunction

    // A device that dropped the gear-down MRS stays in 1N mode and takes a
    // command held for two CK twice.
    function void gear_lag_repeat(int r, bit [31:0] pins);
      if (gear_repeat_harmless(pins)) return;
      for (int d = 0; d < 9; d++)
        if (gear_lag[r][d] && now >= errm.ignore_until[r][d]) begin
          fail(r, $sformatf("gear-down: device %0d is in 1N mode (it dropped the gear-down MRS at CK %0d) and takes the 2N command of CK %0d a second time",
                            d, gear_lag_t[r], now - 1));
          return;
        end
    endfunction

    // JESD79-4, Gear-down Mode: after a self-refresh exit only REF may come
    // before the gear-down MRS. An SRE is let through as well, because the
    // device is reset to 1N mode in self-refresh again.
    function void gear_exec_checks(int r, dev_cmd_e c, bit [8:0] exec, bit [1:0] bg, bit [1:0] ba, bit [17:0] a);
      if (c == DEV_REF) return;
      if (gear_state[r] == GEAR_1N && init_step[r] == INIT_DONE) begin
        if (c == DEV_MRS && {bg[0], ba} == 3 && a[MR3_GEAR]) return;
        fail(r, $sformatf("gear-down: %s in 1N mode after the self-refresh exit at CK %0d, only REF may come before the gear-down MRS",
                          c.name(), gear_exit_t[r]));
        return;
      end
      for (int d = 0; d < 9; d++)
        if (exec[d] && gear_lag[r][d]) begin
          fail(r, $sformatf("gear-down: device %0d takes %s in 1N mode, it dropped the gear-down MRS at CK %0d and only REF may come before one",
                            d, c.name(), gear_lag_t[r]));
          return;
        end
    endfunction

    // Arms one fault for the next self-refresh exit of rank r.
    function void gear_arm(int r, int kind, bit [8:0] mask);
      gear_arm_kind[r]    = kind;
      gear_arm_mask[r]    = mask;
      gear_arm_t[r]       = now;
      gear_arm_hit_t[r]   = NEVER;
      gear_arm_hit_cmd[r] = DEV_NONE;
    endfunction

    function void gear_inject(int r, dev_cmd_e c, bit sre_cmd, bit [1:0] bg, bit [1:0] ba, bit [17:0] a);
      bit hit;
      if (gear_arm_kind[r] == GEAR_ARM_NONE || gear_exit_t[r] == NEVER || gear_exit_t[r] <= gear_arm_t[r]) return;
      case (gear_arm_kind[r])
        GEAR_ARM_MRS: hit = gear_state[r] == GEAR_1N && c == DEV_MRS && {bg[0], ba} == 3 && a[MR3_GEAR];
        GEAR_ARM_REF: hit = c == DEV_REF && !sre_cmd;
        default:      hit = gear_first[r];
      endcase
      if (!hit) return;
      errm.flip_mask |= gear_arm_mask[r];
      gear_arm_hit_t[r]   = now;
      gear_arm_hit_cmd[r] = sre_cmd ? DEV_SRE : c;
      gear_arm_hit_1n[r]  = gear_state[r] == GEAR_1N;
      gear_arm_kind[r]    = GEAR_ARM_NONE;
    endfunction

    // One CK of a device in 1N mode. Returns 0 when the CK carries no
    // command to decode.
    function bit gear_entry(int r, bit cs_n, bit [31:0] pins);
      if (gear_state[r] == GEAR_SYNC && now == gear_mrs_t[r] + 1 && !gear_mrs_held[r] &&
          pins != gear_mrs_pins[r])
        fail(r, "gear-down: pins of the gear-down MRS not held for two CK");
      if (cs_n) return 1;
      if (cfg.gear_down && cs_low_t[r] == now - 1 && pins == cs_low_pins[r]) begin
        if (!gear_repeat_harmless(pins) && gear_any_listening(r))
          fail(r, $sformatf("gear-down: chip select low in CK %0d and %0d with the same command while the device is in 1N mode",
                            now - 1, now));
        return 0;
      end
      cs_low_t[r]    = now;
      cs_low_pins[r] = pins;
      case (gear_state[r])
        GEAR_SYNC: begin
          if (pins[26:23] != 4'b1111) begin
            fail(r, $sformatf("gear-down: command in 1N mode %0d CK after the gear-down MRS, sync pulse expected",
                              now - gear_mrs_t[r]));
            return 0;
          end
          if (now - gear_mrs_t[r] < tsync_gear())
            fail(r, $sformatf("gear-down: sync pulse %0d CK after the gear-down MRS, tSYNC_GEAR is %0d CK",
                              now - gear_mrs_t[r], tsync_gear()));
          if (((now - gear_mrs_t[r]) & 1) != 0)
            fail(r, $sformatf("gear-down: sync pulse an odd number of CK (%0d) after the gear-down MRS",
                              now - gear_mrs_t[r]));
          gear_state[r]  = GEAR_CMD;
          gear_sync_t[r] = now;
          if (gear_exit_t[r] != NEVER) gear_dll_until[r] = now + cfg.tdllk;
          return 0;
        end
        GEAR_CMD: begin
          fail(r, $sformatf("gear-down: command %0d CK after the sync pulse, tCMD_GEAR is %0d CK",
                            now - gear_sync_t[r], tcmd_gear()));
          return 0;
        end
        default: return 1;
      endcase
    endfunction

    // ------------------------------------------------------------------------
    // Data bus occupancy
    // ------------------------------------------------------------------------
    // Bursts of one direction on one rank may abut. A change of rank needs one
    // idle CK, and a read followed by a write needs two (postamble, preamble).
    function void claim_bus(int rank, bit write, longint start, longint stop);
      burst_t b;
      foreach (bursts[i]) begin
        burst_t o;
        burst_t first, second;
        longint gap;
        o = bursts[i];
        if (o.start <= start) begin first = o; second.start = start; second.stop = stop; second.rank = rank; second.write = write; end
        else begin first.start = start; first.stop = stop; first.rank = rank; first.write = write; second = o; end
        gap = 0;
        if (first.rank != second.rank || first.write != second.write) gap = 1;
        if (!first.write && second.write) gap = 2;
        if (second.start < first.stop + gap && first.start < second.stop)
          fail(rank, $sformatf("data bus collision: %s rank %0d CK %0d-%0d against %s rank %0d CK %0d-%0d",
                               first.write ? "write" : "read", first.rank, first.start, first.stop - 1,
                               second.write ? "write" : "read", second.rank, second.start, second.stop - 1));
      end
      b.start = start;
      b.stop  = stop;
      b.rank  = rank;
      b.write = write;
      bursts.push_back(b);
      while (bursts.size() > 0 && bursts[0].stop + 64 < now) void'(bursts.pop_front());
    endfunction

    // ------------------------------------------------------------------------
    // Per-CK entry
    // ------------------------------------------------------------------------
    // Returns the command that the rank executed at this CK, for the PHY
    // model's write and read enable checks.
    function dev_cmd_e ck(longint t, bit reset_n, bit [1:0] cke, bit [1:0] cs_n, bit [1:0] odt,
                          bit act_n, bit ras_n, bit cas_n, bit we_n, bit [1:0] bg, bit [1:0] ba,
                          bit [17:0] addr, bit par, output int cmd_rank);
      dev_cmd_e result;
      now = t;
      result = DEV_NONE;
      cmd_rank = 0;
      retire_writes();

      // reset
      if (!reset_n) begin
        if (reset_n_q) begin
          reset_fall_t = t;
          power_on_state();
          mem.delete();
        end
        reset_n_q = 0;
        return DEV_NONE;
      end
      if (!reset_n_q) begin
        reset_rise_t = t;
        if (t - reset_fall_t < 4 * longint'(cfg.reset_low_clk))
          fail(0, $sformatf("RESET_n low for %0d CK, programmed %0d clocks", t - reset_fall_t, cfg.reset_low_clk));
        for (int r = 0; r < 2; r++) begin
          init_step[r] = INIT_CKE_LOW;
          gear_reset(r);
        end
      end
      reset_n_q = 1;

      for (int r = 0; r < 2; r++) begin
        dev_cmd_e c;
        if (r == 1 && !cfg.two_ranks) begin
          if (!cs_n[r] && cke[r]) fail(r, "command to the absent rank 1");
          continue;
        end
        c = rank_ck(r, cke[r], cs_n[r], act_n, ras_n, cas_n, we_n, bg, ba, addr, par);
        if (c != DEV_NONE) begin
          result = c;
          cmd_rank = r;
        end
      end
      last_pins   = {act_n, ras_n, cas_n, we_n, bg, ba, par, addr};
      last_pins_t = t;
      odt_ck(odt);
      check_refresh();
      return result;
    endfunction

    function dev_cmd_e rank_ck(int r, bit cke, bit cs_n, bit act_n, bit ras_n, bit cas_n,
                               bit we_n, bit [1:0] bg_pin, bit [1:0] ba_pin, bit [17:0] addr_pin,
                               bit par);
      bit [17:0] a;
      bit [1:0] bg, ba;
      bit [31:0] pins;
      dev_cmd_e c;
      bit sre_cmd;
      bit [8:0] exec;
      a  = addr_pin;
      bg = bg_pin;
      ba = ba_pin;

      // CKE edges
      if (cke != cke_q[r]) begin
        if (cke) begin
          if (init_step[r] == INIT_DONE) errm.cke_rise(now, r, sr[r]);
          cke_rise_t[r] = now;
          if (init_step[r] == INIT_CKE_LOW) begin
            if (now - reset_rise_t < 4 * longint'(cfg.cke_low_clk))
              fail(r, $sformatf("CKE raised %0d CK after RESET_n, programmed %0d clocks",
                                now - reset_rise_t, cfg.cke_low_clk));
            init_step[r] = INIT_MRS;
            xpr_until[r] = now + cfg.txpr;
          end else if (init_step[r] == INIT_RESET) begin
            fail(r, "CKE high while RESET_n low");
          end else if (sr[r]) begin
            log_cmd(r, DEV_SRX, 0, 0, 0);
            if (now - cke_fall_t[r] < cfg.tckesr) fail(r, "tCKESR violated");
            sr[r] = 0;
            gear_reset(r);
            gear_exit_t[r] = now;
            xs_until[r]    = now + cfg.txs;
            xsdll_until[r] = now + cfg.txsdll;
            last_ref_t[r]  = now;
          end else if (pd[r]) begin
            log_cmd(r, DEV_PDX, 0, 0, 0);
            if (now - cke_fall_t[r] < cfg.tcke) fail(r, "tCKE (power-down low time) violated");
            pd[r] = 0;
            xp_until[r] = now + cfg.txp;
          end
        end else begin
          cke_fall_t[r] = now;
          if (init_step[r] == INIT_DONE) begin
            if (now - cke_rise_t[r] < cfg.tcke) fail(r, "tCKE (CKE high time) violated");
            // a REF in the same CK is self-refresh entry, decoded below
            if (cs_n) begin
              train_checks(r, DEV_PDE);
              pd[r] = 1;
              n_pde++;
              log_cmd(r, DEV_PDE, 0, 0, 0);
            end
          end else if (init_step[r] != INIT_RESET && init_step[r] != INIT_CKE_LOW) begin
            fail(r, "CKE dropped during initialization");
          end
        end
        cke_q[r] = cke;
      end

      // gear-down: sample every other CK, the second CK must hold the command
      pins = {act_n, ras_n, cas_n, we_n, bg_pin, ba_pin, par, addr_pin};
      cur_pins = pins;
      if (gear_state[r] == GEAR_CMD && now >= gear_sync_t[r] + tcmd_gear()) begin
        gear_state[r] = GEAR_2N;
        gear[r]       = 1;
        gear_phase[r] = gear_sync_t[r];
        held_valid[r] = 0;
        gear_first[r] = gear_exit_t[r] != NEVER;
      end
      if (gear[r]) begin
        if (((now - gear_phase[r]) & 1) != 0) begin
          if (held_valid[r]) begin
            if (cs_n)
              fail(r, "gear-down: chip select not held for the second CK");
            else if (pins != held_pins[r])
              fail(r, "gear-down: command and address not held for the second CK");
            else
              gear_lag_repeat(r, pins);
          end else if (!cs_n) begin
            fail(r, "gear-down: command on the second CK of a 2N slot");
          end
          held_valid[r] = 0;
          return DEV_NONE;
        end
        held_valid[r] = !cs_n;
        held_pins[r]  = pins;
      end else if (!gear_entry(r, cs_n, pins)) begin
        return DEV_NONE;
      end

      if (cs_n) return DEV_NONE;

      if (r == 1 && cfg.mirror) unmirror(a, ba, bg);

      // command decode
      if (!act_n) c = DEV_ACT;
      else begin
        case ({ras_n, cas_n, we_n})
          3'b000: c = DEV_MRS;
          3'b001: c = DEV_REF;
          3'b010: c = a[10] ? DEV_PREA : DEV_PRE;
          3'b100: c = DEV_WR;
          3'b101: c = DEV_RD;
          3'b110: c = a[10] ? DEV_ZQCL : DEV_ZQCS;
          3'b111: c = DEV_NOP;
          default: begin
            fail(r, $sformatf("reserved command RAS_n/CAS_n/WE_n = %b", {ras_n, cas_n, we_n}));
            return DEV_NONE;
          end
        endcase
      end
      if (c == DEV_NOP) return DEV_NONE;
      if (c == DEV_ACT && addr_pin[16:14] != {ras_n, cas_n, we_n})
        fail(r, "ACT with m_dfi_address[16:14] different from RAS_n, CAS_n, WE_n");

      // Even parity over the command and address pins. A bad PAR from the
      // controller is an error; injected flips reach single devices below.
      if (cfg.capar && cfg.build_capar && parity_check_en)
        if (^{act_n, ras_n, cas_n, we_n, bg_pin, ba_pin, addr_pin[17], addr_pin[13:0], par} != 1'b0)
          fail(r, $sformatf("CA parity error on %s",
                            !act_n ? "ACT" : $sformatf("command %b", {ras_n, cas_n, we_n})));

      sre_cmd = c == DEV_REF && !cke && cke_rise_t[r] < now && cke_fall_t[r] == now;
      if (!cke && !sre_cmd) begin
        fail(r, $sformatf("%s to a rank with CKE low", c.name()));
        return DEV_NONE;
      end
      if (c == DEV_WR || c == DEV_RD) odt_command(r, c, 0);
      else if (c == DEV_MRS && (pda_mode(r) || {bg[0], ba} == 3)) odt_command(r, c, 1);

      // per-device execution
      gear_inject(r, c, sre_cmd, bg, ba, a);
      gear_first[r] = 0;
      exec = errm.command(now, r, sre_cmd ? DEV_SRE : c, bg, ba, a,
                          (c == DEV_ACT) ? int'({a[17], ras_n, cas_n, we_n, a[13:0]}) : row[r][bg * 4 + ba],
                          mpr_mode(r));
      if (exec == '0) return dropped(r, c, sre_cmd, bg, ba, a);
      if (cfg.gear_down) gear_exec_checks(r, c, exec, bg, ba, a);

      // JESD79-4, Per DRAM Addressability: a device in PDA mode takes MRS only
      if (c != DEV_MRS)
        for (int d = 0; d < 9; d++)
          if (exec[d] && mr[r][d][3][MR3_PDA]) begin
            fail(r, $sformatf("%s while the rank is in PDA mode (device %0d)", sre_cmd ? "SRE" : c.name(), d));
            break;
          end

      // self-refresh entry: REF with CKE going low
      if (sre_cmd) begin
        common_checks(r, c);
        for (int b = 0; b < 16; b++) check_closed(r, b, "SRE");
        sr[r] = 1;
        pd[r] = 0;
        n_sre++;
        log_cmd(r, DEV_SRE, bg, ba, a);
        errm.sre(now, r);
        return DEV_SRE;
      end

      common_checks(r, c);
      log_cmd(r, c, bg, ba, a);
      case (c)
        DEV_ACT:  do_act(r, bg, ba, {a[17], ras_n, cas_n, we_n, a[13:0]});
        DEV_RD:   do_rd(r, bg, ba, a);
        DEV_WR:   do_wr(r, bg, ba, a);
        DEV_PRE:  do_pre(r, bg * 4 + ba);
        DEV_PREA: for (int b = 0; b < 16; b++) do_pre(r, b);
        DEV_REF:  do_ref(r);
        DEV_MRS:  do_mrs(r, {bg[0], ba}, a);
        DEV_ZQCL, DEV_ZQCS: do_zq(r, c);
        default: ;
      endcase
      return c;
    endfunction

    // No device executed the command. A dropped SRE still takes CKE low, and
    // the data of a dropped WR still arrives on DQ.
    function dev_cmd_e dropped(int r, dev_cmd_e c, bit sre_cmd, bit [1:0] bg, bit [1:0] ba, bit [17:0] a);
      if (print_en) env.note($sformatf("DRAM CK %0d rank %0d %s dropped by every device", now, r, sre_cmd ? "SRE" : c.name()));
      if (sre_cmd) begin
        pd[r] = 1;
        n_pde++;
        log_cmd(r, DEV_PDE, 0, 0, 0);
        errm.sre(now, r);
        return DEV_NONE;
      end
      if (c == DEV_WR) begin
        wr_pend_t w;
        longint start;
        start = now + cfg.wl();
        claim_bus(r, 1, start, start + burst_beats() / 2);
        w.rank       = r;
        w.key        = 0;
        w.start_beat = 2 * start;
        w.beats      = burst_beats();
        w.pda        = 0;
        w.t_cmd      = now;
        w.drop       = '1;
        wr_pend.push_back(w);
      end
      return c;
    endfunction

    function void log_cmd(int r, dev_cmd_e c, bit [1:0] bg, bit [1:0] ba, bit [17:0] a);
      cmd_rec_t rec;
      if (print_en) env.note($sformatf("DRAM CK %0d rank %0d %s BG %0d BA %0d A 0x%05h", now, r, c.name(), bg, ba, a));
      if (!log_en) return;
      rec.t    = now;
      rec.rank = r;
      rec.cmd  = c;
      rec.bg   = bg;
      rec.ba   = ba;
      rec.row  = a;
      rec.col  = a[9:0];
      rec.ap   = a[10];
      rec.addr = a;
      log.push_back(rec);
    endfunction

    // ------------------------------------------------------------------------
    // Checks shared by every command
    // ------------------------------------------------------------------------
    function void common_checks(int r, dev_cmd_e c);
      if (init_step[r] < INIT_MRS) fail(r, $sformatf("%s before CKE high after reset", c.name()));
      need(r, xpr_until[r], $sformatf("tXPR before %s", c.name()));
      need(r, ref_until[r], $sformatf("tRFC before %s", c.name()));
      need(r, zq_until[r], $sformatf("tZQ before %s", c.name()));
      need(r, xp_until[r], $sformatf("tXP before %s", c.name()));
      // only reads need the locked DLL, so tXSDLL and tDLLK hold back RD alone
      if (c == DEV_RD) need(r, xsdll_until[r], "tXSDLL before RD");
      else need(r, xs_until[r], $sformatf("tXS before %s", c.name()));
      if (c == DEV_MRS) need(r, mrs_t[r] + cfg.tmrd, "tMRD");
      else need(r, mod_until[r], $sformatf("tMOD before %s", c.name()));
      if (c == DEV_MRS) need(r, pda_mrd_until[r], "tMRD_PDA after a PDA burst");
      else need(r, pda_mod_until[r], $sformatf("tMOD_PDA after a PDA burst before %s", c.name()));
      pda_wait_check(r, c);
      // the parity recovery precharges every awake rank and rewrites its MR5,
      // also on a rank still in its power-up sequence
      if (init_step[r] != INIT_DONE &&
          !((c == DEV_PREA || (c == DEV_MRS && init_step[r] == INIT_ZQ)) && (errm.par_seen[0] || errm.par_seen[1]))) begin
        if (init_step[r] == INIT_ZQ) begin
          if (c != DEV_ZQCL) fail(r, $sformatf("%s during initialization, ZQCL expected", c.name()));
        end else if (c != DEV_MRS) begin
          fail(r, $sformatf("%s during initialization, MRS expected", c.name()));
        end
      end
      if (c == DEV_RD) need(r, dll_until[r], "tDLLK before RD");
      if (c == DEV_RD) need(r, gear_dll_until[r], "tDLLK from the gear-down sync pulse before RD");
      if (mpr_mode(r) && !(c == DEV_RD || c == DEV_MRS))
        fail(r, $sformatf("%s while the rank is in MPR mode", c.name()));
      train_checks(r, c);
    endfunction

    function void check_closed(int r, int b, string what);
      if (open[r][b]) fail(r, $sformatf("%s with bank %0d open", what, b));
      need(r, precharged_t(r, b) + cfg.trp, $sformatf("tRP before %s (bank %0d)", what, b));
    endfunction

    // ------------------------------------------------------------------------
    // Write recovery and write-to-read
    // ------------------------------------------------------------------------
    // With write CRC and DM both on, JESD79-4 gives tWR_CRC_DM, tWTR_S_CRC_DM
    // and tWTR_L_CRC_DM in place of the plain values. The model holds the
    // TIM12 fields at their reset values, and a test that writes TIM12 sets
    // them here as well.
    int twr_crc_dm    = 30;
    int twtr_s_crc_dm = 10;
    int twtr_l_crc_dm = 18;

    function bit crc_dm();
      return burst_beats() == 10 && cfg.dm;
    endfunction

    function int twr_in_force();
      return crc_dm() ? twr_crc_dm : cfg.twr;
    endfunction

    function int twtr_s_in_force();
      return crc_dm() ? twtr_s_crc_dm : cfg.twtr_s;
    endfunction

    function int twtr_l_in_force();
      return crc_dm() ? twtr_l_crc_dm : cfg.twtr_l;
    endfunction

    function string twr_name();
      return crc_dm() ? "tWR_CRC_DM" : "tWR";
    endfunction

    function string twtr_name(bit long_form);
      return {long_form ? "tWTR_L" : "tWTR_S", crc_dm() ? "_CRC_DM" : ""};
    endfunction

    // ------------------------------------------------------------------------
    // Auto-precharge
    // ------------------------------------------------------------------------
    // JESD79-4, Read and Write with Auto-Precharge: the internal precharge of
    // an RDA or WRA starts once its read or write recovery has passed and
    // tRAS has passed since the ACT (tRAS lockout). The next ACT of the bank
    // waits tRP after that point, whatever tRC allows.
    //
    // The point is worked out again at every check from the timings in
    // force, because an apply that raises tRTP, tWR or tRAS also holds the
    // commands after it to the new values against an RDA or WRA before it.
    longint ap_cmd_t[2][16];
    longint ap_base_t[2][16];
    bit     ap_write[2][16];
    bit     ap_last[2][16];

    function void auto_precharge(int r, int b, bit write, longint base);
      ap_cmd_t[r][b]  = now;
      ap_base_t[r][b] = base;
      ap_write[r][b]  = write;
      ap_last[r][b]   = 1;
      open[r][b]      = 0;
    endfunction

    function longint ap_point(int r, int b);
      longint p;
      p = ap_base_t[r][b] + (ap_write[r][b] ? twr_in_force() : cfg.trtp);
      if (p < act_t[r][b] + cfg.tras) p = act_t[r][b] + cfg.tras;
      return p;
    endfunction

    // Last precharge of the bank, explicit or internal
    function longint precharged_t(int r, int b);
      return ap_last[r][b] ? ap_point(r, b) : pre_t[r][b];
    endfunction

    function void auto_precharge_check(int r, int b);
      longint p;
      if (!ap_last[r][b]) return;
      p = ap_point(r, b);
      if (now < p + cfg.trp)
        fail(r, $sformatf("ACT %0d CK after the internal precharge of bank %0d, tRP is %0d CK (ACT at CK %0d, %s at CK %0d, precharge at CK %0d, next ACT legal from CK %0d)",
                          now - p, b, cfg.trp, act_t[r][b], ap_write[r][b] ? "WRA" : "RDA",
                          ap_cmd_t[r][b], p, p + cfg.trp));
    endfunction

    // ------------------------------------------------------------------------
    // Commands
    // ------------------------------------------------------------------------
    function void do_act(int r, int bg, int ba, int row_addr);
      int b;
      b = bg * 4 + ba;
      n_act++;
      if (open[r][b]) fail(r, $sformatf("ACT to open bank %0d", b));
      auto_precharge_check(r, b);
      need(r, precharged_t(r, b) + cfg.trp, $sformatf("tRP (bank %0d)", b));
      need(r, act_t[r][b] + cfg.trc, $sformatf("tRC (bank %0d)", b));
      need(r, last_act_bg[r][bg] + cfg.trrd_l, $sformatf("tRRD_L (group %0d)", bg));
      need(r, last_act_rank[r] + cfg.trrd_s, "tRRD_S");
      if (faw[r].size() == 4) begin
        need(r, faw[r][0] + cfg.tfaw, "tFAW");
        void'(faw[r].pop_front());
      end
      faw[r].push_back(now);
      open[r][b]  = 1;
      row[r][b]   = row_addr;
      act_t[r][b] = now;
      last_act_bg[r][bg] = now;
      last_act_rank[r]   = now;
    endfunction

    function void cas_checks(int r, int bg, int ba, bit write);
      int b;
      b = bg * 4 + ba;
      if (!open[r][b]) fail(r, $sformatf("%s to closed bank %0d", write ? "WR" : "RD", b));
      need(r, act_t[r][b] + cfg.trcd - cfg.al, $sformatf("tRCD (bank %0d)", b));
      need(r, last_cas_bg[r][bg] + cfg.tccd_l, $sformatf("tCCD_L (group %0d)", bg));
      need(r, last_cas_rank[r] + cfg.tccd_s, "tCCD_S");
      // A rank switch after a write counts from the end of its burst on DQ.
      if (!write) begin
        need(r, last_wr_end_bg[r][bg] + twtr_l_in_force(), $sformatf("%s (group %0d)", twtr_name(1), bg));
        need(r, last_wr_end_rank[r] + twtr_s_in_force(), twtr_name(0));
        if (last_rd_rank != r) need(r, last_rd_cmd + cfg.tr2r_rank, "TIM10.R2R_RANK");
        if (last_wr_rank != r) begin
          need(r, last_wr_cmd + cfg.tw2r_rank, "TIM11.W2R_RANK");
          need(r, last_wr_stop + cfg.tw2r_rank - cfg.rl(), "TIM11.W2R_RANK from the end of the write burst");
        end
        last_rd_cmd  = now;
        last_rd_rank = r;
      end else begin
        need(r, last_rd_cmd + cfg.trtw, "TIM10.RTW");
        if (last_wr_rank != r)
          need(r, last_wr_stop + cfg.tw2w_rank - cfg.wl(), "TIM10.W2W_RANK from the end of the write burst");
        last_wr_cmd  = now;
        last_wr_rank = r;
      end
      last_cas_bg[r][bg] = now;
      last_cas_rank[r]   = now;
    endfunction

    function void do_rd(int r, bit [1:0] bg, bit [1:0] ba, bit [17:0] a);
      int b;
      longint k, start;
      bit [575:0] burst;
      b = bg * 4 + ba;
      n_rd++;
      start = now + cfg.rl();
      if (mpr_mode(r)) begin
        bit [7:0] pat;
        mpr_read(r, bg, ba, a);
        pat = cfg.mpr_pattern[ba];
        for (int i = 0; i < 8; i++) burst[72*i +: 72] = {72{pat[7 - i]}};
      end else begin
        cas_checks(r, bg, ba, 0);
        k = key(r, bg, ba, row[r][b], a[9:0]);
        burst = mem.exists(k) ? mem[k] : '0;
        if (trace_en && k == trace_key) env.note($sformatf("DRAM trace: RD at CK %0d returns %018h", now, burst[71:0]));
        rd_t[r][b] = now;
        if (a[10]) auto_precharge(r, b, 0, now + cfg.al);
      end
      train_read(r, start);
      claim_bus(r, 0, start, start + 4);
      for (int i = 0; i < 8; i++) begin
        bit [71:0] d;
        bit [8:0] dbi_n;
        d = burst[72*i +: 72];
        dbi_n = '1;
        if (cfg.rdbi) begin
          for (int l = 0; l < 9; l++) begin
            if (zeros(d[8*l +: 8]) > 4) begin
              d[8*l +: 8] = ~d[8*l +: 8];
              dbi_n[l] = 0;
            end
          end
        end
        // a device that dropped the RD drives nothing, and POD termination pulls its lane high
        for (int l = 0; l < 9; l++)
          if (errm.cur_drop[l]) begin
            d[8*l +: 8] = 8'hFF;
            dbi_n[l]    = 1'b1;
          end
        if (rd_dq.exists(2 * start + i)) fail(r, "two reads drive one DQ beat");
        rd_dq[2 * start + i] = {dbi_n, d};
        if (i % 2 == 0) errm.rd_rank[2 * start + i] = r;
      end
      read_beats_out += 8;
    endfunction

    static function int zeros(bit [7:0] v);
      int n;
      n = 0;
      for (int i = 0; i < 8; i++) if (!v[i]) n++;
      return n;
    endfunction

    function void do_wr(int r, bit [1:0] bg, bit [1:0] ba, bit [17:0] a);
      int b;
      longint start;
      wr_pend_t w;
      b = bg * 4 + ba;
      n_wr++;
      if (mpr_mode(r)) begin
        fail(r, "WR in MPR mode is not modelled");
        return;
      end
      cas_checks(r, bg, ba, 1);
      start = now + cfg.wl();
      claim_bus(r, 1, start, start + burst_beats() / 2);
      w.rank       = r;
      w.key        = key(r, bg, ba, row[r][b], a[9:0]);
      w.start_beat = 2 * start;
      if (trace_en && w.key == trace_key) env.note($sformatf("DRAM trace: WR at CK %0d", now));
      w.beats      = burst_beats();
      w.pda        = 0;
      w.t_cmd      = now;
      w.drop       = errm.cur_drop;
      wr_pend.push_back(w);
      wr_end_t[r][b]         = start + burst_beats() / 2;
      last_wr_end_bg[r][bg]  = start + burst_beats() / 2;
      last_wr_end_rank[r]    = start + burst_beats() / 2;
      last_wr_stop           = start + burst_beats() / 2;
      if (a[10]) auto_precharge(r, b, 1, start + burst_beats() / 2);
    endfunction

    function void do_pre(int r, int b);
      n_pre++;
      if (!open[r][b]) return;
      need(r, act_t[r][b] + cfg.tras, $sformatf("tRAS (bank %0d)", b));
      need(r, rd_t[r][b] + cfg.al + cfg.trtp, $sformatf("tRTP (bank %0d)", b));
      need(r, wr_end_t[r][b] + twr_in_force(), $sformatf("%s (bank %0d)", twr_name(), b));
      open[r][b]    = 0;
      pre_t[r][b]   = now;
      ap_last[r][b] = 0;
    endfunction

    function void do_ref(int r);
      n_ref++;
      for (int b = 0; b < 16; b++) check_closed(r, b, "REF");
      ref_until[r]  = now + rfc_ck();
      last_ref_t[r] = now;
    endfunction

    function void check_refresh();
      for (int r = 0; r < cfg.ranks(); r++) begin
        if (cfg.ref_en && init_step[r] == INIT_DONE) errm.check_refresh(now, r, sr[r], ref_limit_ck());
        if (!cfg.ref_en || init_step[r] != INIT_DONE || sr[r] || ref_overdue[r]) continue;
        if (now - last_ref_t[r] > ref_limit_ck()) begin
          ref_overdue[r] = 1;
          fail(r, $sformatf("no REF for %0d CK (limit %0d)", now - last_ref_t[r], ref_limit_ck()));
        end
      end
    endfunction

    function void do_mrs(int r, int index, bit [17:0] op);
      int order[7] = '{3, 6, 5, 4, 2, 1, 0};
      n_mrs++;
      if (index > 6) begin
        fail(r, $sformatf("MRS to MR%0d", index));
        return;
      end
      for (int b = 0; b < 16; b++) check_closed(r, b, "MRS");
      // The parity recovery writes MR5 on every rank, also in mid-sequence,
      // which leaves the sequence where it was once MR5 has been taken.
      if (init_step[r] >= INIT_MRS && init_step[r] < INIT_ZQ &&
          !(index == 5 && (errm.par_seen[0] || errm.par_seen[1]) && init_step[r] > INIT_MRS + 2)) begin
        int expect_index;
        expect_index = order[init_step[r] - INIT_MRS];
        // after a parity alert the sequence may restart at any step already reached
        if (index != expect_index && errm.par_seen[r])
          for (int k = 0; k < init_step[r] - INIT_MRS; k++)
            if (order[k] == index) begin
              init_step[r] = INIT_MRS + k;
              expect_index = index;
            end
        if (index != expect_index)
          fail(r, $sformatf("power-up MRS order: MR%0d where MR%0d was due", index, expect_index));
        if (op != cfg.mr[r][index])
          fail(r, $sformatf("MR%0d opcode 0x%05h, firmware wrote 0x%05h", index, op, cfg.mr[r][index]));
        init_step[r]++;
      end
      if (index == 3 && op[MR3_GEAR] && gear_state[r] == GEAR_1N) begin
        gear_state[r]    = GEAR_SYNC;
        gear_mrs_t[r]    = now;
        gear_mrs_pins[r] = cur_pins;
        gear_mrs_held[r] = last_pins_t == now - 1 && last_pins == cur_pins;
        for (int d = 0; d < 9; d++) gear_lag[r][d] = errm.cur_drop[d];
        if (errm.cur_drop != '0) begin
          gear_lag_t[r] = now;
          env.note($sformatf("DRAM CK %0d rank %0d: devices 0x%03h dropped the gear-down MRS and stay in 1N mode", now, r,
                             errm.cur_drop));
        end
      end
      train_mrs(r, index, op);
      mrs_t[r]     = now;
      mod_until[r] = now + cfg.tmod;
      if (index == 0) dll_until[r] = now + cfg.tdllk;
      if (pda_mode(r)) begin
        wr_pend_t w;
        longint start;
        start = now + cfg.wl();
        // With write CRC the burst is BL10 like a write burst (interface
        // specification, section 5.2).
        claim_bus(r, 1, start, start + burst_beats() / 2);
        // The register changes at the end of the burst, and tMRD_PDA is the
        // greater of 16 nCK and 10 ns, 16 CK up to DDR4-3200.
        pda_mod_until[r] = start + burst_beats() / 2 + cfg.tmod;
        pda_mrd_until[r] = start + burst_beats() / 2 + 16;
        pda_wait_mark(r);
        w.rank       = r;
        w.key        = 0;
        w.start_beat = 2 * start;
        w.beats      = burst_beats();
        w.pda        = 1;
        w.pda_index  = index;
        w.pda_op     = op;
        w.t_cmd      = now;
        w.drop       = errm.cur_drop;
        wr_pend.push_back(w);
      end else begin
        for (int d = 0; d < 9; d++) if (!errm.cur_drop[d]) mr[r][d][index] = op;
        // The parity recovery restores MR3 through PDA when a PDA mode change
        // is in doubt, so a burst may follow although no device needs it.
        // Only an MR3 that leaves PDA mode is sent that way.
        if (index == 3 && !op[MR3_PDA]) begin
          wr_pend_t w;
          w.rank       = r;
          w.key        = 0;
          w.start_beat = 2 * (now + cfg.wl());
          w.beats      = burst_beats();
          w.pda        = 1;
          w.pda_index  = index;
          w.pda_op     = op;
          w.t_cmd      = now;
          w.drop       = '1;
          pda_spare.push_back(w);
        end
      end
    endfunction

    function bit beat_owned(longint beat);
      foreach (wr_pend[k])
        if (beat >= wr_pend[k].start_beat && beat < wr_pend[k].start_beat + wr_pend[k].beats) return 1;
      return 0;
    endfunction

    // A spare PDA burst is dropped once its beats are on DQ or can no
    // longer come. It never takes a beat of a pending WR or PDA MRS, which
    // another rank may place inside its window.
    function void retire_spare();
      while (pda_spare.size() > 0) begin
        wr_pend_t w;
        bit complete;
        w = pda_spare[0];
        complete = 1;
        for (int i = 0; i < w.beats; i++) if (!wr_dq.exists(w.start_beat + i)) complete = 0;
        for (int i = 0; i < w.beats + 2; i++) if (beat_owned(w.start_beat + i)) complete = 0;
        if (complete)
          for (int i = 0; i < w.beats + 2; i++) wr_dq.delete(w.start_beat + i);
        else if (w.start_beat + w.beats + 32 > 2 * now) break;
        void'(pda_spare.pop_front());
      end
    endfunction

    function void do_zq(int r, dev_cmd_e c);
      for (int b = 0; b < 16; b++) check_closed(r, b, c.name());
      zq_until[r] = now + ((c == DEV_ZQCL) ? cfg.tzqinit : cfg.tzqcs);
      if (init_step[r] == INIT_ZQ) begin
        init_step[r]  = INIT_DONE;
        last_ref_t[r] = now;

      end
    endfunction

    // ------------------------------------------------------------------------
    // Write data capture
    // ------------------------------------------------------------------------
    function void push_write_beat(longint beat_time, bit [71:0] data, bit [8:0] mask_n);
      if (wr_dq.exists(beat_time)) env.error($sformatf("PHY drove DQ beat %0d twice", beat_time));
      wr_dq[beat_time] = {mask_n, data};
    endfunction

    // A burst is stored as soon as all of its beats are on DQ, which is
    // before any later read of the same column can be decoded. Beats still
    // missing 16 CK after the burst should have ended are an error.
    function void retire_writes();
      retire_spare();
      while (wr_pend.size() > 0) begin
        wr_pend_t w;
        bit [575:0] old_burst, new_burst;
        bit complete;
        bit [8:0] lane_drop;
        bit [8:0] lane_inv;
        w = wr_pend[0];
        complete = 1;
        for (int i = 0; i < w.beats; i++) if (!wr_dq.exists(w.start_beat + i)) complete = 0;
        if (!complete) begin
          if (w.start_beat + w.beats + 32 <= 2 * now) begin
            for (int i = 0; i < w.beats; i++)
              if (!wr_dq.exists(w.start_beat + i)) begin
                fail(w.rank, $sformatf("no write data on DQ beat %0d of the %s at CK %0d",
                                       i, w.pda ? "PDA MRS" : "WR", w.t_cmd));
                break;
              end
            void'(wr_pend.pop_front());
            continue;
          end
          break;
        end
        void'(wr_pend.pop_front());
        old_burst = (!w.pda && mem.exists(w.key)) ? mem[w.key] : '0;
        new_burst = old_burst;
        lane_drop = w.drop;
        lane_inv  = w.pda ? 9'h0 : train_write_fail(w.rank);
        if (!w.pda && w.beats == 10 && w.drop != '1) begin
          bit [80:0] frame[10];
          for (int i = 0; i < 10; i++) frame[i] = wr_dq[w.start_beat + i];
          lane_drop |= errm.crc_check(now, w.rank, (w.start_beat + 11) / 2, frame, ~w.drop);
        end
        if (trace_en && w.key == trace_key) env.note($sformatf("DRAM trace: WR data retired for CK %0d", w.t_cmd));
        for (int i = 0; i < w.beats; i++) begin
          bit [80:0] v;
          v = wr_dq[w.start_beat + i];
          wr_dq.delete(w.start_beat + i);
          if (trace_en && w.key == trace_key) env.note($sformatf("DRAM trace: beat %0d DM_n/DBI_n %03h data %018h", i, v[80:72], v[71:0]));
          if (i >= 8) continue;
          for (int l = 0; l < 9; l++) begin
            bit [7:0] byte_v;
            bit low;
            byte_v = v[8*l +: 8];
            low = !v[72 + l];
            if (cfg.wdbi && low) byte_v = ~byte_v;
            if (lane_inv[l]) byte_v = ~byte_v;
            if (!(cfg.dm && low) && !lane_drop[l]) new_burst[72*i + 8*l +: 8] = byte_v;
          end
        end
        if (w.pda) apply_pda(w, new_burst, w.drop);
        else mem[w.key] = new_burst;
      end
      foreach (wr_dq[bt]) begin
        if (bt < 2 * now - 64) begin
          fail(0, $sformatf("write data on DQ beat %0d with no write command", bt));
          wr_dq.delete(bt);
        end
        break;
      end
    endfunction

    // Per-DRAM addressability: the devices whose DQ0 stays low for the whole
    // burst take the opcode.
    function void apply_pda(wr_pend_t w, bit [575:0] burst, bit [8:0] drop);
      for (int d = 0; d < 9; d++) begin
        int lows;
        if (drop[d]) continue;
        lows = 0;
        for (int i = 0; i < 8; i++) if (!burst[72*i + 8*d]) lows++;
        if (lows == 8) mr[w.rank][d][w.pda_index] = w.pda_op;
        else if (lows != 0) fail(w.rank, $sformatf("PDA burst: DQ0 of device %0d neither low nor high throughout", d));
      end
    endfunction

    // ------------------------------------------------------------------------
    // Backdoor for fault planting
    // ------------------------------------------------------------------------
    function bit flip_bits(int rank, int bg, int ba, int row_addr, int col, int beat, int bit_a, int bit_b);
      longint k;
      k = key(rank, bg, ba, row_addr, col);
      if (!mem.exists(k)) return 0;
      mem[k][72*beat + bit_a] = ~mem[k][72*beat + bit_a];
      if (bit_b >= 0) mem[k][72*beat + bit_b] = ~mem[k][72*beat + bit_b];
      return 1;
    endfunction

    function bit stored(int rank, int bg, int ba, int row_addr, int col, output bit [575:0] burst);
      longint k;
      k = key(rank, bg, ba, row_addr, col);
      burst = mem.exists(k) ? mem[k] : '0;
      return mem.exists(k);
    endfunction

    function bit init_complete(int rank);
      return init_step[rank] == INIT_DONE;
    endfunction

    // ------------------------------------------------------------------------
    // PDA wait of the controller
    // ------------------------------------------------------------------------
    // The interface specification takes tMOD for tMRD_PDA and a five-CK
    // burst with write CRC, so every later command of the rank, another MRS
    // included, waits WL + 4 + tMOD CK after a PDA MRS, or WL + 5 + tMOD.
    // This is longer than the device's own tMRD_PDA checked above.
    longint pda_wait_until[2];
    int     pda_wait_burst[2];

    function void pda_wait_mark(int r);
      pda_wait_burst[r] = mr[r][0][2][MR2_WCRC] ? 5 : 4;
      pda_wait_until[r] = now + cfg.wl() + pda_wait_burst[r] + cfg.tmod;
    endfunction

    function void pda_wait_check(int r, dev_cmd_e c);
      need(r, pda_wait_until[r], $sformatf("PDA wait WL + %0d + tMOD before %s", pda_wait_burst[r], c.name()));
    endfunction

`include "scd_tb_ddr4_train.svh"
`include "scd_tb_ddr4_odt.svh"
  endclass

  scd_tb_ddr4 dram;

endpackage
