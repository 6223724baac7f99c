// ============================================================================
// scd_tb_ddr4_odt.svh : ODT pins of both ranks against the data bursts
// ============================================================================
// Included in the body of scd_tb_ddr4. Termination follows JESD79-4, section
// "Synchronous ODT Mode": RTT_NOM is on DODTLon = WL - 2 CK after the pin is
// registered high and off DODTLoff = WL - 2 CK after it is registered low,
// with a 1 tCK preamble. The target rank of a write terminates with RTT_WR
// from the command whenever MR2 A11:A9 enables it (dynamic ODT), and a rank
// that drives a read turns its termination off.

    typedef struct {
      int       rank;
      longint   start;
      longint   stop;
      int       target;
      dev_cmd_e cmd;
      longint   t_cmd;
      bit       pda;
    } odt_win_t;

    typedef struct {
      int       rank;
      longint   start;
      longint   stop;
      bit       level;
      int       target;
      dev_cmd_e cmd;
      longint   t_cmd;
    } odt_need_t;

    localparam int MR2_RTT_WR_LO = 9;

    odt_win_t  odt_win[$];
    odt_need_t odt_need[$];
    bit [63:0] odt_hist[2];
    longint    n_odt_high[2];

    function void odt_reset();
      odt_win.delete();
      odt_need.delete();
      odt_hist = '{64'h0, 64'h0};
    endfunction

    function bit rtt_wr_on(int r);
      return mr[r][0][2][MR2_RTT_WR_LO +: 3] != 3'b000;
    endfunction

    // ------------------------------------------------------------------------
    // Windows of one command
    // ------------------------------------------------------------------------
    // The pin windows follow ODT0 and ODT1 (interface specification, section
    // 5.4). A PDA burst is write-timed, but the specification gives it no
    // ODT, so its window only allows the pin high. The termination needs of
    // JESD79-4 are kept apart, so that firmware values that miss the burst
    // fail even when the controller follows them.
    function void odt_command(int r, dev_cmd_e c, bit pda);
      bit write;
      int map, delay, len;
      longint first, last;
      int odtl;
      write = c == DEV_WR || pda;
      map   = write ? cfg.odt_wr_map[r] : cfg.odt_rd_map[r];
      delay = write ? cfg.odt_wr_delay : cfg.odt_rd_delay;
      len   = write ? cfg.odt_wr_len + (cfg.wcrc && cfg.build_wcrc ? 1 : 0) : cfg.odt_rd_len;
      for (int q = 0; q < 2; q++)
        if (map[q]) begin
          odt_win_t w;
          w.rank   = q;
          w.start  = now + delay;
          w.stop   = now + delay + len;
          w.target = r;
          w.cmd    = c;
          w.t_cmd  = now;
          w.pda    = pda;
          odt_win.push_back(w);
        end
      if (pda) return;

      // preamble and burst at the DQ pins, moved back to the ODT pin
      odtl  = cfg.wl() - 2;
      first = now + (write ? cfg.wl() : cfg.rl()) - 1 - odtl;
      last  = now + (write ? cfg.wl() + burst_beats() / 2 : cfg.rl() + 4) - odtl;
      for (int q = 0; q < 2; q++) begin
        odt_need_t n;
        n.rank   = q;
        n.start  = first;
        n.stop   = last;
        n.target = r;
        n.cmd    = c;
        n.t_cmd  = now;
        if (q == r && !write) n.level = 0;
        else if (map[q] && !(q == r && rtt_wr_on(r))) n.level = 1;
        else continue;
        odt_need.push_back(n);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Per-CK pin check
    // ------------------------------------------------------------------------
    function string odt_cause(int target, dev_cmd_e c, longint t_cmd);
      return $sformatf("the %s to rank %0d at CK %0d", c.name(), target, t_cmd);
    endfunction

    function string odt_pins(int q);
      return $sformatf("ODT of rank %0d over CK %0d to %0d: %b", q, now - 15, now, odt_hist[q][15:0]);
    endfunction

    function void odt_ck(bit [1:0] pin);
      for (int q = 0; q < 2; q++) begin
        bit want, allow;
        int hit, other, near;
        odt_hist[q] = {odt_hist[q][62:0], pin[q]};
        if (pin[q]) n_odt_high[q]++;
        want  = 0;
        allow = 0;
        hit   = -1;
        other = -1;
        near  = -1;
        foreach (odt_win[i]) begin
          odt_win_t w;
          w = odt_win[i];
          if (w.rank != q) begin
            if (w.start <= now && now < w.stop) other = i;
            continue;
          end
          if (w.start <= now && now < w.stop) begin
            allow = 1;
            if (!w.pda) begin
              want = 1;
              hit  = i;
            end
          end else if (now >= w.start - 8 && now < w.stop + 8) begin
            near = i;
          end
        end
        if (pin[q] && !allow) begin
          if (near >= 0)
            fail(q, $sformatf("mistimed ODT: pin high outside CK %0d to %0d of %s (%s)", odt_win[near].start,
                              odt_win[near].stop - 1, odt_cause(odt_win[near].target, odt_win[near].cmd,
                              odt_win[near].t_cmd), odt_pins(q)));
          else if (other >= 0)
            fail(q, $sformatf("ODT on the wrong rank: %s asks for rank %0d, not rank %0d (%s)",
                              odt_cause(odt_win[other].target, odt_win[other].cmd, odt_win[other].t_cmd),
                              odt_win[other].rank, q, odt_pins(q)));
          else
            fail(q, $sformatf("ODT high with no write or read that asks for it (%s)", odt_pins(q)));
        end
        if (!pin[q] && want)
          fail(q, $sformatf("missing ODT: pin low inside CK %0d to %0d of %s (%s)", odt_win[hit].start,
                            odt_win[hit].stop - 1, odt_cause(odt_win[hit].target, odt_win[hit].cmd,
                            odt_win[hit].t_cmd), odt_pins(q)));
        foreach (odt_need[i]) begin
          odt_need_t n;
          n = odt_need[i];
          if (n.rank != q || now < n.start || now >= n.stop || pin[q] == n.level) continue;
          if (n.level)
            fail(q, $sformatf("ODT timing: %s needs the pin high from CK %0d to %0d for termination over its burst (DODTLon and DODTLoff %0d CK) (%s)",
                              odt_cause(n.target, n.cmd, n.t_cmd), n.start, n.stop - 1, cfg.wl() - 2, odt_pins(q)));
          else
            fail(q, $sformatf("ODT timing: %s needs the pin of the read rank low from CK %0d to %0d (%s)",
                              odt_cause(n.target, n.cmd, n.t_cmd), n.start, n.stop - 1, odt_pins(q)));
        end
      end
      while (odt_win.size() > 0 && odt_win[0].stop + 8 <= now) void'(odt_win.pop_front());
      while (odt_need.size() > 0 && odt_need[0].stop <= now) void'(odt_need.pop_front());
    endfunction
