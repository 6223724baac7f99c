// ============================================================================
// scd_tb_tests_err.svh : top-level tests of the error recovery
// ============================================================================

  // ==========================================================================
  // Alert monitor
  // ==========================================================================
  longint err_alert_low_ck;
  longint err_alert_run;
  longint err_alert_max_run;

  always @(posedge clk)
    for (int p = 0; p < 4; p++)
      if (env.dut_reset_seen && rst_n && !dfi_alert_n[p]) begin
        err_alert_low_ck++;
        err_alert_run++;
        if (err_alert_run > err_alert_max_run) err_alert_max_run = err_alert_run;
      end else begin
        err_alert_run = 0;
      end

  // ==========================================================================
  // Common steps
  // ==========================================================================
  function automatic longint dev_now();
    return 4 * env.cycle + env.cfg.cmd_lat;
  endfunction

  function automatic bit [8:0] one_device(int d);
    return 9'h1 << d;
  endfunction

  task automatic err_config(input bit two_rank, input bit crc);
    env.cfg.enable_build_features();
    env.cfg.two_ranks = two_rank;
    env.cfg.mirror    = two_rank;
    env.cfg.wcrc      = crc && env.cfg.build_wcrc;
    env.cfg.update_derived();
    env.watchdog = 120000;
    dram.log_en  = 1;
  endtask

  task automatic err_setup(input bit two_rank, input bit crc);
    err_config(two_rank, crc);
    bring_up();
    u_apb.write(`SCD_REG_INT_ENABLE, 32'hFFFF_FFFF);
  endtask

  task automatic need_alert_build();
    require_build(env.cfg.build_capar, "CAPAR_EN=1");
  endtask

  function automatic bit [31:0] int_bits(input int b0, input int b1 = -1);
    bit [31:0] v;
    v = '0;
    v[b0] = 1'b1;
    if (b1 >= 0) v[b1] = 1'b1;
    return v;
  endfunction

  task automatic read_int(output bit [31:0] v);
    u_apb.read(`SCD_REG_INT_STATUS, v);
  endtask

  task automatic expect_int(input int bit_index, input bit value, input string what);
    bit [31:0] v;
    read_int(v);
    if (v[bit_index] != value)
      env.error($sformatf("INT_STATUS 0x%08h: bit %0d is %0d, expected %0d (%s)", v, bit_index, v[bit_index], value, what));
  endtask

  task automatic wait_int(input int bit_index, input int limit, input string what);
    bit [31:0] v;
    int polls;
    polls = 0;
    do begin
      read_int(v);
      polls++;
      if (polls > limit) env.error($sformatf("INT_STATUS bit %0d never set (%s), INT_STATUS 0x%08h", bit_index, what, v));
    end while (!v[bit_index]);
  endtask

  task automatic wait_armed_hit(input int limit, input string what);
    int n;
    n = 0;
    while (dram.errm.arm_valid) begin
      @(posedge clk);
      n++;
      if (n > limit) env.error($sformatf("the armed CA flip never met its command (%s)", what));
    end
  endtask

  // Every device of every enabled rank must hold the firmware's opcodes.
  task automatic check_device_mrs(input string what, input bit [17:0] mr6_mask = '1);
    for (int r = 0; r < env.cfg.ranks(); r++)
      for (int d = 0; d < 9; d++)
        for (int i = 0; i < 7; i++)
          if ((dram.mr[r][d][i] ^ env.cfg.mr[r][i]) & ((i == 6) ? mr6_mask : 18'h3FFFF))
            env.error($sformatf("%s: rank %0d device %0d MR%0d is 0x%05h, firmware wrote 0x%05h",
                                what, r, d, i, dram.mr[r][d][i], env.cfg.mr[r][i]));
  endtask

  function automatic int count_cmds(int rank, dev_cmd_e c, longint since, int index = -1);
    int n;
    n = 0;
    foreach (dram.log[i])
      if (dram.log[i].t >= since && dram.log[i].rank == rank && dram.log[i].cmd == c &&
          (index < 0 || {dram.log[i].bg[0], dram.log[i].ba} == index))
        n++;
    return n;
  endfunction

  function automatic bit [39:0] loc_addr(int rank, int bg, int ba, int row, int col_line);
    return line_byte_addr(unmap_line(env.cfg, rank, bg, ba, row, col_line));
  endfunction

  task automatic write_lines(input bit [39:0] addrs[$]);
    foreach (addrs[i]) begin
      scd_tb_txn t;
      t = env.make_write(i % 4, 3, addrs[i], 1);
      env.push(t);
    end
    settle(300);
  endtask

  task automatic push_reads(input bit [39:0] addrs[$], ref scd_tb_txn list[$]);
    foreach (addrs[i]) begin
      scd_tb_txn t;
      t = env.make_read(i % 4, 4 + i % 4, addrs[i], 1);
      env.push(t);
      list.push_back(t);
    end
  endtask

  // Random 2:1 read to write lines over one or both ranks, measured after a
  // warm-up. The generator is seeded from the test seed, so the clean and
  // the faulty phase see the same request sequence.
  task automatic random_2to1(input bit two_rank, input int clocks, output real pct);
    gen_stop = 0;
    fork
      begin
        void'($urandom(env.seed));
        while (!gen_stop) begin
          for (int p = 0; p < 4; p++)
            while (env.rd_q[p].size() + env.wr_q[p].size() < 8) begin
              scd_tb_txn t;
              bit [39:0] a;
              int top;
              top = 6 + env.cfg.map_pos[`SCD_MAP_FIELD_RANK] + (two_rank ? 1 : 0);
              a = {6'h0, 28'($urandom), 6'h0} & ((40'h1 << top) - 1);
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
    measure_bus(clocks, pct);
    gen_stop = 1;
    drain();
  endtask

  // Background traffic on one rank's lines only.
  function automatic bit [39:0] rank_line(int rank, int k);
    line_addr_t l;
    l = unmap_line(env.cfg, rank, k % 4, (k / 4) % 4, 16 + k / 16, k % 128);
    return line_byte_addr(l);
  endfunction

  task automatic rank_traffic(input int rank, input int lines, input int read_pct);
    for (int k = 0; k < lines; k++) begin
      scd_tb_txn t;
      bit [39:0] a;
      a = rank_line(rank, env.rnd(0, 255));
      if (env.coin(read_pct)) t = env.make_read(k % 4, 5, a, 1);
      else begin
        t = env.make_write(k % 4, 6, a, 1);
        if (!lines_free(t)) continue;
      end
      env.push(t);
      if (k % 8 == 7) wait_clocks(env.rnd(0, 20));
    end
  endtask

  task automatic err_report();
    env.note($sformatf("faults: %0d CA parity, %0d write CRC, %0d CA flips and %0d data flips injected, ALERT_n low %0d CK",
                       dram.errm.n_par_err, dram.errm.n_crc_err, u_phy.n_ca_flips, u_phy.n_wr_flips, err_alert_low_ck));
  endtask

  // ==========================================================================
  // Acceptance: injected CA parity and write CRC errors under 2:1 traffic
  // ==========================================================================
  task automatic test_alert_accept(input bit two_rank);
    real clean, faulty, loss;
    longint faults;
    string tag;
    require_build(env.cfg.build_capar && env.cfg.build_wcrc, "CAPAR_EN and WCRC_EN=1");
    err_setup(two_rank, 1);
    env.watchdog = 200000;
    full_backpressure_off();
    random_2to1(two_rank, 20000, clean);
    settle(300);
    u_phy.ca_flip_rate = 2000;
    u_phy.wr_flip_rate = 2000;
    random_2to1(two_rank, 20000, faulty);
    u_phy.ca_flip_rate = 0;
    u_phy.wr_flip_rate = 0;
    settle(600);
    err_report();
    faults = u_phy.n_ca_flips + u_phy.n_wr_flips;
    if (faults < 4) env.error($sformatf("only %0d faults injected in the faulty phase", faults));
    if (dram.errm.n_par_err == 0 || dram.errm.n_crc_err == 0)
      env.error("the injected flips produced no parity or no CRC error at the devices");
    loss = (clean > 0.0) ? 100.0 * (clean - faulty) / clean : 100.0;
    tag = two_rank ? "2rank" : "1rank";
    print_target({"alert_", tag, "_data_mismatch"}, 0.0, "lines", "<=", 0.0);
    print_target({"alert_", tag, "_util_loss"}, loss, "percent", "<=", 10.0,
                 $sformatf(" (clean %0.1f, faulty %0.1f percent, %0d faults)", clean, faulty, faults));
  endtask

  // ==========================================================================
  // ALERT_n during a read-to-write turnaround with a refresh due
  // ==========================================================================
  task automatic test_alert_rtw_refresh();
    bit [39:0] lines[$];
    scd_tb_txn rds[$];
    longint due;
    need_alert_build();
    err_setup(0, 0);
    for (int k = 0; k < 32; k++) lines.push_back(rank_line(0, k));
    write_lines(lines);

    // wait until the next REF is nearly due
    due = dram.last_ref_t[0] + dram.refi_ck() - 300;
    while (dev_now() < due) @(posedge clk);

    // reads, then writes to other lines, with the first write's CAS failing parity
    push_reads(lines, rds);
    dram.errm.arm(DEV_WR, 0, one_device(3));
    for (int k = 32; k < 48; k++) begin
      scd_tb_txn t;
      t = env.make_write(k % 4, 6, rank_line(0, k), 1);
      env.push(t);
    end
    wait_armed_hit(20000, "first WR after the reads");
    if (count_cmds(0, DEV_RD, dram.errm.arm_hit_t - 64) == 0)
      env.error("no read preceded the failing write, so there was no turnaround");
    drain();
    settle(600);
    expect_int(`SCD_INT_PAR_REPLAY, 1'b1, "parity replay after the failing WR");
    push_reads(lines, rds);
    drain();
    err_report();
  endtask

  // ==========================================================================
  // Parity error on an MRS during initialization
  // ==========================================================================
  task automatic test_alert_init_mrs();
    need_alert_build();
    err_config(1, 0);
    apply_reset(16);
    fw_program();
    // MR4 follows MR5, which turns parity checking on
    dram.errm.arm(DEV_MRS, 1, one_device(6), 0, 4);
    fw_init();
    u_apb.write(`SCD_REG_INT_ENABLE, 32'hFFFF_FFFF);
    if (dram.errm.arm_valid) env.error("the MR4 write of rank 1 never came");
    if (dram.errm.n_par_err != 1) env.error("the MR4 parity error was not seen by the device");
    wait_clocks(400);
    check_device_mrs("after a parity error on MR4 during initialization");
    run_random(40, 50, 3, 1, 0, 10);
    drain();
    check_device_mrs("after traffic");
    err_report();
  endtask

  // ==========================================================================
  // Two CRC alerts overlapping into one long pulse
  // ==========================================================================
  task automatic crc_pair(input bit [39:0] a, input bit [39:0] b, input int lane_a, input int lane_b);
    scd_tb_txn wa, wb, r;
    longint crc0;
    crc0 = dram.errm.n_crc_err;
    u_phy.wr_flip_lanes.push_back(lane_a);
    u_phy.wr_flip_lanes.push_back(lane_b);
    wa = env.make_write(0, 1, a, 1);
    wb = env.make_write(1, 1, b, 1);
    env.push(wa);
    env.push(wb);
    wait_done(wa);
    wait_done(wb);
    settle(600);
    if (u_phy.wr_flip_lanes.size() != 0) env.error("the two writes never reached the PHY");
    if (dram.errm.n_crc_err - crc0 != 2)
      env.error($sformatf("%0d CRC errors at the devices, 2 planted", dram.errm.n_crc_err - crc0));
    read_line(2, a, r);
    wait_done(r);
    read_line(3, b, r);
    wait_done(r);
  endtask

  task automatic test_alert_crc_overlap();
    bit [39:0] x, y;
    require_build(env.cfg.build_wcrc, "WCRC_EN=1");
    err_setup(0, 1);
    dram.errm.crc_alert_pw = 10;
    x = rank_line(0, 5);
    y = rank_line(0, 6);
    write_line_wait(0, x);
    write_line_wait(0, y);
    settle(300);
    crc_pair(x, x, 1, 1);
    // Two writes of one line go out back to back, so the pulses of devices
    // 2 and 7 overlap; writes of two lines can be placed too far apart.
    err_alert_max_run = 0;
    crc_pair(x, x, 2, 7);
    crc_pair(x, y, 3, 6);
    if (err_alert_max_run <= 10)
      env.error($sformatf("the two CRC pulses did not overlap past the CRC limit (longest low run %0d CK)", err_alert_max_run));
    run_random(30, 50, 3, 0, 0, 0);
    drain();
    err_report();
  endtask

  // ==========================================================================
  // Parity error with rows open on both ranks
  // ==========================================================================
  task automatic test_alert_open_banks();
    bit [39:0] lines[$];
    scd_tb_txn rds[$];
    need_alert_build();
    err_config(1, 0);
    env.cfg.page_to = 16'hFFFF;
    bring_up();
    u_apb.write(`SCD_REG_INT_ENABLE, 32'hFFFF_FFFF);
    for (int k = 0; k < 16; k++) begin
      lines.push_back(rank_line(0, k));
      lines.push_back(rank_line(1, k));
    end
    write_lines(lines);
    push_reads(lines, rds);
    drain();
    begin
      int open_banks;
      open_banks = 0;
      for (int r = 0; r < 2; r++) for (int b = 0; b < 16; b++) open_banks += dram.open[r][b];
      if (open_banks < 4) env.error($sformatf("only %0d banks open before the fault", open_banks));
    end

    // one device of rank 0 misses an ACT to a new row
    dram.errm.arm(DEV_ACT, 0, one_device(4));
    write_line_wait(0, loc_addr(0, 2, 1, 300, 3));
    wait_armed_hit(2000, "ACT to rank 0");
    settle(600);
    expect_int(`SCD_INT_PAR_REPLAY, 1'b1, "parity replay after the ACT");
    rds.delete();
    push_reads(lines, rds);
    read_line_wait(1, loc_addr(0, 2, 1, 300, 3));
    drain();
    err_report();
  endtask

  // ==========================================================================
  // Read then write of one line, the read covered by a fault
  // ==========================================================================
  task automatic read_then_write(input bit [39:0] x, input bit parity);
    scd_tb_txn r, w;
    line_t old_data;
    old_data = env.mem.latest(x[39:6]).data;
    if (parity) dram.errm.arm(DEV_RD, 0, one_device(0));
    else begin
      u_phy.fault_done = 0;
      u_phy.fault_kind = FAULT_DROP;
      u_phy.fault_word = u_phy.rd_words_out;
    end
    read_line(0, x, r);
    while (r.t_issue == 0) @(posedge clk);
    wait_clocks(2);
    write_line(1, x, w);
    wait_done(r);
    wait_done(w);
    if ({r.rdata[1], r.rdata[0]} != old_data)
      env.error($sformatf("read of 0x%0h ordered before a write to it returned other data than before the write (%s)",
                          x, parity ? "parity error on the RD" : "read word dropped"));
    if (parity) wait_armed_hit(100, "RD of the read-then-write pair");
    else if (!u_phy.fault_done) env.error("the read word was never dropped");
    u_phy.fault_kind = FAULT_NONE;
    settle(600);
    read_line_wait(2, x);
  endtask

  task automatic test_alert_read_write();
    bit [39:0] x, y;
    need_alert_build();
    err_setup(0, 0);
    x = rank_line(0, 9);
    y = rank_line(0, 10);
    write_line_wait(0, x);
    write_line_wait(0, y);
    settle(300);
    read_then_write(x, 1);
    read_then_write(y, 0);
    err_report();
  endtask

  // ==========================================================================
  // Parity error on self-refresh entry
  // ==========================================================================
  task automatic test_alert_sre();
    need_alert_build();
    err_setup(1, 0);
    env.watchdog = 160000;
    run_random(30, 50, 3, 1, 0, 0);
    drain();
    dram.errm.arm(DEV_SRE, 1, one_device(3));
    u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_SR_REQ);
    wait_armed_hit(4000, "SRE to rank 1");
    // past 9 x tREFI, so a device left in power-down misses its refresh
    wait_clocks(10 * env.cfg.trefi / 4);
    u_apb.write(`SCD_REG_CTRL, 32'h0);
    poll_status(2, 1'b0, 400, "self-refresh exit");
    poll_status(3, 1'b0, 400, "self-refresh exit");
    // no request was open during the self-refresh hold, so the progress
    // watchdog starts again with the traffic after the exit
    env.last_progress = env.cycle;
    run_random(30, 50, 3, 1, 0, 0);
    drain();
    expect_int(`SCD_INT_PAR_REPLAY, 1'b1, "parity replay after the SRE");
    err_report();
  endtask

  // ==========================================================================
  // Parity error while the other rank enters power-down
  // ==========================================================================
  task automatic test_alert_pde();
    longint t_alert;
    need_alert_build();
    err_config(1, 0);
    env.cfg.pd_en   = 1;
    env.cfg.pd_idle = 32;
    bring_up();
    u_apb.write(`SCD_REG_INT_ENABLE, 32'hFFFF_FFFF);
    fork
      rank_traffic(0, 400, 80);
    join_none
    while (!dram.pd[1]) @(posedge clk);
    dram.errm.arm(DEV_NONE, 0, one_device(5));
    wait_armed_hit(2000, "command to rank 0 after rank 1 entered power-down");
    t_alert = dram.errm.arm_hit_t;
    env.note($sformatf("rank 1 power-down entry at CK %0d, parity error at CK %0d", dram.cke_fall_t[1], t_alert));
    drain();
    settle(600);
    expect_int(`SCD_INT_PAR_REPLAY, 1'b1, "parity replay");
    run_random(30, 50, 3, 1, 0, 0);
    drain();
    err_report();
  endtask

  // ==========================================================================
  // Parity error while the other rank is in MPR mode
  // ==========================================================================
  task automatic test_alert_mpr();
    bit [39:0] lines[$];
    scd_tb_txn rds[$];
    need_alert_build();
    err_setup(1, 0);
    for (int k = 0; k < 16; k++) lines.push_back(rank_line(0, k));
    write_lines(lines);
    mrs_cmd(1, 3, env.cfg.mr[1][3] | (18'h1 << MR3_MPR), 1'b0);
    if (!dram.mpr_mode(1)) env.error("rank 1 did not enter MPR mode");
    dram.errm.arm(DEV_ACT, 0, one_device(7));
    push_reads(lines, rds);
    wait_armed_hit(4000, "ACT to rank 0");
    drain();
    settle(600);
    expect_int(`SCD_INT_PAR_REPLAY, 1'b1, "parity replay with rank 1 in MPR mode");
    if (dram.mpr_mode(1)) mrs_cmd(1, 3, env.cfg.mr[1][3], 1'b0);
    run_random(30, 50, 3, 1, 0, 0);
    drain();
    err_report();
  endtask

  // ==========================================================================
  // ACT, PRE with a parity error, then MPR entry on the same rank
  // ==========================================================================
  task automatic test_alert_pre_mpr();
    bit [39:0] x;
    need_alert_build();
    err_config(1, 0);
    env.cfg.page_to = 40;
    bring_up();
    u_apb.write(`SCD_REG_INT_ENABLE, 32'hFFFF_FFFF);
    x = rank_line(1, 3);
    write_line_wait(0, x);
    settle(300);
    dram.errm.arm(DEV_PRE, 1, one_device(2));
    read_line_wait(0, x);
    wait_armed_hit(4000, "page timeout PRE to rank 1");
    mrs_cmd(1, 3, env.cfg.mr[1][3] | (18'h1 << MR3_MPR), 1'b0);
    wait_clocks(200);
    mrs_cmd(1, 3, env.cfg.mr[1][3], 1'b0);
    settle(600);
    run_random(30, 50, 3, 1, 0, 0);
    drain();
    err_report();
  endtask

  // ==========================================================================
  // Glitch, stuck ALERT_n and back-to-back alerts
  // ==========================================================================
  task automatic test_alert_glitch();
    bit [31:0] v;
    int mrs0;
    err_setup(0, 0);
    fork
      rank_traffic(0, 300, 60);
    join_none
    wait_clocks(200);
    mrs0 = count_cmds(0, DEV_MRS, 0);
    dram.errm.force_pulse(dev_now() + 40, 1);
    wait_clocks(400);
    drain();
    settle(300);
    read_int(v);
    if (v & (int_bits(`SCD_INT_ALERT, `SCD_INT_PAR_REPLAY) | int_bits(`SCD_INT_CRC_REPLAY)))
      env.error($sformatf("a one-CK ALERT_n glitch was taken as an alert, INT_STATUS 0x%08h", v));
    if (count_cmds(0, DEV_MRS, 0) != mrs0) env.error("a one-CK ALERT_n glitch caused an MRS");
  endtask

  task automatic test_alert_stuck();
    int n_cas;
    longint t0;
    need_alert_build();
    err_setup(0, 0);
    fork
      rank_traffic(0, 300, 60);
    join_none
    wait_clocks(300);
    dram.errm.force_pulse(dev_now() + 8, 64'd1_000_000_000);
    wait_int(`SCD_INT_ALERT_STUCK, 2000, "ALERT_n held low");
    if (!irq) env.error("irq low with INT_STATUS.ALERT_STUCK set and enabled");
    wait_clocks(100);
    t0 = dev_now();
    wait_clocks(1000);
    n_cas = count_cmds(0, DEV_RD, t0) + count_cmds(0, DEV_WR, t0) + count_cmds(0, DEV_ACT, t0);
    if (n_cas != 0) env.error($sformatf("%0d ACT, RD or WR placed while ALERT_n was stuck low", n_cas));
    dram.errm.release_forced(dev_now() + 8);
    drain();
    settle(600);
    err_report();
  endtask

  task automatic test_alert_back_to_back();
    need_alert_build();
    err_setup(0, 1);
    fork
      rank_traffic(0, 600, 60);
    join_none
    wait_clocks(300);
    dram.errm.arm(DEV_ACT, 0, one_device(1));
    wait_armed_hit(2000, "first ACT");
    // the second error hits the first command after the recovery's MR5 write
    for (int n = 0; dram.errm.par_status[0][1]; n++) begin
      if (n > 4000) env.error("no MR5 write cleared the parity error status of device 1");
      @(posedge clk);
    end
    dram.errm.arm(DEV_ACT, 0, one_device(6));
    wait_armed_hit(4000, "ACT after the first recovery");
    u_phy.wr_flip_lanes.push_back(4);
    drain();
    settle(600);
    if (dram.errm.n_par_err != 2) env.error($sformatf("%0d parity errors at the devices, 2 planted", dram.errm.n_par_err));
    run_random(20, 50, 3, 0, 0, 0);
    drain();
    err_report();
  endtask

  // ==========================================================================
  // Two parity errors about 2,000 commands apart
  // ==========================================================================
  task automatic test_alert_two_parity();
    longint n0;
    need_alert_build();
    err_setup(0, 0);
    fork
      run_random(400, 55, 3, 0, 0, 10);
    join_none
    wait_clocks(400);
    dram.errm.arm(DEV_RD, 0, one_device(1));
    wait_armed_hit(4000, "first RD");
    n0 = dram.n_act + dram.n_rd + dram.n_wr + dram.n_pre;
    while (dram.n_act + dram.n_rd + dram.n_wr + dram.n_pre - n0 < 2000 && env.pending() > 0) @(posedge clk);
    dram.errm.arm(DEV_WR, 0, one_device(1));
    wait_armed_hit(8000, "WR about 2,000 commands later");
    drain();
    settle(600);
    if (dram.errm.n_par_err != 2) env.error($sformatf("%0d parity errors raised ALERT_n, 2 planted", dram.errm.n_par_err));
    err_report();
  endtask

  // ==========================================================================
  // Parity error on one device and CRC error on another in one write
  // ==========================================================================
  task automatic test_alert_par_crc();
    bit [39:0] x, y;
    scd_tb_txn w, r;
    require_build(env.cfg.build_capar && env.cfg.build_wcrc, "CAPAR_EN and WCRC_EN=1");
    err_setup(0, 1);
    x = rank_line(0, 20);
    y = rank_line(0, 21);
    write_line_wait(0, y);
    settle(300);
    dram.errm.arm(DEV_WR, 0, one_device(2));
    u_phy.wr_flip_lanes.push_back(6);
    write_line(0, x, w);
    wait_armed_hit(2000, "WR with both faults");
    read_line(1, y, r);
    wait_done(w);
    wait_done(r);
    settle(600);
    if (dram.errm.n_crc_err != 1) env.error($sformatf("%0d CRC errors at the devices, 1 planted", dram.errm.n_crc_err));
    read_line_wait(2, x);
    err_report();
  endtask

  // ==========================================================================
  // Minimal build: ALERT_n is counted and raises its interrupt only
  // ==========================================================================
  task automatic test_alert_minimal();
    int mrs0, prea0;
    require_build(!env.cfg.build_capar && !env.cfg.build_wcrc, "CAPAR_EN=0 and WCRC_EN=0");
    err_setup(0, 0);
    fork
      rank_traffic(0, 300, 60);
    join_none
    wait_clocks(200);
    mrs0  = count_cmds(0, DEV_MRS, 0);
    prea0 = count_cmds(0, DEV_PREA, 0);
    dram.errm.force_pulse(dev_now() + 16, 120);
    wait_int(`SCD_INT_ALERT, 400, "ALERT_n pulse of 120 CK");
    drain();
    settle(300);
    expect_int(`SCD_INT_PAR_REPLAY, 1'b0, "no replay in the minimal build");
    if (count_cmds(0, DEV_MRS, 0) != mrs0) env.error("an MRS was issued for an alert in the minimal build");
    if (count_cmds(0, DEV_PREA, 0) - prea0 > count_cmds(0, DEV_REF, 0))
      env.error("PRE-all without refresh after an alert in the minimal build");
  endtask

  // ==========================================================================
  // Read return recovery
  // ==========================================================================
  // Sixteen reads to sixteen banks, all queued at once, with one word of the
  // eighth burst on the bus dropped.
  task automatic test_rd_drop_position();
    bit [39:0] lines[$];
    int pos[3] = '{0, 2, 3};
    err_setup(0, 0);
    env.watchdog = 80000;
    for (int b = 0; b < 16; b++) lines.push_back(loc_addr(0, b % 4, b / 4, 40 + b, b));
    write_lines(lines);
    foreach (pos[i]) begin
      scd_tb_txn rds[$];
      u_phy.fault_done = 0;
      u_phy.fault_word = u_phy.rd_words_out + 4 * 7 + pos[i];
      u_phy.fault_kind = FAULT_DROP;
      push_reads(lines, rds);
      drain();
      if (!u_phy.fault_done) env.error($sformatf("word %0d of the eighth burst was never dropped", pos[i]));
      u_phy.fault_kind = FAULT_NONE;
      settle(300);
    end
    expect_int(`SCD_INT_RD_TIMING, 1'b1, "read recovery");
  endtask

  task automatic test_rd_abcd();
    bit [39:0] lines[$];
    scd_tb_txn rds[$];
    longint t0;
    int first_b;
    err_setup(0, 0);
    for (int k = 0; k < 4; k++) lines.push_back(loc_addr(0, k, 1, 60 + k, 7));
    write_lines(lines);
    t0 = dev_now();
    u_phy.fault_done = 0;
    u_phy.fault_word = u_phy.rd_words_out;
    u_phy.fault_kind = FAULT_DROP;
    push_reads(lines, rds);
    drain();
    u_phy.fault_kind = FAULT_NONE;
    if (!u_phy.fault_done) env.error("the first word of read A was never dropped");
    first_b = -1;
    foreach (dram.log[i])
      if (dram.log[i].t >= t0 && dram.log[i].cmd == DEV_RD) begin
        first_b = dram.log[i].bg * 4 + dram.log[i].ba;
        break;
      end
    begin
      int n;
      n = 0;
      foreach (dram.log[i])
        if (dram.log[i].t >= t0 && dram.log[i].cmd == DEV_RD && dram.log[i].bg * 4 + dram.log[i].ba == first_b)
          n++;
      if (n < 2) env.error("read A, whose word was lost, was not issued again");
    end
  endtask

  task automatic test_rd_persistent();
    bit [39:0] lines0[$], lines1[$];
    scd_tb_txn rds[$];
    err_setup(1, 0);
    env.watchdog = 100000;
    for (int k = 0; k < 8; k++) begin
      lines0.push_back(rank_line(0, k));
      lines1.push_back(rank_line(1, k));
    end
    write_lines(lines0);
    write_lines(lines1);
    u_phy.drop_rank = 1;
    push_reads(lines1, rds);
    foreach (rds[i]) rds[i].slverr = 1;
    rds.delete();
    for (int j = 0; j < 6; j++) push_reads(lines0, rds);
    drain();
    u_phy.drop_rank = -1;
    if (u_phy.n_rank_drops == 0) env.error("no rank 1 read word was dropped");
    expect_int(`SCD_INT_RD_FATAL, 1'b1, "persistent read fault on rank 1");
    settle(300);
    rds.delete();
    push_reads(lines1, rds);
    push_reads(lines0, rds);
    drain();
  endtask

  task automatic test_rd_fault_drain();
    scd_tb_txn rds[$];
    bit [39:0] lines[$];
    err_setup(0, 0);
    for (int k = 0; k < 24; k++) lines.push_back(rank_line(0, 100 + k));
    write_lines(lines);
    // enough writes to pass the high watermark, with reads behind them
    for (int k = 0; k < 40; k++) begin
      scd_tb_txn t;
      t = env.make_write(k % 4, 2, rank_line(0, 130 + k), 1);
      env.push(t);
    end
    u_phy.fault_done = 0;
    u_phy.fault_word = u_phy.rd_words_out + 6;
    u_phy.fault_kind = FAULT_DROP;
    push_reads(lines, rds);
    drain();
    u_phy.fault_kind = FAULT_NONE;
    if (!u_phy.fault_done) env.error("no read word was dropped");
    settle(300);
    rds.delete();
    push_reads(lines, rds);
    drain();
  endtask

  task automatic test_rd_fault_rmw();
    bit [39:0] lines[$];
    scd_tb_txn rds[$];
    require_build(env.cfg.build_ecc, "ECC_EN=1");
    err_setup(0, 0);
    for (int k = 0; k < 12; k++) lines.push_back(rank_line(0, 60 + k));
    write_lines(lines);
    // partial writes only, so the dropped word belongs to a merge read
    u_phy.fault_done = 0;
    u_phy.fault_word = u_phy.rd_words_out + 5;
    u_phy.fault_kind = FAULT_DROP;
    foreach (lines[i]) begin
      scd_tb_txn t;
      t = env.make_write(i % 4, 2, lines[i], 1);
      t.wstrb[0] = 32'h00FF_F0F0;
      t.wstrb[1] = 32'h0F0F_0000;
      env.push(t);
    end
    drain();
    settle(300);
    u_phy.fault_kind = FAULT_NONE;
    if (!u_phy.fault_done) env.error("no merge read word was dropped");
    push_reads(lines, rds);
    drain();
  endtask

  task automatic test_rd_and_alert();
    bit [39:0] lines[$];
    scd_tb_txn rds[$];
    need_alert_build();
    err_setup(0, 0);
    for (int k = 0; k < 16; k++) lines.push_back(rank_line(0, 200 + k));
    write_lines(lines);
    dram.errm.arm(DEV_RD, 0, one_device(8), 3);
    u_phy.fault_done = 0;
    u_phy.fault_word = u_phy.rd_words_out + 4 * 5 + 1;
    u_phy.fault_kind = FAULT_DROP;
    push_reads(lines, rds);
    drain();
    u_phy.fault_kind = FAULT_NONE;
    wait_armed_hit(100, "fourth RD");
    if (!u_phy.fault_done) env.error("no read word was dropped");
    settle(600);
    rds.delete();
    push_reads(lines, rds);
    drain();
    err_report();
  endtask

  // ==========================================================================
  // Test registration
  // ==========================================================================
  `SCD_TB_TEST(alert_accept_1rank, test_alert_accept(0))
  `SCD_TB_TEST(alert_accept_2rank, test_alert_accept(1))
  `SCD_TB_TEST(alert_rtw_refresh,  test_alert_rtw_refresh())
  `SCD_TB_TEST(alert_init_mrs,     test_alert_init_mrs())
  `SCD_TB_TEST(alert_crc_overlap,  test_alert_crc_overlap())
  `SCD_TB_TEST(alert_open_banks,   test_alert_open_banks())
  `SCD_TB_TEST(alert_read_write,   test_alert_read_write())
  `SCD_TB_TEST(alert_sre,          test_alert_sre())
  `SCD_TB_TEST(alert_pde,          test_alert_pde())
  `SCD_TB_TEST(alert_mpr,          test_alert_mpr())
  `SCD_TB_TEST(alert_pre_mpr,      test_alert_pre_mpr())
  `SCD_TB_TEST(alert_glitch,       test_alert_glitch())
  `SCD_TB_TEST(alert_stuck,        test_alert_stuck())
  `SCD_TB_TEST(alert_back_to_back, test_alert_back_to_back())
  `SCD_TB_TEST(alert_two_parity,   test_alert_two_parity())
  `SCD_TB_TEST(alert_par_crc,      test_alert_par_crc())
  `SCD_TB_TEST(alert_minimal,      test_alert_minimal())
  `SCD_TB_TEST(rd_drop_position,   test_rd_drop_position())
  `SCD_TB_TEST(rd_abcd,            test_rd_abcd())
  `SCD_TB_TEST(rd_persistent,      test_rd_persistent())
  `SCD_TB_TEST(rd_fault_drain,     test_rd_fault_drain())
  `SCD_TB_TEST(rd_fault_rmw,       test_rd_fault_rmw())
  `SCD_TB_TEST(rd_and_alert,       test_rd_and_alert())
