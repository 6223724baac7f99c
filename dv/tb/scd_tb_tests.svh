// ============================================================================
// scd_tb_tests.svh : top-level test bodies
// ============================================================================

  localparam longint MB = 64'h10_0000;

  // ==========================================================================
  // Traffic generation
  // ==========================================================================
  bit gen_stop;

  function automatic bit lines_free(scd_tb_txn t);
    for (int k = 0; k <= t.len; k++)
      if (env.line_writes.exists(t.beat_line(k))) return 0;
    return 1;
  endfunction

  function automatic bit [39:0] region_addr(int port, bit two_rank, int span_kb, bit hot);
    bit [39:0] a;
    a = port * MB;
    if (two_rank && env.coin(50)) a |= 40'h1 << (6 + env.cfg.map_pos[`SCD_MAP_FIELD_RANK]);
    if (hot) a += env.rnd(0, 7) * 64 + env.rnd(0, 1) * 32;
    else a += env.rnd(0, span_kb * 32 - 1) * 32;
    return a;
  endfunction

  function automatic void fit_page(scd_tb_txn t);
    int room;
    if (t.burst != `SCD_BURST_INCR) return;
    room = (4096 - int'(t.addr[11:0] & 12'hFE0)) / 32;
    if (int'(t.len) + 1 > room) t.len = room - 1;
  endfunction

  function automatic void make_illegal(scd_tb_txn t);
    case (env.rnd(0, 5))
      0: t.size = 3'd4;
      1: t.burst = `SCD_BURST_FIXED;
      2: t.burst = 2'b11;
      3: begin t.burst = `SCD_BURST_WRAP; t.len = 2; end
      4: begin t.burst = `SCD_BURST_WRAP; t.len = 3; t.addr[4:0] = 5'h10; end
      default: begin t.burst = `SCD_BURST_INCR; t.addr[11:0] = 12'hFC0; t.len = 3; end
    endcase
  endfunction

  // One random request for a port. Writes go to the port's own region and
  // never to a line that already has a write in flight.
  function automatic scd_tb_txn random_txn(int port, int read_pct, int len_max, bit two_rank,
                                           int illegal_pct, int partial_pct);
    scd_tb_txn t;
    bit write;
    bit [39:0] a;
    int len;
    bit [1:0] burst;
    write = !env.coin(read_pct);
    burst = env.coin(12) ? `SCD_BURST_WRAP : `SCD_BURST_INCR;
    if (burst == `SCD_BURST_WRAP) begin
      int wl[3] = '{1, 3, 7};
      len = wl[env.rnd(0, 2)];
    end else begin
      len = env.rnd(0, len_max);
    end
    a = region_addr(write ? port : (env.coin(80) ? port : env.rnd(0, 3)), two_rank, 256, env.coin(20));
    if (write) t = env.make_write(port, env.rnd(0, 7), a, len);
    else t = env.make_read(port, env.rnd(0, 7), a, len);
    t.burst = burst;
    if (burst == `SCD_BURST_INCR && env.coin(5)) t.addr[4:0] = env.rnd(1, 31);
    t.lock = env.coin(3);
    t.qos  = env.coin(10) ? 4'hF : env.rnd(0, 7);
    fit_page(t);
    if (write) begin
      if (env.coin(partial_pct))
        foreach (t.wstrb[k]) begin
          case (env.rnd(0, 3))
            0: t.wstrb[k] = '0;
            1: t.wstrb[k] = $urandom;
            2: t.wstrb[k] = strb_t'(32'hFFFF_FFFF << env.rnd(0, 31));
            default: t.wstrb[k] = '1;
          endcase
        end
    end
    if (env.coin(illegal_pct)) make_illegal(t);
    if (write) begin
      while (t.wdata.size() > int'(t.len) + 1) begin
        void'(t.wdata.pop_back());
        void'(t.wstrb.pop_back());
      end
      while (t.wdata.size() < int'(t.len) + 1) begin
        t.wdata.push_back({8{$urandom}});
        t.wstrb.push_back('1);
      end
    end
    if (write && !t.illegal() && !lines_free(t)) return null;
    return t;
  endfunction

  task automatic run_random(input int per_port, input int read_pct, input int len_max, input bit two_rank,
                            input int illegal_pct, input int partial_pct);
    int made[4];
    bit busy;
    foreach (made[p]) made[p] = 0;
    do begin
      busy = 0;
      for (int p = 0; p < 4; p++) begin
        if (made[p] < per_port) begin
          busy = 1;
          if (env.wr_q[p].size() + env.rd_q[p].size() < 4) begin
            scd_tb_txn t;
            t = random_txn(p, read_pct, len_max, two_rank, illegal_pct, partial_pct);
            if (t != null) begin
              env.push(t);
              made[p]++;
            end
          end
        end
      end
      @(posedge clk);
    end while (busy && !gen_stop);
  endtask

  task automatic random_backpressure(input int lo, input int hi);
    for (int p = 0; p < 4; p++) begin
      env.rready_pct[p] = env.rnd(lo, hi);
      env.bready_pct[p] = env.rnd(lo, hi);
      env.valid_pct[p]  = env.rnd(lo, 100);
    end
  endtask

  task automatic full_backpressure_off();
    for (int p = 0; p < 4; p++) begin
      env.rready_pct[p] = 100;
      env.bready_pct[p] = 100;
      env.valid_pct[p]  = 100;
    end
  endtask

  // ==========================================================================
  // Directed helpers
  // ==========================================================================
  task automatic write_line(input int port, input bit [39:0] addr, output scd_tb_txn t);
    t = env.make_write(port, 0, addr, 1);
    env.push(t);
  endtask

  task automatic read_line(input int port, input bit [39:0] addr, output scd_tb_txn t);
    t = env.make_read(port, 0, addr, 1);
    env.push(t);
  endtask

  task automatic write_line_wait(input int port, input bit [39:0] addr);
    scd_tb_txn t;
    write_line(port, addr, t);
    wait_done(t);
  endtask

  task automatic read_line_wait(input int port, input bit [39:0] addr);
    scd_tb_txn t;
    read_line(port, addr, t);
    wait_done(t);
  endtask

  function automatic bit [39:0] line_byte_addr(line_addr_t l);
    return {l, 6'h0};
  endfunction

  // ==========================================================================
  // Test: the reference document's DDR4-1600 interleaved read
  // ==========================================================================
  task automatic test_ddr4_1600_interleave();
    scd_tb_txn w, r;
    line_addr_t l0;
    dram_loc_t loc0, loc1;
    cmd_rec_t acts[$], rds[$];
    longint t0;
    env.cfg.set_ddr4_1600();
    env.cfg.ecc     = env.cfg.build_ecc;
    env.cfg.dm      = !env.cfg.build_ecc;
    env.cfg.ref_en  = 0;
    env.cfg.page_to = 16;
    bring_up();

    l0   = unmap_line(env.cfg, 0, 0, 0, 5, 3);
    loc0 = map_line(env.cfg, l0);
    loc1 = map_line(env.cfg, l0 + 1);
    if (loc0.bg != 0 || loc1.bg != 1 || loc0.row != loc1.row)
      env.error("address map does not put consecutive lines in bank groups 0 and 1");

    w = env.make_write(0, 1, line_byte_addr(l0), 3);
    env.push(w);
    settle(400);
    if (!dram.all_closed(0)) env.error("banks still open after the page timeout, the read would not start idle");

    dram.log.delete();
    dram.log_en = 1;
    r = env.make_read(0, 2, line_byte_addr(l0), 3);
    env.push(r);
    wait_done(r);
    settle(64);
    dram.log_en = 0;

    foreach (dram.log[i]) begin
      if (dram.log[i].cmd == DEV_ACT) acts.push_back(dram.log[i]);
      if (dram.log[i].cmd == DEV_RD) rds.push_back(dram.log[i]);
    end
    if (acts.size() != 2 || rds.size() != 2)
      env.error($sformatf("expected 2 ACT and 2 RD, device saw %0d ACT and %0d RD", acts.size(), rds.size()));
    t0 = acts[0].t;
    foreach (dram.log[i]) begin
      cmd_rec_t c;
      c = dram.log[i];
      env.note($sformatf("CK %0d: %s rank %0d BG %0d BA %0d addr 0x%05h", c.t - t0, c.cmd.name(), c.rank, c.bg, c.ba, c.addr));
    end
    if (acts[0].bg != 0 || acts[1].bg != 1 || acts[1].t - t0 != 4)
      env.error($sformatf("ACT BG%0d at CK 0 and BG%0d at CK %0d, expected BG0 at 0 and BG1 at 4",
                          acts[0].bg, acts[1].bg, acts[1].t - t0));
    if (rds[0].bg != 0 || rds[1].bg != 1 || rds[0].t - t0 != 10 || rds[1].t - t0 != 14)
      env.error($sformatf("RD BG%0d at CK %0d and BG%0d at CK %0d, expected BG0 at 10 and BG1 at 14",
                          rds[0].bg, rds[0].t - t0, rds[1].bg, rds[1].t - t0));
    if (rds[0].t + env.cfg.rl() - t0 != 20 || rds[1].t + env.cfg.rl() != rds[0].t + env.cfg.rl() + 4)
      env.error("read data is not one seamless 16-beat run from CK 20");
    env.note($sformatf("data on DQ from CK %0d to CK %0d", rds[0].t + env.cfg.rl() - t0, rds[1].t + env.cfg.rl() + 3 - t0));
  endtask

  // ==========================================================================
  // Test: the reference document's write DBI example at the pins
  // ==========================================================================
  task automatic test_dbi_example();
    scd_tb_txn w, r;
    line_addr_t l;
    dram_loc_t loc;
    bit [575:0] burst;
    int beat_seen;
    require_build(env.cfg.build_dbi && env.cfg.build_ecc, "DBI_EN=1 and ECC_EN=1 (write DBI excludes DM)");
    env.cfg.enable_build_features();
    bring_up();

    // Every data byte is 1111 1111 except byte 3 of beat 2, which is 0000 0010.
    l = unmap_line(env.cfg, 0, 2, 1, 77, 9);
    w = env.make_write(0, 3, line_byte_addr(l), 1);
    w.wdata[0] = '1;
    w.wdata[1] = '1;
    w.wdata[0][8 * (8 * 2 + 3) +: 8] = 8'b0000_0010;
    u_phy.wr_log.delete();
    u_phy.wr_log_en = 1;
    env.push(w);
    settle(200);
    u_phy.wr_log_en = 0;

    if (u_phy.wr_log.size() != 8) env.error($sformatf("expected one 8-beat burst at the pins, saw %0d beats", u_phy.wr_log.size()));
    beat_seen = 0;
    foreach (u_phy.wr_log[i]) begin
      for (int lane = 0; lane < 8; lane++) begin
        bit [7:0] pin;
        bit dbi_n;
        pin   = u_phy.wr_log[i].data[8*lane +: 8];
        dbi_n = u_phy.wr_log[i].mask_n[lane];
        if (i == 2 && lane == 3) begin
          if (pin != 8'b1111_1101 || dbi_n != 1'b0)
            env.error($sformatf("beat 2 byte 3 sent as %b with DBI_n %0d, expected 11111101 with DBI_n 0", pin, dbi_n));
          beat_seen = 1;
        end else if (pin != 8'hFF || dbi_n != 1'b1) begin
          env.error($sformatf("beat %0d byte %0d sent as %b with DBI_n %0d, expected 11111111 with DBI_n 1", i, lane, pin, dbi_n));
        end
      end
    end
    env.note("beat 2 byte 3: 0000 0010 sent as 1111 1101 with DBI_n low");

    loc = map_line(env.cfg, l);
    if (!dram.stored(loc.rank, loc.bg, loc.ba, loc.row, loc.col, burst)) env.error("line not stored");
    if (burst[72*2 + 8*3 +: 8] != 8'b0000_0010) env.error("device did not invert the byte back before storing");

    r = env.make_read(1, 4, line_byte_addr(l), 1);
    env.push(r);
    wait_done(r);
  endtask

  // ==========================================================================
  // Test: random mixed traffic
  // ==========================================================================
  task automatic test_random_mixed(input bit two_rank);
    env.cfg.enable_build_features();
    env.cfg.two_ranks = two_rank;
    env.cfg.mirror    = two_rank;
    env.cfg.page_to   = 32 + $urandom % 64;
    env.cfg.zqcs_en   = 1;
    env.cfg.zqcs_int  = 4000;
    bring_up();
    random_backpressure(40, 100);
    run_random(300, 55, 7, two_rank, 3, 20);
    drain();
    full_backpressure_off();
    run_random(60, 50, 3, two_rank, 0, 10);
    drain();
  endtask

  // ==========================================================================
  // Test: every SLVERR case, with W beats consumed and ARLEN+1 R beats
  // ==========================================================================
  task automatic test_slverr_cases();
    scd_tb_txn list[$];
    scd_tb_txn t;
    bit [39:0] base;
    env.cfg.enable_build_features();
    bring_up();
    base = 40'h20_0000;

    for (int w = 0; w < 2; w++) begin
      // narrow sizes
      for (int s = 0; s < 5; s++) begin
        t = w ? env.make_write(w, 1, base + s * 64, 3) : env.make_read(w, 1, base + s * 64, 3);
        t.size = s;
        list.push_back(t);
      end
      // FIXED and the reserved burst type
      t = w ? env.make_write(w, 2, base, 1) : env.make_read(w, 2, base, 1);
      t.burst = `SCD_BURST_FIXED;
      list.push_back(t);
      t = w ? env.make_write(w, 2, base, 5) : env.make_read(w, 2, base, 5);
      t.burst = 2'b11;
      list.push_back(t);
      // WRAP of a length other than 2, 4, 8, 16 beats, and from an unaligned address
      for (int i = 0; i < 8; i++) begin
        int lens[8] = '{0, 2, 4, 5, 6, 8, 14, 31};
        t = w ? env.make_write(w, 3, base, lens[i]) : env.make_read(w, 3, base, lens[i]);
        t.burst = `SCD_BURST_WRAP;
        list.push_back(t);
      end
      t = w ? env.make_write(w, 3, base + 8, 3) : env.make_read(w, 3, base + 8, 3);
      t.burst = `SCD_BURST_WRAP;
      list.push_back(t);
      // INCR crossing 4 KB, short and long
      t = w ? env.make_write(w, 4, base + 12'hFE0, 1) : env.make_read(w, 4, base + 12'hFE0, 1);
      list.push_back(t);
      t = w ? env.make_write(w, 4, base + 12'h800, 255) : env.make_read(w, 4, base + 12'h800, 255);
      list.push_back(t);
    end
    foreach (list[i]) begin
      if (!list[i].illegal()) env.error($sformatf("stimulus error: %s is legal", list[i].describe()));
      env.push(list[i]);
    end
    // legal bursts around them keep the ports busy and must still succeed
    for (int p = 0; p < 4; p++) begin
      t = env.make_write(p, 5, base + 40'h1000 * (p + 1), 7);
      env.push(t);
      t = env.make_read(p, 6, base + 40'h1000 * (p + 1), 7);
      env.push(t);
    end
    drain();
    foreach (list[i]) if (!list[i].done) env.error($sformatf("%s did not complete", list[i].describe()));
    env.note($sformatf("%0d illegal bursts answered with SLVERR", list.size()));

    // an unmapped register answers PSLVERR and reads zero
    begin
      bit [31:0] v;
      bit err;
      u_apb.transfer(1'b0, 12'hFFC, 32'h0, v, err);
      if (!err || v != 0) env.error($sformatf("APB read of unmapped 0xFFC gave PSLVERR %0d data 0x%08h", err, v));
      u_apb.write_expect_error(12'hFF8, 32'hFFFF_FFFF, err);
      if (!err) env.error("APB write to unmapped 0xFF8 gave no PSLVERR");
    end
  endtask

  // ==========================================================================
  // Test: the ordering table
  // ==========================================================================
  task automatic test_ordering_table();
    scd_tb_txn a, b, c, d;
    scd_tb_txn bg[$];
    bit [39:0] x;
    env.cfg.enable_build_features();
    bring_up();

    // Read after write, same line: after B the read must see the write (forward or DRAM).
    for (int i = 0; i < 8; i++) begin
      x = 40'h30_0000 + i * 64;
      write_line(i % 4, x, a);
      wait_done(a);
      read_line((i + 1) % 4, x, b);
      wait_done(b);
    end

    // Same port, read and write channels in one clock: either order.
    x = 40'h30_1000;
    write_line_wait(0, x);
    write_line(0, x, a);
    read_line(0, x, b);
    drain();

    // Write after read, same line from two ports.
    for (int i = 0; i < 8; i++) begin
      x = 40'h30_2000 + i * 64;
      write_line_wait(2, x);
      read_line(0, x, a);
      while (a.t_issue == 0) @(posedge clk);
      wait_clocks(i);
      write_line(1, x, b);
      drain();
      read_line_wait(3, x);
    end

    // Write after write: ordered writes from two ports, and back-to-back writes from one port.
    for (int i = 0; i < 4; i++) begin
      x = 40'h30_3000 + i * 64;
      write_line_wait(0, x);
      write_line_wait(1, x);
      read_line_wait(2, x);
    end

    // Partial write then read: read-modify-write or DM.
    x = 40'h30_4000;
    write_line_wait(0, x);
    a = env.make_write(0, 0, x, 1);
    a.wstrb[0] = 32'h0000_FF0F;
    a.wstrb[1] = 32'h8000_0001;
    env.push(a);
    wait_done(a);
    read_line_wait(1, x);

    // Two ports, same line, same clock: one of the two wins, and every port agrees.
    for (int i = 0; i < 4; i++) begin
      x = 40'h30_5000 + i * 64;
      write_line(0, x, a);
      write_line(1, x, b);
      wait_done(a);
      wait_done(b);
      read_line(2, x, c);
      read_line(3, x, d);
      wait_done(c);
      wait_done(d);
      if (c.rdata[0] != d.rdata[0] || c.rdata[1] != d.rdata[1])
        env.error($sformatf("ports 2 and 3 read different data from line 0x%0h after two racing writes", x >> 6));
    end

    // Same ID: eight reads that hit different banks and rows return in AR order.
    for (int i = 0; i < 8; i++) write_line_wait(0, 40'h40_0000 + (i % 2) * 40'h10_0000 + i * 40'h800);
    for (int i = 0; i < 8; i++) begin
      a = env.make_read(1, 8'h11, 40'h40_0000 + (i % 2) * 40'h10_0000 + i * 40'h800, 1);
      env.push(a);
      b = env.make_write(2, 8'h22, 40'h60_0000 + (i % 2) * 40'h10_0000 + i * 40'h800, 1);
      env.push(b);
    end
    drain();

    // Write, read, write to one line from three ports under full write traffic.
    for (int k = 0; k < 64; k++) begin
      t_bg_write(3, k, bg);
    end
    for (int i = 0; i < 16; i++) begin
      x = 40'h31_0000 + i * 64;
      write_line(0, x, a);
      wait_done(a);
      read_line(1, x, b);
      while (b.t_issue == 0) @(posedge clk);
      wait_clocks(i % 4);
      write_line(2, x, c);
      wait_done(b);
      wait_done(c);
      read_line_wait(0, x);
    end
    drain();
  endtask

  task automatic t_bg_write(input int port, input int k, ref scd_tb_txn q[$]);
    scd_tb_txn t;
    t = env.make_write(port, 8'h30 + (k % 4), 40'h50_0000 + k * 256, 7);
    env.push(t);
    q.push_back(t);
  endtask

  // ==========================================================================
  // Test: partial writes of every mask shape
  // ==========================================================================
  task automatic test_partial_write_masks();
    line_mask_t shapes[$];
    bit [39:0] base;
    env.cfg.enable_build_features();
    bring_up();
    base = 40'h70_0000;

    for (int b = 0; b < 64; b++) shapes.push_back(line_mask_t'(1) << b);
    for (int b = 0; b < 64; b++) shapes.push_back(~(line_mask_t'(1) << b));
    for (int l = 0; l < 8; l++) begin
      line_mask_t m;
      m = '0;
      for (int beat = 0; beat < 8; beat++) m[8*beat + l] = 1'b1;
      shapes.push_back(m);
    end
    for (int beat = 0; beat < 8; beat++) shapes.push_back(line_mask_t'(64'hFF) << (8 * beat));
    shapes.push_back(64'h0000_0000_FFFF_FFFF);
    shapes.push_back(64'hFFFF_FFFF_0000_0000);
    shapes.push_back(64'h5555_5555_5555_5555);
    shapes.push_back(64'hAAAA_AAAA_AAAA_AAAA);
    shapes.push_back(64'h0F0F_0F0F_0F0F_0F0F);
    shapes.push_back(64'h8000_0000_0000_0001);
    shapes.push_back(64'h0000_0000_0000_0000);
    for (int i = 0; i < 16; i++) shapes.push_back({$urandom, $urandom});

    foreach (shapes[i]) begin
      scd_tb_txn w, p, r;
      bit [39:0] x;
      x = base + i * 64;
      w = env.make_write(i % 4, 1, x, 1);
      env.push(w);
      p = env.make_write(i % 4, 1, x, 1);
      p.wstrb[0] = shapes[i][31:0];
      p.wstrb[1] = shapes[i][63:32];
      env.push(p);
      r = env.make_read((i + 1) % 4, 2, x, 1);
      while (!p.done) @(posedge clk);
      env.push(r);
      if (i % 16 == 15) drain();
    end
    drain();
    env.note($sformatf("%0d mask shapes written and read back", shapes.size()));
  endtask

  // ==========================================================================
  // Test: read-modify-write and reads over planted ECC errors
  // ==========================================================================
  task automatic test_ecc_rmw_poison();
    bit [39:0] base;
    line_addr_t l;
    scd_tb_txn t;
    require_build(env.cfg.build_ecc, "ECC_EN=1");
    env.cfg.enable_build_features();
    bring_up();
    base = 40'h80_0000;

    // 32 lines: single errors on even lines, double errors on odd ones
    for (int i = 0; i < 32; i++) begin
      t = env.make_write(i % 4, 1, base + i * 64, 1);
      env.push(t);
    end
    settle(400);
    for (int i = 0; i < 32; i++) plant_error((base >> 6) + i, (i % 2) ? 2 : 1, i % 8);

    // plain reads: corrected data with OKAY, or SLVERR for the poisoned lines
    for (int i = 0; i < 32; i++) begin
      t = env.make_read((i + 1) % 4, 2, base + i * 64, 1);
      env.push(t);
    end
    drain();
    begin
      bit [31:0] count, status, log_addr, log_word;
      u_apb.read(`SCD_REG_ECC_COUNT, count);
      u_apb.read(`SCD_REG_INT_STATUS, status);
      u_apb.read(`SCD_REG_ECC_ADDR, log_addr);
      u_apb.read(`SCD_REG_ECC_LOG, log_word);
      env.note($sformatf("ECC_COUNT 0x%08h INT_STATUS 0x%08h ECC_LOG 0x%08h ECC_ADDR 0x%08h", count, status, log_word, log_addr));
      if (count[15:0] != 16 || count[31:16] != 16)
        env.error($sformatf("ECC_COUNT shows %0d corrected and %0d uncorrectable, 16 of each were read",
                            count[15:0], count[31:16]));
      if (!status[`SCD_INT_ECC_CE] || !status[`SCD_INT_ECC_UE])
        env.error($sformatf("INT_STATUS 0x%02h lacks ECC_CE or ECC_UE", status));
      if (log_addr < (base >> 6) || log_addr >= (base >> 6) + 32)
        env.error($sformatf("ECC_ADDR 0x%08h is not one of the planted lines", log_addr));
    end

    env.note("partial writes over corrected and poisoned lines");
    // partial writes over both kinds, then reads: the merge is clean over a
    // corrected line and stays poisoned over an uncorrectable one
    for (int i = 0; i < 32; i++) begin
      t = env.make_write(i % 4, 3, base + i * 64, 1);
      t.wstrb[0] = 32'h0000_00FF << (i % 4);
      t.wstrb[1] = 32'h0;
      env.push(t);
    end
    drain();
    wait_clocks(200);
    for (int i = 0; i < 32; i++) begin
      t = env.make_read((i + 2) % 4, 4, base + i * 64, 1);
      env.push(t);
    end
    drain();

    env.note("full writes over poisoned lines");
    // a full write clears the poison
    for (int i = 1; i < 32; i += 2) begin
      t = env.make_write(i % 4, 5, base + i * 64, 1);
      env.push(t);
    end
    drain();
    for (int i = 0; i < 32; i++) begin
      t = env.make_read((i + 3) % 4, 6, base + i * 64, 1);
      env.push(t);
    end
    drain();
  endtask

  // ==========================================================================
  // Test: 2N gear-down command timing under random traffic
  // ==========================================================================
  task automatic test_gear_down();
    env.cfg.enable_build_features();
    env.cfg.gear_down = 1;
    bring_up();
    random_backpressure(60, 100);
    run_random(150, 50, 7, 0, 0, 15);
    drain();
    if (dram.n_rd + dram.n_wr == 0) env.error("no column commands reached the device in gear-down");
  endtask

  // ==========================================================================
  // Test: reset in mid-traffic, then an access in the first clock after it
  // ==========================================================================
  task automatic test_reset_mid_traffic();
    scd_tb_txn w, r, rb;
    longint release_cycle;
    env.cfg.enable_build_features();
    bring_up();
    random_backpressure(50, 100);
    gen_stop = 0;
    fork
      run_random(100000, 50, 7, 0, 0, 15);
    join_none
    wait_clocks(3000);
    gen_stop = 1;
    @(posedge clk);
    if (env.pending() == 0) env.error("no traffic in flight when reset was applied");
    env.note($sformatf("reset with %0d requests open", env.pending()));

    @(posedge clk);
    rst_n <= 1'b0;
    wait_clocks(20);
    env.flush();
    full_backpressure_off();
    w = env.make_write(0, 1, 40'h12_3400, 1);
    r = env.make_read(1, 2, 40'h45_6700, 1);
    env.push(w);
    env.push(r);
    @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = env.cycle;
    wait_clocks(3);
    if (g_axi[0].u_axi.first_aw_cycle != release_cycle + 2)
      env.error($sformatf("AW presented in the first clock after reset accepted at clock %0d, expected %0d",
                          g_axi[0].u_axi.first_aw_cycle, release_cycle + 2));
    if (g_axi[1].u_axi.first_ar_cycle != release_cycle + 2)
      env.error($sformatf("AR presented in the first clock after reset accepted at clock %0d, expected %0d",
                          g_axi[1].u_axi.first_ar_cycle, release_cycle + 2));
    fw_program();
    fw_init();
    wait_done(w);
    wait_done(r);
    rb = env.make_read(2, 3, 40'h12_3400, 1);
    env.push(rb);
    wait_done(rb);
    run_random(50, 50, 3, 0, 0, 10);
    drain();
  endtask

  // ==========================================================================
  // Test: idle power-down and requested self-refresh
  // ==========================================================================
  task automatic poll_status(input int bit_index, input bit value, input int limit, input string what);
    bit [31:0] v;
    int polls;
    polls = 0;
    do begin
      u_apb.read(`SCD_REG_STATUS, v);
      polls++;
      if (polls > limit) env.error($sformatf("STATUS bit %0d never became %0d (%s)", bit_index, value, what));
    end while (v[bit_index] != value);
  endtask

  task automatic test_power_down_self_refresh();
    env.cfg.enable_build_features();
    env.cfg.pd_en   = 1;
    env.cfg.pd_idle = 64;
    bring_up();
    run_random(40, 50, 3, 0, 0, 10);
    drain();
    poll_status(4, 1'b1, 200, "power-down after PD_IDLE");
    wait_clocks(16);
    if (dram.n_pde == 0) env.error("STATUS shows power-down but the device never saw CKE fall");
    run_random(20, 50, 3, 0, 0, 10);
    drain();

    u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_SR_REQ);
    poll_status(2, 1'b1, 400, "self-refresh on CTRL.SR_REQ");
    wait_clocks(32);
    if (!dram.sr[0]) env.error("STATUS shows self-refresh but the device never saw SRE");
    wait_clocks(4 * env.cfg.trefi / 4);
    u_apb.write(`SCD_REG_CTRL, 32'h0);
    poll_status(2, 1'b0, 400, "self-refresh exit on clearing CTRL.SR_REQ");
    run_random(40, 50, 3, 0, 0, 10);
    drain();
  endtask

  // ==========================================================================
  // Test: software MRS and per-DRAM addressability
  // ==========================================================================
  task automatic mrs_cmd(input int rank, input int index, input bit [17:0] op, input bit pda);
    bit [31:0] v;
    v = '0;
    v[`SCD_MRS_OPCODE] = op;
    v[`SCD_MRS_INDEX]  = index;
    v[`SCD_MRS_RANK]   = rank;
    v[`SCD_MRS_PDA]    = pda;
    v[`SCD_MRS_GO]     = 1'b1;
    u_apb.write(`SCD_REG_MRS_CMD, v);
    wait_clocks(4);
    poll_status(`SCD_STAT_MRS_BUSY, 1'b0, 400, "MRS_BUSY after MRS_CMD.GO");
    // the PDA burst reaches the device WL after the MRS, which can be after MRS_BUSY drops
    wait_clocks(32);
    while (!dram.idle()) @(posedge clk);
  endtask

  task automatic test_mrs_pda();
    bit [17:0] mr3_pda, mr6_new;
    env.cfg.enable_build_features();
    bring_up();
    run_random(20, 50, 3, 0, 0, 0);
    drain();
    mr3_pda = env.cfg.mr[0][3] | (18'h1 << MR3_PDA);
    mr6_new = env.cfg.mr[0][6] ^ 18'h00025;
    mrs_cmd(0, 3, mr3_pda, 1'b0);
    if (!dram.pda_mode(0)) env.error("MR3 write with the PDA bit did not reach the devices");
    u_apb.write(`SCD_REG_PDA_MASK, 32'h005);
    mrs_cmd(0, 6, mr6_new, 1'b1);
    u_apb.write(`SCD_REG_PDA_MASK, 32'h1FF);
    mrs_cmd(0, 3, env.cfg.mr[0][3], 1'b1);
    begin
      string state;
      bit bad;
      state = "";
      bad = 0;
      for (int d = 0; d < 9; d++) begin
        bit [17:0] expect_op;
        expect_op = (d == 0 || d == 2) ? mr6_new : env.cfg.mr[0][6];
        state = {state, $sformatf(" d%0d:MR3=%05h/MR6=%05h", d, dram.mr[0][d][3], dram.mr[0][d][6])};
        if (dram.mr[0][d][6] != expect_op || dram.mr[0][d][3] != env.cfg.mr[0][3]) bad = 1;
      end
      if (bad) env.error($sformatf("after PDA writes of MR6 (devices 0, 2: 0x%05h) and MR3 (all): %s", mr6_new, state));
    end
    run_random(20, 50, 3, 0, 0, 0);
    drain();
  endtask

  // ==========================================================================
  // Tests: read-return faults in a back-to-back read stream
  // ==========================================================================
  task automatic test_read_fault(input int kind);
    scd_tb_txn t;
    env.cfg.enable_build_features();
    env.watchdog = 60000;
    bring_up();
    for (int i = 0; i < 16; i++) begin
      t = env.make_write(i % 4, 1, 40'h90_0000 + i * 512, 15);
      env.push(t);
    end
    settle(300);
    u_phy.fault_word  = u_phy.rd_words_out + 37;
    u_phy.fault_delay = 4 * (env.cfg.rd_tol + 1) + 2;
    u_phy.fault_kind  = fault_e'(kind);
    for (int i = 0; i < 16; i++) begin
      t = env.make_read(i % 4, 2, 40'h90_0000 + i * 512, 15);
      env.push(t);
    end
    drain();
    if (!u_phy.fault_done) env.error("the read-return fault was never injected");
    env.note($sformatf("fault injected at clock %0d", u_phy.fault_cycle));
  endtask

  // ==========================================================================
  // Targets
  // ==========================================================================
  task automatic print_target(input string name, input real value, input string unit, input string op,
                              input real figure, input string extra = "");
    bit met;
    string line;
    met = (op == ">=") ? (value >= figure) : (value <= figure);
    if (!env.cfg.build_ecc) name = {name, "_minimal_build"};
    line = $sformatf("TARGET %s %0.1f %s (target %s %0.0f) make test", name, value, unit, op, figure);
    if (!met) begin
      line = {line, " MISS"};
      env.target_misses = {env.target_misses, " ", name};
    end
    $display("%s%s", line, extra);
  endtask

  task automatic measure_bus(input int clocks, output real pct);
    u_phy.busy_words     = 0;
    u_phy.measure_clocks = 0;
    u_phy.measure        = 1;
    wait_clocks(clocks);
    u_phy.measure = 0;
    pct = 100.0 * real'(u_phy.busy_words) / (4.0 * real'(u_phy.measure_clocks));
  endtask

  // The requirement counts refresh at its nominal rate, so the window is
  // taken once the postponement debt has reached its limit, and only a window
  // with at least as many REF at the DFI as fell due in it is reported.
  task automatic test_target_stream();
    real pct;
    int refs, due;
    longint next[4];
    longint start_ck;
    bit found;
    env.cfg.enable_build_features();
    env.cfg.ref_en = 1;
    env.watchdog   = 260000;
    bring_up();
    full_backpressure_off();
    foreach (next[p]) next[p] = p * MB;
    gen_stop = 0;
    fork
      begin
        while (!gen_stop) begin
          for (int p = 0; p < 4; p++)
            while (env.rd_q[p].size() < 8) begin
              scd_tb_txn t;
              t = env.make_read(p, p, next[p], 1);
              next[p] += 64;
              env.push(t);
            end
          @(posedge clk);
        end
      end
    join_none
    wait_clocks((env.cfg.postpone + 2) * env.cfg.trefi / 4);
    found = 0;
    for (int w = 0; w < 4 && !found; w++) begin
      start_ck = 4 * (env.cycle + 1);
      measure_bus(20000, pct);
      refs = dfi_ref_count(0, start_ck, start_ck + 80000);
      due  = ref_due_count(0, start_ck, start_ck + 80000);
      $display("INFO stream_read_bus_busy window %0d: %0.1f percent, %0d REF at the DFI, %0d due at tREFI",
               w, pct, refs, due);
      if (refs >= due) found = 1;
    end
    gen_stop = 1;
    drain();
    if (!found) env.error("no 20,000-clock window in steady state issued every REF that fell due in it");
    print_target("stream_read_bus_busy", pct, "percent", ">=", 90.0,
                 $sformatf(" (%0d REF issued, %0d due in the window)", refs, due));
  endtask

  // Random lines at 2:1 reads to writes on one rank. The firmware fields and
  // the generator's queue depth can be overridden from the command line for
  // exploration; the listed tests never do.
  int random_queue_depth = 8;
  int random_windows = 1;

  task automatic random_2to1_settings();
    void'($value$plusargs("queue_depth=%d", random_queue_depth));
    void'($value$plusargs("windows=%d", random_windows));
    void'($value$plusargs("wr_hi=%d", env.cfg.wr_hi));
    void'($value$plusargs("wr_lo=%d", env.cfg.wr_lo));
    void'($value$plusargs("age_cap=%d", env.cfg.age_cap));
    void'($value$plusargs("page_to=%d", env.cfg.page_to));
    void'($value$plusargs("fgr=%d", env.cfg.fgr));
    void'($value$plusargs("postpone=%d", env.cfg.postpone));
    void'($value$plusargs("pullin=%d", env.cfg.pullin));
  endtask

  task automatic random_2to1_measure(input string label, output real pct);
    longint first_clock;
    real window_pct;
    env.cfg.enable_build_features();
    env.cfg.ref_en = 1;
    bring_up();
    full_backpressure_off();
    gen_stop = 0;
    fork
      begin
        while (!gen_stop) begin
          for (int p = 0; p < 4; p++)
            while (env.rd_q[p].size() + env.wr_q[p].size() < random_queue_depth) begin
              scd_tb_txn t;
              bit [39:0] a;
              a = {6'h0, 27'($urandom), 6'h0} & ((40'h1 << (6 + env.cfg.map_pos[`SCD_MAP_FIELD_RANK])) - 1);
              if (env.coin(67)) t = env.make_read(p, env.rnd(0, 7), a, 1);
              else begin
                t = env.make_write(p, env.rnd(0, 7), a, 1);
                if (!lines_free(t)) continue;
              end
              env.push(t);
            end
          @(posedge clk);
        end
      end
    join_none
    wait_clocks(2000);
    first_clock = env.cycle + 1;

    // Consecutive windows, their mean reported
    pct = 0.0;
    for (int w = 0; w < random_windows; w++) begin
      measure_bus(20000, window_pct);
      $display("window %0d: %0.1f percent", w, window_pct);
      pct += window_pct / random_windows;
    end
    gen_stop = 1;
    drain();
    u_busmon.report(first_clock, 20000 * random_windows, label);
  endtask

  task automatic test_target_random();
    real pct;
    env.watchdog = 120000;
    random_2to1_settings();
    random_2to1_measure("target_random", pct);
    print_target("random_2to1_bus_util", pct, "percent", ">=", 55.0, " (tFAW bound 16/34 = 47.1 percent)");
  endtask

  // Firmware settings that a user may program, each measured from a fresh
  // bring-up with the traffic of target_random. The figures are printed, not
  // judged.
  typedef struct {
    string name;
    int    queue_depth;
    int    wr_hi;
    int    wr_lo;
    int    page_to;
    int    age_cap;
    int    postpone;
    int    fgr;
  } sweep_point_t;

  task automatic test_target_random_sweep();
    sweep_point_t points[$];
    real pct, best_pct;
    string best;
    points.push_back('{"test_settings",                8, 32,  8, 64, 512, 8, 0});
    points.push_back('{"queue_depth_16",              16, 32,  8, 64, 512, 8, 0});
    points.push_back('{"queue_depth_32",              32, 32,  8, 64, 512, 8, 0});
    points.push_back('{"watermarks_40_24",             8, 40, 24, 64, 512, 8, 0});
    points.push_back('{"watermarks_36_28",             8, 36, 28, 64, 512, 8, 0});
    points.push_back('{"watermarks_40_36",             8, 40, 36, 64, 512, 8, 0});
    points.push_back('{"watermarks_40_36_page_to_8",   8, 40, 36,  8, 512, 8, 0});
    points.push_back('{"page_to_8",                    8, 32,  8,  8, 512, 8, 0});
    points.push_back('{"postpone_0",                   8, 32,  8, 64, 512, 0, 0});
    points.push_back('{"watermarks_40_36_postpone_0",  8, 40, 36, 64, 512, 0, 0});
    points.push_back('{"fgr_2x_postpone_0",            8, 32,  8, 64, 512, 0, 1});
    points.push_back('{"fgr_4x_postpone_0",            8, 32,  8, 64, 512, 0, 2});
    points.push_back('{"age_cap_256",                  8, 32,  8, 64, 256, 8, 0});
    points.push_back('{"watermarks_16_8",              8, 16,  8, 64, 512, 8, 0});
    env.watchdog = 80000 * points.size();
    best_pct = 0.0;
    foreach (points[i]) begin
      random_queue_depth = points[i].queue_depth;
      env.cfg.wr_hi      = points[i].wr_hi;
      env.cfg.wr_lo      = points[i].wr_lo;
      env.cfg.page_to    = points[i].page_to;
      env.cfg.age_cap    = points[i].age_cap;
      env.cfg.postpone   = points[i].postpone;
      env.cfg.fgr        = points[i].fgr;
      random_2to1_measure(points[i].name, pct);
      $display("INFO random_2to1_sweep %s: %0.1f percent (queue depth %0d, WR_HI %0d, WR_LO %0d, PAGE_TO %0d, AGE_CAP %0d, POSTPONE %0d, FGR %0d)",
               points[i].name, pct, points[i].queue_depth, points[i].wr_hi, points[i].wr_lo,
               points[i].page_to, points[i].age_cap, points[i].postpone, points[i].fgr);
      if (pct > best_pct) begin
        best_pct = pct;
        best     = points[i].name;
      end
    end
    $display("INFO random_2to1_sweep best: %s at %0.1f percent", best, best_pct);
  endtask

  task automatic test_target_latency();
    scd_tb_txn t;
    bit [39:0] x;
    longint best, lat;
    real beyond, phy_share;
    require_build(env.cfg.build_ecc && env.cfg.build_capar && env.cfg.build_dbi, "ECC_EN, CAPAR_EN and DBI_EN=1");
    env.cfg.enable_build_features();
    env.cfg.page_to = 16'hFFFF;
    bring_up();
    full_backpressure_off();
    x = 40'hA0_0000;
    write_line_wait(0, x);
    settle(100);
    read_line_wait(0, x);
    best = 1000;
    for (int i = 0; i < 6; i++) begin
      settle(200);
      read_line(0, x, t);
      wait_done(t);
      lat = t.t_first - t.t_issue;
      env.note($sformatf("idle page-hit read: AR at clock %0d, first R beat at clock %0d", t.t_issue, t.t_first));
      if (lat < best) best = lat;
    end
    beyond    = real'(best) - real'(env.cfg.cl) / 4.0;
    phy_share = real'(env.cfg.cmd_lat + env.cfg.rd_delay) / 4.0;
    print_target("idle_page_hit_read_beyond_cl", beyond, "clocks", "<=", 12.0);
    $display("INFO idle_page_hit_read PHY model share %0.2f clocks (command %0d CK, read %0d CK), PL %0d CK, CL %0d CK",
             phy_share, env.cfg.cmd_lat, env.cfg.rd_delay, env.cfg.pl, env.cfg.cl);
  endtask

  // ==========================================================================
  // Test registration
  // ==========================================================================
  `SCD_TB_TEST(ddr4_1600_interleave,    test_ddr4_1600_interleave())
  `SCD_TB_TEST(dbi_example,             test_dbi_example())
  `SCD_TB_TEST(random_mixed_1rank,      test_random_mixed(0))
  `SCD_TB_TEST(random_mixed_2rank,      test_random_mixed(1))
  `SCD_TB_TEST(slverr_cases,            test_slverr_cases())
  `SCD_TB_TEST(ordering_table,          test_ordering_table())
  `SCD_TB_TEST(partial_write_masks,     test_partial_write_masks())
  `SCD_TB_TEST(ecc_rmw_poison,          test_ecc_rmw_poison())
  `SCD_TB_TEST(gear_down,               test_gear_down())
  `SCD_TB_TEST(reset_mid_traffic,       test_reset_mid_traffic())
  `SCD_TB_TEST(power_down_self_refresh, test_power_down_self_refresh())
  `SCD_TB_TEST(mrs_pda,                 test_mrs_pda())
  `SCD_TB_TEST(fault_rddata_drop,       test_read_fault(1))
  `SCD_TB_TEST(fault_rddata_late,       test_read_fault(2))
  `SCD_TB_TEST(fault_rddata_spurious,   test_read_fault(3))
  `SCD_TB_TEST(target_stream,           test_target_stream())
  `SCD_TB_TEST(target_random,           test_target_random())
  `SCD_TB_TEST(target_random_sweep,     test_target_random_sweep())
  `SCD_TB_TEST(target_latency,          test_target_latency())
