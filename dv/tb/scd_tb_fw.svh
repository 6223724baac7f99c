// ============================================================================
// scd_tb_fw.svh : firmware sequences and common test steps
// ============================================================================

  // ==========================================================================
  // Reset and clocks
  // ==========================================================================
  task automatic wait_clocks(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic apply_reset(input int clocks);
    @(posedge clk);
    rst_n <= 1'b0;
    wait_clocks(clocks);
    env.flush();
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // ==========================================================================
  // Register programming
  // ==========================================================================
  function automatic bit [31:0] pack4(input int b0, input int b1, input int b2, input int b3);
    return {b3[7:0], b2[7:0], b1[7:0], b0[7:0]};
  endfunction

  task automatic fw_program();
    scd_tb_cfg c;
    bit [31:0] v;
    c = env.cfg;
    u_apb.read(`SCD_REG_ID, v);
    if (v != `SCD_ID_VALUE) env.error($sformatf("ID register reads 0x%08h, expected 0x%08h", v, `SCD_ID_VALUE));
    u_apb.read(`SCD_REG_BUILD, v);
    if (v[4:0] != {DRIFT_EN != 0, DBI_EN != 0, CAPAR_EN != 0, WCRC_EN != 0, ECC_EN != 0} ||
        v[11:8] != RANKS || v[15:12] != BANKS_PER_GROUP)
      env.error($sformatf("BUILD register reads 0x%08h", v));

    // DRAM timings
    u_apb.write(`SCD_REG_TIM0,  pack4(c.trcd, c.trp, c.tras, c.trc));
    u_apb.write(`SCD_REG_TIM1,  pack4(c.trtp, c.twr, c.tccd_s, c.tccd_l));
    u_apb.write(`SCD_REG_TIM2,  pack4(c.trrd_s, c.trrd_l, c.twtr_s, c.twtr_l));
    u_apb.write(`SCD_REG_TIM3,  pack4(c.tfaw, c.rl(), c.wl(), c.pl));
    u_apb.write(`SCD_REG_TIM4,  {c.trfc2[15:0], c.trfc1[15:0]});
    u_apb.write(`SCD_REG_TIM5,  {c.trefi[15:0], c.trfc4[15:0]});
    u_apb.write(`SCD_REG_TIM6,  pack4(c.txp, c.tcke, c.tckesr, c.tmod));
    u_apb.write(`SCD_REG_TIM7,  {c.txsdll[15:0], c.txs[15:0]});
    u_apb.write(`SCD_REG_TIM8,  {c.tzqcs[15:0], c.tzqinit[15:0]});
    u_apb.write(`SCD_REG_TIM9,  {c.txpr[15:0], c.tdllk[15:0]});
    u_apb.write(`SCD_REG_TIM10, pack4(c.tmrd, c.trtw, c.tr2r_rank, c.tw2w_rank));
    u_apb.write(`SCD_REG_TIM11, pack4(c.tw2r_rank, 0, 0, 0));

    // DFI and ODT
    u_apb.write(`SCD_REG_DFI0, pack4(c.tphy_wrlat, c.tphy_wrdata, c.trddata_en, 0));
    u_apb.write(`SCD_REG_DFI1, pack4(c.rdlat(), c.rdlat(), c.rd_tol, 0));
    u_apb.write(`SCD_REG_DFI2, {c.cupd_max[7:0], c.cupd_min[7:0], c.cupd_int[15:0]});
    u_apb.write(`SCD_REG_DFI3, pack4(c.pupd_resp, 0, 0, 0));
    u_apb.write(`SCD_REG_ODT0, c.odt0_word());
    u_apb.write(`SCD_REG_ODT1, c.odt1_word());

    // initialization delays
    u_apb.write(`SCD_REG_INIT0, c.reset_low_clk);
    u_apb.write(`SCD_REG_INIT1, c.cke_low_clk);

    // arbiter, scheduler, refresh
    u_apb.write(`SCD_REG_ARB0, pack4(c.weight[0], c.weight[1], c.weight[2], c.weight[3]));
    u_apb.write(`SCD_REG_ARB1, c.urgent_qos);
    u_apb.write(`SCD_REG_SCH0, {c.age_cap[15:0], c.wr_lo[7:0], c.wr_hi[7:0]});
    u_apb.write(`SCD_REG_SCH1, {c.retain[7:0], c.fwd_wait[7:0], c.page_to[15:0]});
    u_apb.write(`SCD_REG_REF0, c.zqcs_int);
    u_apb.write(`SCD_REG_REF1, {c.sr_idle[15:0], c.pd_idle[15:0]});
    u_apb.write(`SCD_REG_REF2, {24'h0, c.pullin[3:0], c.postpone[3:0]});

    // mode registers
    for (int i = 0; i < 7; i++) begin
      u_apb.write(`SCD_REG_MR_R0 + 4 * i, c.mr[0][i]);
      u_apb.write(`SCD_REG_MR_R1 + 4 * i, c.mr[1][i]);
    end

    // address map
    for (int reg_index = 0; reg_index < 8; reg_index++) begin
      bit [31:0] word;
      word = '0;
      for (int k = 0; k < 4; k++)
        if (4 * reg_index + k < 30) word[8*k +: 6] = c.map_pos[4 * reg_index + k];
      u_apb.write(`SCD_REG_MAP0 + 4 * reg_index, word);
    end
    u_apb.write(`SCD_REG_MAP8, {c.xor_en, 13'h0, c.xor_ba0});
    u_apb.write(`SCD_REG_MAP9, {14'h0, c.xor_ba1});

    u_apb.write(`SCD_REG_FEATURE, c.feature_word());

    if (env.trace_en) begin
      dram_loc_t loc;
      loc = map_line(c, env.trace_line);
      dram.trace_en  = 1;
      dram.trace_key = scd_tb_ddr4::key(loc.rank, loc.bg, loc.ba, loc.row, loc.col);
      env.note($sformatf("trace: line 0x%0h at rank %0d BG %0d BA %0d row 0x%0h col 0x%0h",
                         env.trace_line, loc.rank, loc.bg, loc.ba, loc.row, loc.col));
    end
  endtask

  task automatic fw_init();
    bit [31:0] v;
    int polls;
    u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_INIT_START);
    polls = 0;
    do begin
      wait_clocks(16);
      u_apb.read(`SCD_REG_STATUS, v);
      polls++;
      if (polls > 4000) env.error("STATUS.INIT_DONE not set after initialization");
    end while (!v[`SCD_STAT_INIT_DONE]);
    for (int r = 0; r < env.cfg.ranks(); r++)
      if (!dram.init_complete(r)) env.error($sformatf("INIT_DONE set before rank %0d saw its ZQCL", r));
  endtask

  task automatic bring_up();
    env.cfg.update_derived();
    apply_reset(16);
    fw_program();
    fw_init();
  endtask

  // ==========================================================================
  // Waiting
  // ==========================================================================
  task automatic wait_done(input scd_tb_txn t);
    while (!t.done) @(posedge clk);
  endtask

  task automatic drain();
    while (env.pending() != 0) @(posedge clk);
  endtask

  // Drain, then let write data reach the device and the alert windows close.
  // STATUS.IDLE only covers the queues, so the device must also stay idle
  // through the wait.
  task automatic settle(input int clocks = 300);
    bit [31:0] v;
    drain();
    do begin
      u_apb.read(`SCD_REG_STATUS, v);
    end while (!v[`SCD_STAT_IDLE]);
    do begin
      while (!dram.idle()) @(posedge clk);
      wait_clocks(clocks);
    end while (!dram.idle());
  endtask

  task automatic require_build(input bit ok, input string what);
    if (!ok) env.error($sformatf("test needs %s, which this build removes", what));
  endtask

  // ==========================================================================
  // End-of-test checks
  // ==========================================================================
  task automatic end_checks();
    settle(64);
    if (env.pending() != 0) env.error($sformatf("%0d requests still open at the end", env.pending()));
    if (dram.wr_pend.size() != 0) env.error("device still waits for write data at the end");
    if (u_phy.exp_wren.size() != 0) env.error("PHY still expects dfi_wrdata_en at the end");
    if (u_phy.rd_fifo.size() != 0) env.error("PHY still holds read words at the end");
    env.note($sformatf("done: %0d requests, %0d lines checked, ACT %0d RD %0d WR %0d REF %0d",
                       env.completed, env.data_checks, dram.n_act, dram.n_rd, dram.n_wr, dram.n_ref));
  endtask

  // ==========================================================================
  // Fault planting in stored lines
  // ==========================================================================
  // One flipped bit is corrected by SECDED, two in one beat poison the line.
  // Without ECC the flipped data bit is simply the new expected value.
  task automatic plant_error(input line_addr_t line, input int nbits, input int beat);
    dram_loc_t loc;
    int bit_a, bit_b;
    scd_tb_version v;
    loc   = map_line(env.cfg, line);
    bit_a = $urandom % 72;
    bit_b = -1;
    if (nbits == 2) begin
      do bit_b = $urandom % 72; while (bit_b == bit_a);
    end
    if (!dram.flip_bits(loc.rank, loc.bg, loc.ba, loc.row, loc.col, beat, bit_a, bit_b))
      env.error($sformatf("cannot plant an error in line 0x%0h, it is not stored", line));
    v = env.mem.latest(line);
    if (env.cfg.ecc) begin
      if (nbits == 2) v.poison = 1;
    end else if (bit_a < 64) begin
      v.data[64*beat + bit_a] = ~v.data[64*beat + bit_a];
    end
  endtask
