// ============================================================================
// scd_tb_ddr4_err.svh : per-device CA parity, write CRC and ALERT_n
// ============================================================================
// Device behavior follows JESD79-4, sections "Command/Address Parity" and
// "CRC Write Data Feature", as reproduced in the Micron MT40A and Alliance
// Memory AS4C256M16D4 data sheets. Timing defaults are the DDR4-3200 limits
// of those sheets: tPAR_ALERT_ON at most PL + 6 ns, tPAR_ALERT_PW 96 to 192
// CK, tCRC_ALERT 3 to 13 ns and tCRC_ALERT_PW 6 to 10 CK.

  localparam int DEVICES = 9;

  typedef struct {
    longint start;
    longint stop;
    int     rank;
    int     dev;
    bit     crc;
    bit     held;
  } alert_pulse_t;

  typedef struct {
    longint    t;
    int        rank;
    int        dev;
    dev_cmd_e  cmd;
    bit [17:0] addr;
  } par_log_t;

  class scd_tb_ddr4_err;
    scd_tb_env env;
    scd_tb_cfg cfg;

    // ------------------------------------------------------------------------
    // Device timing in CK
    // ------------------------------------------------------------------------
    int par_alert_on;
    int par_alert_pw;
    int par_alert_pw_max;
    int crc_alert;
    int crc_alert_pw;

    // JESD79-4 lets a device store a full write before its CRC is checked.
    // The reference document has it drop the write, which is the default.
    bit crc_store_bad;

    // ------------------------------------------------------------------------
    // Per-device state
    // ------------------------------------------------------------------------
    bit     par_on[2][DEVICES];
    bit     par_status[2][DEVICES];
    bit     crc_status[2][DEVICES];
    longint ignore_until[2][DEVICES];
    bit     dv_open[2][DEVICES][16];
    int     dv_row[2][DEVICES][16];
    longint dv_last_ref[2][DEVICES];
    bit     dv_pd[2][DEVICES];
    bit     refresh_failed[2][DEVICES];
    bit     par_seen[2];

    // ------------------------------------------------------------------------
    // Injection
    // ------------------------------------------------------------------------
    // flip_mask is set by the PHY model for the command it presents in this
    // CK. An armed flip waits for the next command of a kind and rank.
    bit [DEVICES-1:0] flip_mask;
    bit               arm_valid;
    dev_cmd_e         arm_cmd;
    int               arm_rank;
    int               arm_skip;
    int               arm_index;
    bit [DEVICES-1:0] arm_mask;
    longint           arm_hit_t;

    // Devices of par_every fail parity on the first ACT, RD or WR to their
    // rank after each MR5 write that clears their status, which is the first
    // command of every replay, until par_every_left failures have been made.
    bit [DEVICES-1:0] par_every[2];
    int               par_every_left;

    // ------------------------------------------------------------------------
    // Results
    // ------------------------------------------------------------------------
    bit [DEVICES-1:0] cur_drop;
    alert_pulse_t     pulses[$];
    par_log_t         par_log[$];
    longint           n_par_err;
    longint           n_crc_err;
    longint           n_mrs_open;
    longint           last_crc_t;
    longint           last_par_t;
    int               rd_rank[longint];

    function new(scd_tb_env e);
      env = e;
      cfg = e.cfg;
      par_alert_pw     = 96;
      par_alert_pw_max = 192;
      crc_alert        = 21;
      crc_alert_pw     = 8;
      last_crc_t       = NEVER;
      last_par_t       = NEVER;
      reset();
    endfunction

    function void reset();
      for (int r = 0; r < 2; r++)
        for (int d = 0; d < DEVICES; d++) begin
          par_on[r][d]       = 0;
          par_status[r][d]   = 0;
          crc_status[r][d]   = 0;
          ignore_until[r][d] = NEVER;
          dv_last_ref[r][d]  = NEVER;
          dv_pd[r][d]        = 0;
          refresh_failed[r][d] = 0;
          for (int b = 0; b < 16; b++) begin
            dv_open[r][d][b] = 0;
            dv_row[r][d][b]  = 0;
          end
        end
      par_seen  = '{0, 0};
      flip_mask = '0;
      arm_valid = 0;
      par_every = '{'0, '0};
      par_every_left = 0;
      cur_drop  = '0;
      rd_rank.delete();
    endfunction

    function void fail(longint now, int r, string what);
      env.error($sformatf("DRAM rank %0d CK %0d: %s", r, now, what));
    endfunction

    function int on_delay();
      // 6 ns at tCK 0.625 ns, rounded up
      return (par_alert_on > 0) ? par_alert_on : cfg.pl + 10;
    endfunction

    // ------------------------------------------------------------------------
    // Injection requests
    // ------------------------------------------------------------------------
    // Flip a CA bit on the devices of mask for the command of kind cmd to
    // rank r that follows skip others of its kind (DEV_NONE for any kind).
    // For MRS, index selects the mode register (-1 for any).
    function void arm(dev_cmd_e cmd, int r, bit [DEVICES-1:0] mask, int skip = 0, int index = -1);
      arm_valid = 1;
      arm_cmd   = cmd;
      arm_rank  = r;
      arm_mask  = mask;
      arm_skip  = skip;
      arm_index = index;
      arm_hit_t = NEVER;
    endfunction

    function void force_pulse(longint start, longint width);
      alert_pulse_t p;
      p.start = start;
      p.stop  = start + width;
      p.rank  = -1;
      p.dev   = -1;
      p.crc   = 0;
      p.held  = 0;
      pulses.push_back(p);
    endfunction

    function void release_forced(longint t);
      foreach (pulses[i]) if (pulses[i].dev < 0 && pulses[i].stop > t) pulses[i].stop = t;
    endfunction

    // One device holds ALERT_n low from start until release_held.
    function void hold_alert(longint start, int r, int d);
      alert_pulse_t p;
      p.start = start;
      p.stop  = FOREVER;
      p.rank  = r;
      p.dev   = d;
      p.crc   = 0;
      p.held  = 1;
      pulses.push_back(p);
    endfunction

    function void release_held(longint t);
      foreach (pulses[i]) if (pulses[i].held && pulses[i].stop > t) pulses[i].stop = t;
    endfunction

    // ------------------------------------------------------------------------
    // ALERT_n, the wired AND of every device of both ranks
    // ------------------------------------------------------------------------
    function bit alert_low(longint t);
      while (pulses.size() > 0 && pulses[0].stop + 4096 < t && pulses[0].stop < t) void'(pulses.pop_front());
      foreach (pulses[i]) if (pulses[i].start <= t && t < pulses[i].stop) return 1;
      return 0;
    endfunction

    function void add_pulse(longint start, int width, int r, int d, bit crc);
      alert_pulse_t p;
      p.start = start;
      p.stop  = start + width;
      p.rank  = r;
      p.dev   = d;
      p.crc   = crc;
      p.held  = 0;
      pulses.push_back(p);
    endfunction

    // ------------------------------------------------------------------------
    // Command entry
    // ------------------------------------------------------------------------
    // Returns the devices that execute the command. rank_row is the row the
    // rank as a whole holds open in the addressed bank.
    function bit [DEVICES-1:0] command(longint now, int r, dev_cmd_e c, bit [1:0] bg, bit [1:0] ba,
                                       bit [17:0] a, int rank_row, bit mpr_mode);
      bit [DEVICES-1:0] exec, flips;
      int b;
      b = bg * 4 + ba;
      flips = flip_mask;
      flip_mask = '0;
      if (par_every_left > 0 && (c == DEV_ACT || c == DEV_RD || c == DEV_WR)) begin
        bit [DEVICES-1:0] ready;
        for (int d = 0; d < DEVICES; d++)
          ready[d] = par_every[r][d] && par_on[r][d] && !par_status[r][d] && now >= ignore_until[r][d];
        if (ready != '0) begin
          flips |= ready;
          par_every_left--;
        end
      end
      if (arm_valid && arm_rank == r && (arm_cmd == c || arm_cmd == DEV_NONE) &&
          (c != DEV_MRS || arm_index < 0 || arm_index == {bg[0], ba})) begin
        if (arm_skip > 0) arm_skip--;
        else begin
          flips |= arm_mask;
          arm_valid = 0;
          arm_hit_t = now;
        end
      end

      exec = '0;
      if (flips != '0) par_seen[r] = 1;
      for (int d = 0; d < DEVICES; d++) begin
        if (now < ignore_until[r][d]) continue;
        if (flips[d] && cfg.capar && cfg.build_capar && par_on[r][d] && !par_status[r][d]) begin
          parity_error(now, r, d, c, a);
          continue;
        end
        // A device whose error status was never cleared executes whatever the
        // flipped pins decode to, which is a silent corruption.
        if (flips[d] && cfg.capar && cfg.build_capar && par_status[r][d])
          fail(now, r, $sformatf("device %0d executes %s with a flipped CA bit, its MR5 parity error status was never cleared",
                                 d, c.name()));
        exec[d] = 1;
      end
      cur_drop = ~exec;

      // device state and legality
      for (int d = 0; d < DEVICES; d++) begin
        if (!exec[d]) continue;
        case (c)
          DEV_ACT: begin
            if (dv_open[r][d][b]) fail(now, r, $sformatf("ACT reaches device %0d with bank %0d open", d, b));
            dv_open[r][d][b] = 1;
            dv_row[r][d][b]  = rank_row;
          end
          DEV_RD, DEV_WR: begin
            if (!dv_open[r][d][b] && !mpr_mode)
              fail(now, r, $sformatf("%s reaches device %0d with bank %0d closed", c.name(), d, b));
            else if (!mpr_mode && dv_row[r][d][b] != rank_row)
              fail(now, r, $sformatf("%s reaches device %0d with row 0x%0h open in bank %0d, rank row 0x%0h",
                                     c.name(), d, dv_row[r][d][b], b, rank_row));
            if (a[10] && !mpr_mode) dv_open[r][d][b] = 0;
          end
          DEV_PRE:  dv_open[r][d][b] = 0;
          DEV_PREA: for (int k = 0; k < 16; k++) dv_open[r][d][k] = 0;
          DEV_MRS, DEV_REF, DEV_SRE, DEV_ZQCL, DEV_ZQCS: begin
            for (int k = 0; k < 16; k++)
              if (dv_open[r][d][k]) begin
                if (c == DEV_MRS) n_mrs_open++;
                fail(now, r, $sformatf("%s reaches device %0d with bank %0d open", c.name(), d, k));
                break;
              end
            if (c == DEV_REF) dv_last_ref[r][d] = now;
            if (c == DEV_ZQCL && dv_last_ref[r][d] == NEVER) dv_last_ref[r][d] = now;
            if (c == DEV_MRS && {bg[0], ba} == 5) begin
              par_on[r][d] = 1;
              if (!a[4]) par_status[r][d] = 0;
              if (!a[3]) crc_status[r][d] = 0;
            end
          end
          default: ;
        endcase
      end
      return exec;
    endfunction

    // The failing device ignores the command and everything after it until
    // the maximum pulse width has passed, closes its banks, logs the command
    // and stops checking parity until MR5 clears its error status.
    function void parity_error(longint now, int r, int d, dev_cmd_e c, bit [17:0] a);
      par_log_t l;
      par_status[r][d]   = 1;
      ignore_until[r][d] = now + on_delay() + par_alert_pw_max;
      for (int k = 0; k < 16; k++) dv_open[r][d][k] = 0;
      l.t    = now;
      l.rank = r;
      l.dev  = d;
      l.cmd  = c;
      l.addr = a;
      par_log.push_back(l);
      n_par_err++;
      last_par_t = now;
      add_pulse(now + on_delay(), par_alert_pw, r, d, 0);
      env.note($sformatf("DRAM CK %0d rank %0d device %0d: CA parity error on %s, ALERT_n low CK %0d to %0d",
                         now, r, d, c.name(), now + on_delay(), now + on_delay() + par_alert_pw - 1));
    endfunction

    // ------------------------------------------------------------------------
    // Power states
    // ------------------------------------------------------------------------
    // A dropped SRE still takes CKE low, so those devices sit in power-down
    // and are not refreshed.
    function void sre(longint now, int r);
      for (int d = 0; d < DEVICES; d++) dv_pd[r][d] = cur_drop[d];
    endfunction

    function void cke_rise(longint now, int r, bit was_sr);
      for (int d = 0; d < DEVICES; d++) begin
        if (was_sr && !dv_pd[r][d]) dv_last_ref[r][d] = now;
        dv_pd[r][d] = 0;
      end
    endfunction

    function void check_refresh(longint now, int r, bit rank_sr, longint limit);
      if (now % 64 != 0) return;
      for (int d = 0; d < DEVICES; d++) begin
        if (refresh_failed[r][d] || dv_last_ref[r][d] == NEVER) continue;
        if (rank_sr && !dv_pd[r][d]) continue;
        if (now - dv_last_ref[r][d] > limit) begin
          refresh_failed[r][d] = 1;
          fail(now, r, $sformatf("device %0d has had no REF for %0d CK (limit %0d)%s", d,
                                 now - dv_last_ref[r][d], limit, dv_pd[r][d] ? ", it dropped the SRE" : ""));
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // Write CRC
    // ------------------------------------------------------------------------
    // CRC-8 with polynomial x^8 + x^2 + x + 1, initial value 0, first serial
    // bit D71. Lane bit D(8j+i) is DQj of transfer i and D(64+i) is DBI_n or
    // DM_n of transfer i, all ones while both are off.
    static function bit [7:0] crc8(bit [71:0] d);
      bit [7:0] c;
      c = '0;
      for (int i = 71; i >= 0; i--) begin
        bit fb;
        fb = c[7] ^ d[i];
        c  = {c[6:0], 1'b0};
        if (fb) c ^= 8'h07;
      end
      return c;
    endfunction

    static function bit [71:0] crc_input(bit [80:0] beats[10], int lane, bit mask_used);
      bit [71:0] d;
      for (int j = 0; j < 8; j++)
        for (int i = 0; i < 8; i++) d[8*j + i] = beats[i][8*lane + j];
      for (int i = 0; i < 8; i++) d[64 + i] = mask_used ? beats[i][72 + lane] : 1'b1;
      return d;
    endfunction

    // Check the ten transfers of a BL10 write per device. Returns the lanes
    // whose device found a CRC error and pulls ALERT_n for each.
    function bit [DEVICES-1:0] crc_check(longint now, int r, longint end_ck, bit [80:0] beats[10],
                                         bit [DEVICES-1:0] listen);
      bit [DEVICES-1:0] bad;
      bit mask_used;
      mask_used = cfg.wdbi || cfg.dm;
      bad = '0;
      for (int l = 0; l < DEVICES; l++) begin
        bit [7:0] got, want;
        if (!listen[l]) continue;
        want = crc8(crc_input(beats, l, mask_used));
        got  = beats[8][8*l +: 8];
        if (beats[9][8*l +: 8] != 8'hFF)
          fail(now, r, $sformatf("write CRC frame: transfer 9 of lane %0d is 0x%02h, all ones expected", l, beats[9][8*l +: 8]));
        if (mask_used && (!beats[8][72 + l] || !beats[9][72 + l]))
          fail(now, r, $sformatf("write CRC frame: DBI_n/DM_n of lane %0d low in transfer 8 or 9", l));
        if (got != want) begin
          bad[l] = 1;
          crc_status[r][l] = 1;
          n_crc_err++;
          last_crc_t = now;
          add_pulse(end_ck + crc_alert, crc_alert_pw, r, l, 1);
          env.note($sformatf("DRAM CK %0d rank %0d device %0d: write CRC 0x%02h, computed 0x%02h, ALERT_n low CK %0d to %0d",
                             now, r, l, got, want, end_ck + crc_alert, end_ck + crc_alert + crc_alert_pw - 1));
        end
      end
      return crc_store_bad ? '0 : bad;
    endfunction

    function bit any_status(int r);
      for (int d = 0; d < DEVICES; d++) if (par_status[r][d]) return 1;
      return 0;
    endfunction
  endclass
