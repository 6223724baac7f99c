// ============================================================================
// scd_tb_tests_drift_start.svh : training started against drift tap writes
// ============================================================================

  // ==========================================================================
  // Tap port and CTRL monitor
  // ==========================================================================
  // An offer is a tap write from the clock its fields first show on the
  // port, so a write loaded by the controller at clock t is seen at t + 1.
  // A step is the first offer of a new PROBE value on rank 0.
  typedef struct {
    longint t;
    longint hs;
    int     rank;
    int     lane;
    int     kind;
    int     value;
  } dstart_offer_t;

  dstart_offer_t dstart_offers[$];
  dstart_offer_t dstart_steps[$];
  bit            dstart_log_en;
  bit            dstart_valid_q;
  bit            dstart_hs_q;
  int            dstart_probe_q;
  longint        dstart_apb_t;
  longint        dstart_ctrl_t;
  longint        dstart_train_from[$];
  longint        dstart_train_to[$];
  bit            dstart_stop;

  initial begin
    dstart_apb_t   = NEVER;
    dstart_ctrl_t  = NEVER;
    dstart_probe_q = 0;
  end

  always @(posedge clk) begin
    if (psel && penable && pready && pwrite) begin
      dstart_apb_t = env.cycle;
      if (paddr == `SCD_REG_CTRL && pwdata[`SCD_CTRL_TRAIN_START]) dstart_ctrl_t = env.cycle;
    end
    if (dstart_log_en && tap_valid && (!dstart_valid_q || dstart_hs_q)) begin
      dstart_offer_t o;
      o.t     = env.cycle;
      o.hs    = NEVER;
      o.rank  = tap_rank;
      o.lane  = tap_lane;
      o.kind  = tap_kind;
      o.value = scd_tb_eye::signed8(tap_value);
      dstart_offers.push_back(o);
      if (o.kind == KIND_PROBE && o.rank == 0 && o.value != dstart_probe_q) dstart_steps.push_back(o);
      if (o.kind == KIND_PROBE && o.rank == 0) dstart_probe_q = o.value;
    end
    if (dstart_log_en && tap_valid && tap_ready && dstart_offers.size() > 0)
      dstart_offers[dstart_offers.size()-1].hs = env.cycle;
    dstart_valid_q = tap_valid;
    dstart_hs_q    = tap_valid && tap_ready;
  end

  // ==========================================================================
  // Common steps
  // ==========================================================================
  // Clocks from a write call made just after a clock edge to the clock in
  // which the controller takes the write
  task automatic dstart_apb_latency(output int latency);
    longint t_call;
    @(posedge clk);
    t_call = env.cycle;
    u_apb.write(`SCD_REG_INT_ENABLE, 32'hFFFF_FFFF);
    // the monitor records the write in the clock edge where the call returns
    #1;
    latency = int'(dstart_apb_t - t_call);
    env.note($sformatf("APB write taken %0d clocks after the call", latency));
  endtask

  // TRAIN_START taken by the controller in clock t_want, or as near after
  // it as the call allows
  task automatic dstart_train_start_at(input longint t_want, input int latency, output longint t_taken);
    while (env.cycle + latency < t_want) @(posedge clk);
    u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_TRAIN_START);
    #1;
    t_taken = dstart_ctrl_t;
    dstart_train_from.push_back(t_taken);
  endtask

  task automatic dstart_train_done();
    wait_train_done(200000);
    dstart_train_to.push_back(env.cycle);
  endtask

  // Single-line requests to rank 0 with about twelve open, until
  // dstart_stop is set
  task automatic dstart_traffic();
    dstart_stop = 0;
    fork
      while (!dstart_stop) begin
        if (env.pending() < 12) begin
          scd_tb_txn t;
          bit [39:0] a;
          a = rank_line(0, env.rnd(0, 255));
          if (env.coin(67)) begin
            t = env.make_read(env.rnd(0, 3), 5, a, 1);
            env.push(t);
          end else begin
            t = env.make_write(env.rnd(0, 3), 6, a, 1);
            if (lines_free(t)) env.push(t);
          end
        end
        wait_clocks(env.rnd(1, 24));
      end
    join_none
  endtask

  task automatic dstart_traffic_end();
    dstart_stop = 1;
    drain();
    settle(300);
  endtask

  task automatic dstart_end_checks();
    scd_tb_eye eye;
    bit [31:0] v;
    eye = scd_tb_eye::get();
    u_apb.read(`SCD_REG_INT_STATUS, v);
    env.note($sformatf("INT_STATUS 0x%08h, %0d requests, %0d of %0d data samples outside the eye", v,
                       env.completed, eye.data_misses, eye.data_samples));
    if (v[`SCD_INT_RD_TIMING]) env.error("a read fault was raised");
    if (v[`SCD_INT_ECC_UE] || v[`SCD_INT_ECC_CE]) env.error("reads were corrected or failed by ECC");
    if (v[`SCD_INT_TRAIN_FAIL]) env.error("training failed a lane");
    if (eye.data_misses != 0)
      env.error($sformatf("%0d of %0d read samples fell outside the eye", eye.data_misses, eye.data_samples));
  endtask

  // First MR3 write to rank 0 at or after device CK from_ck, -1 when none
  function automatic int dstart_next_mr3(longint from_ck);
    foreach (dram.log[i])
      if (dram.log[i].t >= from_ck && dram.log[i].rank == 0 && dram.log[i].cmd == DEV_MRS &&
          {dram.log[i].bg[0], dram.log[i].ba[1:0]} == 3)
        return i;
    return -1;
  endfunction

  // ==========================================================================
  // Test: TRAIN_START in the clock of a PROBE step
  // ==========================================================================
  // Drift walks PROBE on rank 0 under traffic with SETTLE and SAMPLES at
  // their reset values, so its steps follow each other at a fixed period.
  // Three equally spaced steps give the period, and TRAIN_START is placed
  // from three clocks before to two clocks after the load of the next step.
  // Drift may still load that step, and it must then write PROBE back to 0,
  // leave MPR mode and release the rank before DESKEW takes the port.
  task automatic dstart_wait_walk(input int limit, output dstart_offer_t last, output longint period);
    int n;
    n = 0;
    forever begin
      int k;
      @(posedge clk);
      n++;
      if (n > limit) begin
        env.error($sformatf("no three equally spaced PROBE steps of rank 0 within %0d clocks", limit));
        return;
      end
      k = dstart_steps.size() - 1;
      if (k < 2 || env.cycle - dstart_steps[k].t > 1) continue;
      if (dstart_steps[k-2].value == 0 || dstart_steps[k-1].value != dstart_steps[k-2].value + 1 ||
          dstart_steps[k].value != dstart_steps[k-1].value + 1)
        continue;
      if (dstart_steps[k].t - dstart_steps[k-1].t != dstart_steps[k-1].t - dstart_steps[k-2].t) continue;
      if (dstart_steps[k].value < -8 || dstart_steps[k].value > 6) continue;
      last   = dstart_steps[k];
      period = dstart_steps[k].t - dstart_steps[k-1].t;
      return;
    end
  endtask

  // Drift's tap writes from the last step before TRAIN_START up to the
  // first RDQ write of DESKEW. Returns the load clock of the next step, or
  // NEVER when drift did not load it.
  function automatic longint dstart_check_stop(dstart_offer_t last, longint t_start, int round);
    longint t_load, zero_hs, rdq_t;
    int after_start, mr3;
    t_load      = NEVER;
    zero_hs     = NEVER;
    rdq_t       = NEVER;
    after_start = 0;
    foreach (dstart_offers[i]) begin
      dstart_offer_t o;
      o = dstart_offers[i];
      if (o.t <= last.t) continue;
      if (o.kind == KIND_RDQ) begin
        rdq_t = o.t;
        break;
      end
      if (o.kind == KIND_RDOFS && o.value != 0)
        env.error($sformatf("round %0d: RDOFS %0d written on lane %0d at clock %0d while training waits", round,
                            o.value, o.lane, o.t));
      if (o.kind != KIND_PROBE) continue;
      if (o.value == 0) begin
        if (zero_hs == NEVER) zero_hs = o.hs;
        continue;
      end
      if (zero_hs != NEVER)
        env.error($sformatf("round %0d: PROBE %0d written at clock %0d after drift wrote PROBE back to 0", round,
                            o.value, o.t));
      if (o.value != last.value + 1)
        env.error($sformatf("round %0d: PROBE %0d written at clock %0d, the walk was at %0d", round, o.value, o.t,
                            last.value));
      if (t_load == NEVER) t_load = o.t - 1;
      if (o.t - 1 >= t_start) after_start++;
    end
    if (after_start > 1)
      env.error($sformatf("round %0d: drift wrote %0d PROBE values from the TRAIN_START write at clock %0d on",
                          round, after_start, t_start));
    if (rdq_t == NEVER) begin
      env.error($sformatf("round %0d: no RDQ write of DESKEW after TRAIN_START", round));
      return t_load;
    end
    if (zero_hs == NEVER) begin
      env.error($sformatf("round %0d: PROBE not written back to 0 before the first RDQ write at clock %0d", round,
                          rdq_t));
      return t_load;
    end

    // The first MR3 after PROBE is back at 0 is drift's MPR exit, ahead of
    // the MPR entry of DESKEW
    mr3 = dstart_next_mr3(4 * zero_hs);
    if (mr3 < 0 || dram.log[mr3].addr[MR3_MPR])
      env.error($sformatf("round %0d: the first MR3 after PROBE went back to 0 at clock %0d is %s", round, zero_hs,
                          mr3 < 0 ? "missing" : "an MPR entry, not drift's exit"));
    else if (dram.log[mr3].t >= 4 * rdq_t)
      env.error($sformatf("round %0d: drift's MPR exit at CK %0d after DESKEW's first RDQ write at clock %0d", round,
                          dram.log[mr3].t, rdq_t));
    return t_load;
  endfunction

  task automatic test_drift_train_start_step();
    scd_tb_eye eye;
    bit [39:0] lines[$];
    int rels[6] = '{-2, -1, 0, 1, 2, 3};
    int latency, same_clock;
    bit [31:0] v;
    eye = scd_tb_eye::get();
    env.watchdog    = 300000;
    env.stall_limit = 60000;
    bring_up_drift(4, 1);
    dram.log_en = 1;
    u_apb.write(TRN_CTRL, (32'h1 << (2 + STEP_DESKEW)) | 32'h1);
    for (int k = 0; k < 32; k++) lines.push_back(rank_line(0, k));
    write_lines(lines);
    eye.data_samples = 0;
    eye.data_misses  = 0;
    dstart_log_en    = 1;
    dstart_apb_latency(latency);
    dstart_traffic();

    same_clock = 0;
    foreach (rels[round]) begin
      dstart_offer_t last;
      longint period, t_due, t_start, t_load;
      dstart_wait_walk(60000, last, period);
      t_due = last.t + period - 1;
      dstart_train_start_at(t_due - rels[round], latency, t_start);
      env.note($sformatf("round %0d: TRAIN_START taken at clock %0d, PROBE %0d due to load at clock %0d", round,
                         t_start, last.value + 1, t_due));
      dstart_train_done();
      t_load = dstart_check_stop(last, t_start, round);
      if (t_load == t_start || t_load == t_start + 1) same_clock++;
      if (t_load == NEVER)
        env.note($sformatf("round %0d: TRAIN_START taken at clock %0d, PROBE %0d due at clock %0d not loaded", round,
                           t_start, last.value + 1, t_due));
      else
        env.note($sformatf("round %0d: TRAIN_START taken at clock %0d, PROBE %0d loaded at clock %0d (%0d after it)",
                           round, t_start, last.value + 1, t_load, t_load - t_start));
      for (int l = 0; l < LANES; l++)
        for (int b = 0; b < 8; b++)
          if (eye.rdq[0][l][b] != eye.rd_centre[0][l][b])
            env.error($sformatf("round %0d: lane %0d bit %0d RDQ tap %0d after DESKEW, planted %0d", round, l, b,
                                eye.rdq[0][l][b], eye.rd_centre[0][l][b]));
      expect_reg(fail_addr(0, STEP_DESKEW), 32'hFFFF_FFFF, 32'h0, $sformatf("round %0d: TRN_FAIL of DESKEW", round));
    end
    if (same_clock == 0)
      env.error("no round had drift load a PROBE step in the clock of the TRAIN_START write or the clock after it");

    dstart_traffic_end();
    rank_traffic(0, 200, 67);
    drain();
    settle(300);
    dstart_end_checks();
  endtask

  // ==========================================================================
  // Test: an RDOFS write that completes after TRAIN_START
  // ==========================================================================
  // Every lane's read centre is planted 2 taps below RDQ, and GATE training
  // leaves RDQ alone, so drift keeps moving RDOFS from 0 to -1 and then to
  // -2, and training clears it to 0 again. The PHY holds the tap port not
  // ready around the -2 update, and TRAIN_START is placed from two clocks
  // before to five clocks after its load, so the offered write completes
  // after training has started. No update may be loaded later than the
  // clock after the TRAIN_START write, and the first update after training
  // must move each lane by one tap from the PHY's value.
  function automatic void dstart_check_rdofs();
    scd_tb_eye eye;
    int phy[LANES];
    eye = scd_tb_eye::get();
    foreach (phy[l]) phy[l] = 0;
    foreach (eye.tap_log[i]) begin
      tap_rec_t t;
      bit clear;
      t = eye.tap_log[i];
      if (t.kind != KIND_RDOFS || t.rank != 0) continue;
      clear = 0;
      foreach (dstart_train_from[w])
        if (t.value == 0 && t.hs >= dstart_train_from[w] && (w >= dstart_train_to.size() || t.hs <= dstart_train_to[w]))
          clear = 1;
      for (int l = 0; l < LANES; l++)
        if (t.lane == l || t.lane == ALL) begin
          if (!clear && iabs(t.value - phy[l]) > 1)
            env.error($sformatf("RDOFS of lane %0d written %0d at clock %0d, the PHY held %0d", l, t.value, t.hs,
                                phy[l]));
          phy[l] = t.value;
        end
    end
  endfunction

  task automatic dstart_wait_rdofs(input int value, input int limit);
    scd_tb_eye eye;
    int n;
    bit done;
    eye = scd_tb_eye::get();
    n = 0;
    do begin
      @(posedge clk);
      n++;
      done = 1;
      for (int l = 0; l < LANES; l++) if (eye.rdofs[0][l] != value) done = 0;
      if (n > limit) begin
        string lanes;
        lanes = "";
        for (int l = 0; l < LANES; l++) lanes = {lanes, $sformatf(" %0d", eye.rdofs[0][l])};
        dstart_check_rdofs();
        env.error($sformatf("RDOFS of rank 0 not at %0d on every lane within %0d clocks, lanes at%s", value, limit,
                            lanes));
      end
    end while (!done);
  endtask

  // First RDOFS update after clock from, applied by the PHY
  task automatic dstart_wait_update(input longint from, input int limit);
    int n;
    n = 0;
    while (!(dstart_first_rdofs(from) >= 0 && dstart_offers[dstart_first_rdofs(from)].hs != NEVER)) begin
      @(posedge clk);
      if (++n > limit) env.error($sformatf("no RDOFS update within %0d clocks after training", limit));
    end
    wait_clocks(32);
  endtask

  // RDOFS updates started by drift after TRAIN_START, other than in the
  // clock after the TRAIN_START write
  function automatic void dstart_check_late_rdofs(longint t_start, longint t_done, int round);
    foreach (dstart_offers[i]) begin
      dstart_offer_t o;
      o = dstart_offers[i];
      if (o.kind == KIND_RDOFS && o.value != 0 && o.t - 1 > t_start + 1 && o.t <= t_done)
        env.error($sformatf("round %0d: RDOFS %0d of lane %0d loaded at clock %0d, after TRAIN_START at clock %0d",
                            round, o.value, o.lane, o.t - 1, t_start));
    end
  endfunction

  // Offer clock of the first RDOFS write after clock from, or NEVER
  function automatic int dstart_first_rdofs(longint from);
    foreach (dstart_offers[i])
      if (dstart_offers[i].t > from && dstart_offers[i].kind == KIND_RDOFS) return i;
    return -1;
  endfunction

  task automatic test_drift_race_train_start();
    scd_tb_eye eye;
    bit [39:0] lines[$];
    int rels[6] = '{1, 3, 5, 0, -1, -2};
    int latency, raced, first;
    longint lag;
    eye = scd_tb_eye::get();
    env.watchdog    = 300000;
    env.stall_limit = 60000;
    bring_up_drift(4, 1);
    u_apb.write(TRN_CTRL, (32'h1 << (2 + STEP_GATE)) | 32'h1);
    for (int k = 0; k < 32; k++) lines.push_back(rank_line(0, k));
    write_lines(lines);
    eye.data_samples = 0;
    eye.data_misses  = 0;
    eye.tap_log.delete();
    eye.tap_log_en = 1;
    for (int l = 0; l < LANES; l++) eye.drift[0][l] = -2;
    dstart_log_en = 1;
    dstart_apb_latency(latency);
    dstart_traffic();

    // clocks from the step that writes PROBE back to 0 to the RDOFS update
    dstart_wait_rdofs(-1, 30000);
    first = dstart_first_rdofs(NEVER);
    lag   = NEVER;
    for (int i = dstart_steps.size() - 1; i >= 0; i--)
      if (dstart_steps[i].value == 0 && dstart_steps[i].t < dstart_offers[first].t) begin
        lag = dstart_offers[first].t - dstart_steps[i].t;
        break;
      end
    env.note($sformatf("RDOFS update offered %0d clocks after the PROBE clear", lag));
    if (lag == NEVER || lag < 20)
      env.error($sformatf("RDOFS update %0d clocks after the PROBE clear, the settle and MPR exit waits take 20", lag));

    raced = 0;
    foreach (rels[round]) begin
      longint t_zero, t_due, t_start;
      int n, k;
      // the next walk that ends at +RANGE gives the -2 update
      k = dstart_steps.size();
      n = 0;
      while (!(dstart_steps.size() > k && dstart_steps[dstart_steps.size()-1].value == 0 &&
               dstart_steps.size() >= 2 && dstart_steps[dstart_steps.size()-2].value == 12)) begin
        @(posedge clk);
        if (++n > 30000) env.error("no drift measurement of rank 0 ended within 30,000 clocks");
      end
      t_zero = dstart_steps[dstart_steps.size()-1].t;
      t_due  = t_zero + lag - 1;
      while (env.cycle < t_due - 8) @(posedge clk);
      u_phy.u_train.ready_pct = 0;
      dstart_train_start_at(t_due + rels[round], latency, t_start);
      env.note($sformatf("round %0d: TRAIN_START taken at clock %0d, RDOFS update due to load at clock %0d", round,
                         t_start, t_due));
      while (env.cycle < t_start + 3 || env.cycle < t_due + 3) @(posedge clk);
      u_phy.u_train.ready_pct = 100;
      dstart_train_done();

      first = dstart_first_rdofs(t_zero);
      if (first >= 0 && dstart_offers[first].t - 1 < t_start && dstart_offers[first].hs > t_start) begin
        raced++;
        env.note($sformatf("round %0d: RDOFS %0d offered at clock %0d, TRAIN_START taken at clock %0d, handshake at clock %0d",
                           round, dstart_offers[first].value, dstart_offers[first].t, t_start, dstart_offers[first].hs));
      end else begin
        env.note($sformatf("round %0d: no RDOFS write in flight at TRAIN_START, the first after it %s", round,
                           first < 0 ? "missing" : $sformatf("RDOFS %0d offered at clock %0d", dstart_offers[first].value,
                                                             dstart_offers[first].t)));
      end

      dstart_check_late_rdofs(t_start, env.cycle, round);

      // the first update after training moves RDOFS from 0 to -1
      dstart_wait_update(env.cycle, 30000);
      dstart_check_rdofs();
      dstart_wait_rdofs(-1, 30000);
    end
    if (raced == 0) env.error("no RDOFS write was offered before TRAIN_START and completed after it");

    dstart_traffic_end();
    dstart_check_rdofs();
    rank_traffic(0, 200, 67);
    drain();
    settle(300);
    dstart_end_checks();
  endtask

  `SCD_TB_TEST(drift_train_start_step, test_drift_train_start_step())
  `SCD_TB_TEST(drift_race_train_start, test_drift_race_train_start())
