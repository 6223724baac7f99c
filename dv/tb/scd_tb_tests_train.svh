// ============================================================================
// scd_tb_tests_train.svh : top-level tests of the training, drift and registers
// ============================================================================

  // ==========================================================================
  // Register map of the training, drift, ECC log and scrubber windows
  // ==========================================================================
  localparam bit [11:0] TRN_CTRL      = 12'h400;
  localparam bit [11:0] TRN_CFG0      = 12'h404;
  localparam bit [11:0] TRN_CFG1      = 12'h408;
  localparam bit [11:0] TRN_CFG2      = 12'h40C;
  localparam bit [11:0] TRN_STATUS    = 12'h420;
  localparam bit [11:0] TRN_FAIL      = 12'h440;
  localparam bit [11:0] TRN_LANE      = 12'h500;
  localparam bit [11:0] TRN_RDQ       = 12'h600;
  localparam bit [11:0] DRIFT_CFG     = 12'h700;
  localparam bit [11:0] DRIFT_STATUS  = 12'h708;
  localparam bit [11:0] DRIFT_LANE    = 12'h740;
  localparam bit [11:0] ERR_REPLAYS   = 12'h21C;
  localparam bit [11:0] ECC_LOG_BASE  = 12'h300;
  localparam bit [11:0] ECC_CLEAR     = 12'h360;
  localparam bit [11:0] SCRUB_CTRL    = 12'h380;
  localparam bit [11:0] SCRUB_INTERVAL = 12'h384;
  localparam bit [11:0] SCRUB_LINE    = 12'h388;
  localparam bit [11:0] SCRUB_STATUS  = 12'h38C;
  localparam bit [11:0] ACTIVE_OFFSET = 12'h800;

  localparam int STEP_WLVL   = 0;
  localparam int STEP_GATE   = 1;
  localparam int STEP_DESKEW = 2;
  localparam int STEP_VREF   = 3;

  localparam int FAIL_NONE    = 1;
  localparam int FAIL_RAGGED  = 2;
  localparam int FAIL_ISLANDS = 3;
  localparam int FAIL_EDGE    = 4;
  localparam int FAIL_NARROW  = 5;

  // Row used by the training writes, away from every traffic region
  localparam int TRAIN_ROW   = 18'h0FFF0;

  // ==========================================================================
  // DFI command monitor
  // ==========================================================================
  // REF and ZQCL are decoded at the DFI per rank with their CK, so that the
  // targets count refresh where the controller issues it.
  longint dfi_ref_ck[2][$];
  longint dfi_zqcl_ck[2];
  longint dfi_last_cmd;
  longint dfi_cmd_clocks[$];
  longint dfi_data_clocks[$];

  initial begin
    dfi_zqcl_ck  = '{NEVER, NEVER};
    dfi_last_cmd = NEVER;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dfi_ref_ck[0].delete();
      dfi_ref_ck[1].delete();
      dfi_zqcl_ck = '{NEVER, NEVER};
    end else begin
      if (dfi_wrdata_en != '0 || dfi_rddata_valid != '0 || dfi_rddata_en != '0) begin
        dfi_data_clocks.push_back(env.cycle);
        if (dfi_data_clocks.size() > 64) void'(dfi_data_clocks.pop_front());
      end
      for (int p = 0; p < PH; p++)
        for (int r = 0; r < RANKS && r < 2; r++)
          if (!dfi_cs_n[p*RANKS + r] && dfi_reset_n[p]) begin
            bit [2:0] code;
            code = {dfi_ras_n[p], dfi_cas_n[p], dfi_we_n[p]};
            dfi_last_cmd = env.cycle;
            dfi_cmd_clocks.push_back(env.cycle);
            if (dfi_cmd_clocks.size() > 64) void'(dfi_cmd_clocks.pop_front());
            if (dfi_act_n[p] && code == 3'b001 && dfi_cke[p*RANKS + r])
              dfi_ref_ck[r].push_back(4 * env.cycle + p);
            if (dfi_act_n[p] && code == 3'b110 && dfi_address[p*`SCD_DRAM_ADDR_W + 10] &&
                dfi_zqcl_ck[r] == NEVER)
              dfi_zqcl_ck[r] = 4 * env.cycle + p;
          end
    end
  end

  function automatic int dfi_ref_count(int rank, longint from_ck, longint to_ck);
    int n;
    n = 0;
    foreach (dfi_ref_ck[rank][i])
      if (dfi_ref_ck[rank][i] >= from_ck && dfi_ref_ck[rank][i] < to_ck) n++;
    return n;
  endfunction

  // REFs fall due every tREFI from the rank's power-up ZQCL.
  function automatic int ref_due_count(int rank, longint from_ck, longint to_ck);
    int n;
    longint refi;
    refi = env.cfg.trefi;
    if (env.cfg.fgr == 1) refi = refi / 2;
    if (env.cfg.fgr == 2) refi = refi / 4;
    if (dfi_zqcl_ck[rank] == NEVER) env.error($sformatf("rank %0d never saw its power-up ZQCL at the DFI", rank));
    n = 0;
    for (longint t = dfi_zqcl_ck[rank] + refi; t < to_ck; t += refi)
      if (t >= from_ck) n++;
    return n;
  endfunction

  // ==========================================================================
  // Common steps
  // ==========================================================================
  task automatic reg_read(input bit [11:0] addr, output bit [31:0] v);
    u_apb.read(addr, v);
  endtask

  task automatic expect_reg(input bit [11:0] addr, input bit [31:0] mask, input bit [31:0] value, input string what);
    bit [31:0] v;
    u_apb.read(addr, v);
    if ((v & mask) != (value & mask))
      env.error($sformatf("%s: register 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h", what, addr, v, value, mask));
  endtask

  // Program the block, enable training before INIT_START, and wait until
  // boot training has finished.
  task automatic bring_up_trained(input int rank_en, input int step_en, input bit [31:0] cfg0);
    env.cfg.update_derived();
    apply_reset(16);
    fw_program();
    u_apb.write(TRN_CFG0, cfg0);
    u_apb.write(TRN_CFG2, TRAIN_ROW);
    u_apb.write(TRN_CTRL, (step_en << 2) | rank_en);
    fw_init();
    wait_train_done(800000);
  endtask

  task automatic wait_train_done(input int limit);
    bit [31:0] v;
    longint start;
    start = env.cycle;
    do begin
      wait_clocks(64);
      u_apb.read(`SCD_REG_STATUS, v);
      if (env.cycle - start > limit) env.error($sformatf("STATUS.TRAIN_DONE not set %0d clocks after initialization", limit));
    end while (!v[`SCD_STAT_TRAIN_DONE]);
    env.note($sformatf("training done after %0d clocks", env.cycle - start));
  endtask

  function automatic int iabs(int v);
    return (v < 0) ? -v : v;
  endfunction

  function automatic bit [31:0] fail_addr(int rank, int step);
    return TRN_FAIL + 12'h10 * rank + 4 * step;
  endfunction

  // ==========================================================================
  // Training accuracy runs
  // ==========================================================================
  // A run plants fresh eyes, trains every step of its ranks at boot with 10
  // percent of the training samples flipped and compares every delay with
  // its planted centre (the rising CK edge for write leveling). TRN_CFG0
  // keeps its reset value unless the run sets LAST (last >= 0) or the
  // command line gives +trn_samples=<n>. The eyes are planted for the LAST
  // that the controller sweeps. A seed other than 0 reseeds the generator
  // just before planting, so that a run of a sweep can be repeated alone.
  typedef struct packed {
    int taps;
    int taps_ok;
    int vrefs;
    int vrefs_ok;
  } train_score_t;

  // at least 98 percent of the delays within 2 taps, every device within one step
  function automatic bit train_score_met(train_score_t score);
    return 100 * score.taps_ok >= 98 * score.taps && score.vrefs_ok == score.vrefs;
  endfunction

  function automatic string trn_code_name(int code);
    case (code)
      FAIL_NONE:    return "NONE";
      FAIL_RAGGED:  return "RAGGED";
      FAIL_ISLANDS: return "ISLANDS";
      FAIL_EDGE:    return "EDGE";
      FAIL_NARROW:  return "NARROW";
      default:      return $sformatf("%0d", code);
    endcase
  endfunction

  task automatic train_accuracy_run(input string run, input int ranks, input int last, input int unsigned seed,
                                    output train_score_t score);
    scd_tb_eye eye;
    bit [31:0] cfg0, written;
    int samples;
    string steps[4];
    string names[4];
    string verdict;
    eye = scd_tb_eye::get();
    steps = '{"WLVL", "GATE", "DESKEW", "VREF"};
    names = '{"WLVL", "GATE", "WDQ", "VREF"};
    env.watchdog = env.cycle + 2500000;

    env.cfg.enable_build_features();
    env.cfg.two_ranks = ranks == 2;
    env.cfg.mirror    = ranks == 2;
    env.cfg.update_derived();
    eye.enable    = 1;
    eye.noise_pct = 10;
    eye.clear_taps();
    apply_reset(16);
    fw_program();

    // TRN_CFG0
    u_apb.read(TRN_CFG0, cfg0);
    written = cfg0;
    if (last >= 0) written[23:16] = 8'(last);
    if ($value$plusargs("trn_samples=%d", samples)) written[3:0] = 4'(samples);
    if (written != cfg0) u_apb.write(TRN_CFG0, written);
    u_apb.write(TRN_CFG2, TRAIN_ROW);

    // eyes
    if (seed != 0) void'($urandom(seed));
    eye.last_tap = written[23:16];
    eye.plant(env.cfg.mr[0][6][5:0]);
    eye.train_samples = 0;
    eye.noise_flips   = 0;

    // boot training
    u_apb.write(TRN_CTRL, (4'hF << 2) | (ranks == 2 ? 3 : 1));
    fw_init();
    wait_train_done(2000000);
    env.note($sformatf("%s: TRN_CFG0 0x%08h (SAMPLES %0d, RETRY %0d, MIN_WIDTH %0d, LAST %0d, TOGGLE %0d), ranks %0d, %0d training samples, %0d flipped",
                       run, written, written[3:0], written[7:4], written[15:8], written[23:16], written[27:24], ranks,
                       eye.train_samples, eye.noise_flips));

    // result codes of every step
    for (int r = 0; r < ranks; r++)
      for (int s = 0; s < 4; s++) begin
        bit [31:0] codes;
        u_apb.read(fail_addr(r, s), codes);
        for (int l = 0; l < LANES; l++)
          if (codes[3*l +: 3] != 0)
            $display("%s: rank %0d lane %0d %s ends with code %s", run, r, l, steps[s], trn_code_name(codes[3*l +: 3]));
      end

    // delays against the planted centres
    score = '{default: 0};
    for (int r = 0; r < ranks; r++)
      for (int l = 0; l < LANES; l++) begin
        int got[4], want[4];
        got[0]  = eye.wlvl[r][l];
        want[0] = eye.wl_edge[r][l];
        got[1]  = eye.gate[r][l];
        want[1] = eye.gate_centre[r][l];
        got[2]  = eye.wdq[r][l];
        want[2] = eye.wr_centre[r][l];
        got[3]  = dram.mr[r][l][6][5:0];
        want[3] = eye.vref_centre[r][l];
        for (int k = 0; k < 3; k++) begin
          score.taps++;
          if (iabs(got[k] - want[k]) <= 2) score.taps_ok++;
          else $display("MISS %s: rank %0d lane %0d %s tap %0d, planted %0d", run, r, l, names[k], got[k], want[k]);
        end
        score.vrefs++;
        if (iabs(got[3] - want[3]) <= 1) score.vrefs_ok++;
        else $display("MISS %s: rank %0d device %0d VREFDQ %0d, planted %0d", run, r, l, got[3], want[3]);
        for (int b = 0; b < 8; b++) begin
          score.taps++;
          if (iabs(eye.rdq[r][l][b] - eye.rd_centre[r][l][b]) <= 2) score.taps_ok++;
          else $display("MISS %s: rank %0d lane %0d bit %0d RDQ tap %0d, planted %0d", run, r, l, b,
                        eye.rdq[r][l][b], eye.rd_centre[r][l][b]);
        end
        if (eye.rdofs[r][l] != 0 || eye.probe[r][l] != 0)
          env.error($sformatf("%s: rank %0d lane %0d RDOFS %0d and PROBE %0d after training, both should be 0",
                              run, r, l, eye.rdofs[r][l], eye.probe[r][l]));
      end
    verdict = train_score_met(score) ? "" : ", below the target";
    $display("RUN %s: %0d of %0d delays within 2 taps (%0.2f percent), %0d of %0d devices within one VREFDQ step%s",
             run, score.taps_ok, score.taps, 100.0 * real'(score.taps_ok) / real'(score.taps), score.vrefs_ok,
             score.vrefs, verdict);
  endtask

  // ==========================================================================
  // Test: training accuracy under noise
  // ==========================================================================
  // Two runs at the reset settings of TRN_CFG0, the first on both ranks and
  // the second on rank 0, each judged on its own and followed by traffic
  // over the trained channel.
  task automatic test_train_accuracy();
    scd_tb_eye eye;
    eye = scd_tb_eye::get();
    for (int run = 0; run < 2; run++) begin
      train_score_t score;
      int ranks;
      ranks = 2 - run;
      train_accuracy_run($sformatf("run %0d", run), ranks, -1, 0, score);

      // traffic over the trained channel: every sample inside the eyes
      eye.data_samples = 0;
      eye.data_misses  = 0;
      // no request was open during training, so the progress watchdog starts here
      env.last_progress = env.cycle;
      run_random(60, 50, 3, ranks == 2, 0, 10);
      drain();
      settle(64);
      if (eye.data_misses != 0)
        env.error($sformatf("run %0d: %0d of %0d data samples fell outside the trained eyes", run,
                            eye.data_misses, eye.data_samples));

      print_target($sformatf("train_delay_within_2_taps_%0drank", ranks),
                   100.0 * real'(score.taps_ok) / real'(score.taps), "percent", ">=", 98.0,
                   $sformatf(" (%0d of %0d delays, 10 percent noise, test train_accuracy)", score.taps_ok, score.taps));
      print_target($sformatf("train_vrefdq_within_1_step_%0drank", ranks),
                   100.0 * real'(score.vrefs_ok) / real'(score.vrefs), "percent", ">=", 100.0,
                   $sformatf(" (%0d of %0d devices, test train_accuracy)", score.vrefs_ok, score.vrefs));
    end
  endtask

  // ==========================================================================
  // Test: training accuracy at fixed seeds
  // ==========================================================================
  // Two runs at LAST 47 with the other TRN_CFG0 fields at reset, one on
  // rank 0 and one on both ranks. At 7 samples a tap, DESKEW of rank 0 lane
  // 2 fails in every sweep of both runs, and VREF then fails on that lane.
  // A seed trains differently as the first boot of a simulation than after
  // an earlier run, so seed 7000 must stay the first run.
  task automatic test_train_accuracy_seeds();
    int unsigned seeds[2] = '{7000, 4009};
    int ranks[2] = '{1, 2};
    string below;
    below = "";
    for (int k = 0; k < 2; k++) begin
      train_score_t score;
      train_accuracy_run($sformatf("seed %0d", seeds[k]), ranks[k], 47, seeds[k], score);
      if (!train_score_met(score)) below = {below, $sformatf(" %0d", seeds[k])};
    end
    if (below != "") env.error($sformatf("runs below the accuracy target, seeds%s", below));
  endtask

  // ==========================================================================
  // Test: training accuracy sweep
  // ==========================================================================
  // +train_runs=<n> runs (4) on +train_ranks=<r> ranks (2), run k reseeded
  // with 1000 * seed + k. +trn_last=<n> sets LAST. The figure is the count
  // of runs below the target.
  task automatic test_train_accuracy_sweep();
    int runs, ranks, last, below;
    string seeds;
    if (!$value$plusargs("train_runs=%d", runs)) runs = 4;
    if (!$value$plusargs("train_ranks=%d", ranks)) ranks = 2;
    if (!$value$plusargs("trn_last=%d", last)) last = -1;
    below = 0;
    seeds = "";
    for (int k = 0; k < runs; k++) begin
      train_score_t score;
      int unsigned seed;
      seed = 1000 * env.seed + k;
      train_accuracy_run($sformatf("run %0d seed %0d", k, seed), ranks, last, seed, score);
      if (!train_score_met(score)) begin
        below++;
        seeds = {seeds, $sformatf(" %0d", seed)};
      end
    end
    if (below != 0) begin
      env.target_misses = {env.target_misses, " train_accuracy_sweep"};
      seeds = {" MISS at seeds", seeds};
    end
    $display("TARGET train_accuracy_sweep %0d of %0d runs below the target (target 0) seeds %0d to %0d, ranks %0d%s",
             below, runs, 1000 * env.seed, 1000 * env.seed + runs - 1, ranks, seeds);
  endtask

  // ==========================================================================
  // Test: failing deskew windows
  // ==========================================================================
  // Rank 0 gets one bit with two islands, one with a toggling edge, one whose
  // window holds tap 0 and one lane with no eye at all. The step must be
  // swept 1 + RETRY times, report each code, restore the failing taps and
  // raise TRAIN_FAIL once.
  task automatic test_train_fail_windows();
    scd_tb_eye eye;
    bit [31:0] v, expect_fail;
    int sweeps;
    eye = scd_tb_eye::get();
    env.watchdog = 1500000;
    env.cfg.enable_build_features();
    eye.enable    = 1;
    eye.noise_pct = 0;
    eye.clear_taps();
    eye.plant(env.cfg.mr[0][6][5:0]);

    // islands on lane 2 bit 3, a gap wider than TOGGLE
    eye.rd_half[0][2][3]   = 5;
    eye.rd_centre[0][2][3] = 12;
    eye.islands[0][2][3]    = 1;
    eye.island_gap[0][2][3] = 10;
    for (int b = 0; b < 8; b++)
      if (b != 3) begin
        eye.rd_half[0][2][b]   = 4;
        eye.rd_centre[0][2][b] = 20;
      end
    // ragged edge on lane 4 bit 0: a one-tap gap
    eye.rd_half[0][4][0]   = 5;
    eye.rd_centre[0][4][0] = 20;
    eye.islands[0][4][0]    = 1;
    eye.island_gap[0][4][0] = 2;
    for (int b = 1; b < 8; b++) begin
      eye.rd_half[0][4][b]   = 4;
      eye.rd_centre[0][4][b] = 30;
    end
    // lane 5 bit 1 passes at tap 0
    eye.rd_half[0][5][1]   = 6;
    eye.rd_centre[0][5][1] = 3;
    // lane 6 has no read eye
    eye.dead_read[0][6] = 1;

    eye.tap_log.delete();
    eye.tap_log_en = 1;
    bring_up_trained(1, 4'h7, 32'h023F0427);
    eye.tap_log_en = 0;

    // INT_ENABLE is cleared by the reset of the bring-up, so it is set here
    if (irq) env.error("irq high after training with every interrupt enable clear");
    u_apb.write(`SCD_REG_INT_ENABLE, 32'h1 << `SCD_INT_TRAIN_FAIL);
    wait_clocks(2);

    sweeps = 0;
    foreach (eye.tap_log[i])
      if (eye.tap_log[i].kind == KIND_RDQ && eye.tap_log[i].rank == 0 && eye.tap_log[i].lane == ALL &&
          eye.tap_log[i].bit_index == ALL && eye.tap_log[i].value == 0)
        sweeps++;
    if (sweeps != 3) env.error($sformatf("deskew swept %0d times, RETRY 2 allows 3 sweeps", sweeps));

    expect_fail = '0;
    expect_fail[3*2 +: 3] = FAIL_ISLANDS;
    expect_fail[3*4 +: 3] = FAIL_RAGGED;
    expect_fail[3*5 +: 3] = FAIL_EDGE;
    expect_fail[3*6 +: 3] = FAIL_NONE;
    u_apb.read(fail_addr(0, STEP_DESKEW), v);
    env.note($sformatf("deskew result codes of rank 0: 0x%08h", v));
    for (int l = 0; l < LANES; l++)
      if (v[3*l +: 3] != expect_fail[3*l +: 3])
        env.error($sformatf("TRN_FAIL lane %0d code %0d, expected %0d (register 0x%08h)", l, v[3*l +: 3],
                            expect_fail[3*l +: 3], v));
    expect_reg(fail_addr(0, STEP_WLVL), 32'h07FF_FFFF, 0, "write leveling passes on every lane");
    expect_reg(fail_addr(0, STEP_GATE), 32'h07FF_FFFF, 0, "gate training passes on every lane");

    // failing bits go back to their result before the step (0), passing bits keep their centres
    for (int l = 0; l < LANES; l++)
      for (int b = 0; b < 8; b++) begin
        bit bad;
        bad = (l == 2 && b == 3) || (l == 4 && b == 0) || (l == 5 && b == 1) || l == 6;
        if (bad && eye.rdq[0][l][b] != 0)
          env.error($sformatf("failing lane %0d bit %0d left at tap %0d, its result before the step was 0", l, b, eye.rdq[0][l][b]));
        if (!bad && iabs(eye.rdq[0][l][b] - eye.rd_centre[0][l][b]) > 0)
          env.error($sformatf("passing lane %0d bit %0d at tap %0d, planted centre %0d with no noise", l, b,
                              eye.rdq[0][l][b], eye.rd_centre[0][l][b]));
      end

    u_apb.read(`SCD_REG_INT_STATUS, v);
    if (!v[`SCD_INT_TRAIN_FAIL]) env.error($sformatf("INT_STATUS 0x%08h lacks TRAIN_FAIL", v));
    if (!irq) env.error("irq low with TRAIN_FAIL set and enabled");
    expect_reg(TRN_STATUS, 32'h4, 32'h4, "TRN_STATUS.FAIL of rank 0");
    u_apb.write(`SCD_REG_INT_STATUS, 32'h1 << `SCD_INT_TRAIN_FAIL);
    wait_clocks(2);
    u_apb.read(`SCD_REG_INT_STATUS, v);
    if (v[`SCD_INT_TRAIN_FAIL]) env.error("TRAIN_FAIL not cleared by writing 1");
    if (irq) env.error("irq still high after TRAIN_FAIL was cleared");
  endtask

  // ==========================================================================
  // Drift helpers
  // ==========================================================================
  // The planted centres are loaded through the result registers and APPLY,
  // and every device keeps the firmware VREFDQ value, which is planted as
  // its centre.
  task automatic load_planted_taps(input int ranks);
    scd_tb_eye eye;
    eye = scd_tb_eye::get();
    for (int r = 0; r < ranks; r++) begin
      for (int l = 0; l < LANES; l++) begin
        eye.vref_centre[r][l] = env.cfg.mr[r][6][5:0];
        u_apb.write(TRN_LANE + 12'h40 * r + 4 * l,
                    {2'b00, 6'(eye.vref_centre[r][l]), 8'(eye.wr_centre[r][l]), 8'(eye.gate_centre[r][l]),
                     8'(eye.wl_edge[r][l] + 1)});
      end
      for (int k = 0; k < 18; k++) begin
        bit [31:0] w;
        for (int j = 0; j < 4; j++) w[8*j +: 8] = eye.rd_centre[r][(4*k + j) / 8][(4*k + j) % 8];
        u_apb.write(TRN_RDQ + 12'h80 * r + 4 * k, w);
      end
      u_apb.write(TRN_CTRL, 32'h1 << (8 + r));
    end
    wait_clocks(400);
    for (int r = 0; r < ranks; r++)
      for (int l = 0; l < LANES; l++) begin
        if (eye.wlvl[r][l] != eye.wl_edge[r][l] + 1 || eye.gate[r][l] != eye.gate_centre[r][l] ||
            eye.wdq[r][l] != eye.wr_centre[r][l])
          env.error($sformatf("APPLY%0d: lane %0d taps WLVL %0d GATE %0d WDQ %0d, programmed %0d %0d %0d", r, l,
                              eye.wlvl[r][l], eye.gate[r][l], eye.wdq[r][l], eye.wl_edge[r][l] + 1,
                              eye.gate_centre[r][l], eye.wr_centre[r][l]));
        for (int b = 0; b < 8; b++)
          if (eye.rdq[r][l][b] != eye.rd_centre[r][l][b])
            env.error($sformatf("APPLY%0d: lane %0d bit %0d RDQ tap %0d, programmed %0d", r, l, b,
                                eye.rdq[r][l][b], eye.rd_centre[r][l][b]));
      end
  endtask

  task automatic bring_up_drift(input int interval, input int meas);
    scd_tb_eye eye;
    eye = scd_tb_eye::get();
    require_build(env.cfg.build_drift, "DRIFT_EN=1");
    env.cfg.enable_build_features();
    env.cfg.drift = 1;
    eye.enable    = 1;
    eye.noise_pct = 0;
    eye.clear_taps();
    eye.plant(env.cfg.mr[0][6][5:0]);
    bring_up();
    load_planted_taps(1);
    u_apb.write(DRIFT_CFG, {16'(interval), 4'h0, 4'd12, 4'h0, 3'(meas), 1'b1});
  endtask

  // Every RDOFS write moves its lane by at most one tap.
  function automatic void check_rdofs_steps(int from_index, ref int last[2][LANES], output int updates);
    scd_tb_eye eye;
    eye = scd_tb_eye::get();
    updates = 0;
    for (int i = from_index; i < eye.tap_log.size(); i++) begin
      tap_rec_t t;
      t = eye.tap_log[i];
      if (t.kind != KIND_RDOFS) continue;
      for (int l = 0; l < LANES; l++)
        if (t.lane == l || t.lane == ALL) begin
          if (iabs(t.value - last[t.rank][l]) > 1)
            env.error($sformatf("drift moved RDOFS of rank %0d lane %0d from %0d to %0d at clock %0d",
                                t.rank, l, last[t.rank][l], t.value, t.t));
          if (t.value != last[t.rank][l]) updates++;
          last[t.rank][l] = t.value;
        end
    end
  endfunction

  // ==========================================================================
  // Test: drift ramp under random traffic
  // ==========================================================================
  task automatic test_drift_ramp();
    scd_tb_eye eye;
    int last[2][LANES];
    int updates;
    bit [31:0] v;
    eye = scd_tb_eye::get();
    env.watchdog = 600000;
    bring_up_drift(100, 3);
    foreach (last[r, l]) last[r][l] = 0;
    eye.tap_log.delete();
    eye.tap_log_en   = 1;
    eye.drift_max    = 4;
    eye.drift_period = 12000;
    eye.drift_next   = env.cycle + eye.drift_period;
    eye.data_samples = 0;
    eye.data_misses  = 0;
    random_backpressure(60, 100);
    // 1,000 requests a port last about 15 drift steps, which takes every lane
    // through both turning points of the ramp (after 4 and 12 steps).
    run_random(1000, 60, 7, 0, 0, 10);
    drain();
    full_backpressure_off();
    settle(64);
    check_rdofs_steps(0, last, updates);
    for (int l = 0; l < LANES; l++)
      env.note($sformatf("lane %0d: drift %0d, RDOFS %0d", l, eye.drift[0][l], eye.rdofs[0][l]));
    u_apb.read(DRIFT_STATUS, v);
    env.note($sformatf("DRIFT_STATUS 0x%08h, %0d RDOFS moves, %0d of %0d data samples outside the eye, run of %0d clocks",
                       v, updates, eye.data_misses, eye.data_samples, env.cycle));
    if (updates == 0) env.error("drift never moved a read offset while the eyes drifted");
    if (eye.data_misses != 0)
      env.error($sformatf("%0d of %0d read samples fell outside the drifting eye", eye.data_misses, eye.data_samples));
    for (int l = 0; l < LANES; l++)
      if (iabs(eye.rdofs[0][l] - eye.drift[0][l]) > 2)
        env.error($sformatf("lane %0d: RDOFS %0d trails drift %0d by more than 2 taps", l, eye.rdofs[0][l], eye.drift[0][l]));
  endtask

  // ==========================================================================
  // Test: drift requested during self-refresh entry
  // ==========================================================================
  task automatic test_drift_self_refresh();
    scd_tb_eye eye;
    int last[2][LANES];
    int updates, log_from;
    longint mpr_before, sr_start;
    bit [31:0] v;
    eye = scd_tb_eye::get();
    env.watchdog = 400000;
    bring_up_drift(4, 1);
    foreach (last[r, l]) last[r][l] = 0;
    eye.tap_log.delete();
    eye.tap_log_en = 1;
    eye.drift_max  = 3;

    for (int round = 0; round < 3; round++) begin
      // wait for a measurement in progress, then request self-refresh
      do u_apb.read(DRIFT_STATUS, v); while (!v[0]);
      wait_clocks(env.rnd(0, 40));
      u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_SR_REQ);
      while (!dram.sr[0]) @(posedge clk);
      sr_start   = env.cycle;
      mpr_before = dram.n_mpr_rd[0];
      log_from   = eye.tap_log.size();
      eye.drift[0][round] += 2;
      wait_clocks(3 * env.cfg.trefi / 4);
      if (dram.n_mpr_rd[0] != mpr_before)
        env.error($sformatf("%0d MPR reads reached rank 0 in self-refresh", dram.n_mpr_rd[0] - mpr_before));
      for (int i = log_from; i < eye.tap_log.size(); i++)
        if (eye.tap_log[i].kind == KIND_RDOFS || eye.tap_log[i].kind == KIND_PROBE)
          env.error($sformatf("tap write of kind %0d at clock %0d while rank 0 was in self-refresh",
                              eye.tap_log[i].kind, eye.tap_log[i].t));
      u_apb.write(`SCD_REG_CTRL, 32'h0);
      while (dram.sr[0]) @(posedge clk);
      mpr_before = dram.n_mpr_rd[0];
      wait_clocks(20 * 64 + 4000);
      if (dram.n_mpr_rd[0] == mpr_before) env.error("drift did not measure again after self-refresh exit");
      // no request was open since the last drain, so the progress watchdog starts here
      env.last_progress = env.cycle;
      run_random(40, 50, 3, 0, 0, 10);
      drain();
    end
    check_rdofs_steps(0, last, updates);
    u_apb.read(DRIFT_STATUS, v);
    env.note($sformatf("DRIFT_STATUS 0x%08h, %0d RDOFS moves", v, updates));
    if (updates == 0) env.error("drift never followed the offsets planted during self-refresh");
  endtask

  // ==========================================================================
  // Test: parity replay of a drift MPR read with reads of the rank queued
  // ==========================================================================
  // The flip is armed once PROBE stands 10 taps or more from 0, beyond every
  // planted read window. The replay restores MR3, so the rank leaves MPR mode
  // with PROBE still at that offset, and the queued reads must wait until
  // drift has written it back to 0.
  task automatic wait_drift_probe(input int min_taps, input int limit);
    scd_tb_eye eye;
    int n;
    eye = scd_tb_eye::get();
    n = 0;
    while (!(dram.mpr_mode(0) && iabs(eye.probe[0][0]) >= min_taps)) begin
      @(posedge clk);
      n++;
      if (n > limit) begin
        env.error($sformatf("no drift measurement of rank 0 reached PROBE %0d within %0d clocks", min_taps, limit));
        break;
      end
    end
  endtask

  task automatic test_drift_par_restart();
    scd_tb_eye eye;
    bit [39:0] lines[$];
    scd_tb_txn rds[$];
    bit [31:0] v;
    int hits;
    eye = scd_tb_eye::get();
    require_build(env.cfg.build_capar && env.cfg.build_drift, "CAPAR_EN=1 and DRIFT_EN=1");
    env.watchdog = 300000;
    bring_up_drift(4, 1);
    u_apb.write(`SCD_REG_INT_ENABLE, 32'hFFFF_FFFF);
    for (int k = 0; k < 32; k++) lines.push_back(rank_line(0, k));
    write_lines(lines);
    eye.data_samples = 0;
    eye.data_misses  = 0;

    hits = 0;
    for (int round = 0; round < 4; round++) begin
      wait_drift_probe(10, 20000);
      dram.errm.arm(DEV_RD, 0, one_device(1 + 2 * round));
      rds.delete();
      push_reads(lines, rds);
      wait_armed_hit(4000, "MPR read of rank 0");
      if (dram.mpr_mode(0)) hits++;
      wait_int(`SCD_INT_PAR_REPLAY, 400, "parity error on a drift MPR read");
      u_apb.write(`SCD_REG_INT_STATUS, 32'h1 << `SCD_INT_PAR_REPLAY);
      drain();
      settle(300);
    end
    err_report();
    u_apb.read(ERR_REPLAYS, v);
    env.note($sformatf("%0d of 4 parity errors hit an MPR read, %0d replays, %0d of %0d data samples outside the eye",
                       hits, v[15:0], eye.data_misses, eye.data_samples));
    if (hits == 0) env.error("no parity error hit an MPR read of the drift measurement");
    if (eye.data_misses != 0)
      env.error($sformatf("%0d of %0d read samples fell outside the eye", eye.data_misses, eye.data_samples));
  endtask

  // ==========================================================================
  // Test: parity error on the MPR exit of drift with reads of the rank queued
  // ==========================================================================
  // The failed exit puts an MRS that changed MPR mode into the parity window,
  // so the recovery restores MR3 ahead of its first PREA, and that MRS needs
  // every bank of the rank closed. The reads queued during the measurement
  // must not open a row of the rank before the freeze.
  task automatic test_drift_exit_parity();
    scd_tb_eye eye;
    bit [39:0] lines[$];
    scd_tb_txn rds[$];
    bit [31:0] v;
    eye = scd_tb_eye::get();
    require_build(env.cfg.build_capar && env.cfg.build_drift, "CAPAR_EN=1 and DRIFT_EN=1");
    env.watchdog = 300000;
    bring_up_drift(4, 1);
    u_apb.write(`SCD_REG_INT_ENABLE, 32'hFFFF_FFFF);
    for (int k = 0; k < 32; k++) lines.push_back(rank_line(0, k));
    write_lines(lines);
    eye.data_samples = 0;
    eye.data_misses  = 0;

    for (int round = 0; round < 4; round++) begin
      wait_drift_probe(0, 20000);
      dram.errm.arm(DEV_MRS, 0, one_device(1 + 2 * round), 0, 3);
      rds.delete();
      push_reads(lines, rds);
      wait_armed_hit(20000, "MPR exit of rank 0");
      wait_int(`SCD_INT_PAR_REPLAY, 2000, "parity error on the drift MPR exit");
      u_apb.write(`SCD_REG_INT_STATUS, 32'h1 << `SCD_INT_PAR_REPLAY);
      drain();
      settle(300);
      for (int d = 1; d < 9; d++)
        if (dram.mr[0][d][3] != dram.mr[0][0][3])
          env.error($sformatf("rank 0 device %0d MR3 0x%05h after the recovery, device 0 0x%05h", d,
                              dram.mr[0][d][3], dram.mr[0][0][3]));
    end
    err_report();
    u_apb.read(ERR_REPLAYS, v);
    env.note($sformatf("%0d replays, %0d of %0d data samples outside the eye", v[15:0], eye.data_misses,
                       eye.data_samples));
    if (v[15:0] < 4) env.error($sformatf("REPLAY_COUNT 0x%08h shows fewer than the 4 planted parity errors", v));
    if (eye.data_misses != 0)
      env.error($sformatf("%0d of %0d read samples fell outside the eye", eye.data_misses, eye.data_samples));
  endtask

  // ==========================================================================
  // Test: training started during a drift measurement with reads queued
  // ==========================================================================
  // Training is started while PROBE stands at least 10 taps from 0, beyond
  // every planted read window, first at the low end of the sweep and then at
  // the high end. The reads queued on the rank must issue only after PROBE is
  // back at 0, before training takes the rank for its DESKEW step.
  task automatic wait_probe_at(input int taps, input int limit);
    scd_tb_eye eye;
    int n;
    eye = scd_tb_eye::get();
    n = 0;
    while (!(dram.mpr_mode(0) && eye.probe[0][0] == taps)) begin
      @(posedge clk);
      n++;
      if (n > limit) begin
        env.error($sformatf("no drift measurement of rank 0 reached PROBE %0d within %0d clocks", taps, limit));
        break;
      end
    end
  endtask

  task automatic test_drift_train_stop();
    scd_tb_eye eye;
    bit [39:0] lines[$];
    scd_tb_txn rds[$];
    bit [31:0] v, status;
    int stop_at, queued_done;
    int start_taps[2];
    longint t_start, t_trained;
    eye = scd_tb_eye::get();
    env.watchdog    = 400000;
    env.stall_limit = 60000;
    bring_up_drift(4, 1);
    u_apb.write(`SCD_REG_INT_ENABLE, 32'hFFFF_FFFF);
    u_apb.write(TRN_CTRL, (32'h4 << 2) | 32'h1);
    for (int k = 0; k < 32; k++) lines.push_back(rank_line(0, k));
    write_lines(lines);
    eye.data_samples = 0;
    eye.data_misses  = 0;
    start_taps = '{-12, 10};

    for (int round = 0; round < 2; round++) begin
      wait_probe_at(start_taps[round], 40000);
      rds.delete();
      push_reads(lines, rds);
      wait_clocks(8);
      stop_at = eye.probe[0][0];
      t_start = env.cycle;
      u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_TRAIN_START);
      wait_train_done(200000);
      t_trained = env.cycle;
      drain();
      queued_done = 0;
      foreach (rds[i])
        if (rds[i].t_done >= t_start && rds[i].t_done < t_trained - 100) queued_done++;
      env.note($sformatf("round %0d: training started at clock %0d with PROBE at %0d, %0d of %0d reads completed before it ended",
                         round, t_start, stop_at, queued_done, rds.size()));
      if (iabs(stop_at) < 10)
        env.error($sformatf("PROBE stood at %0d when training started, inside the planted read windows", stop_at));
      if (queued_done == 0) env.error("no read of the rank was queued when training started");
      for (int l = 0; l < LANES; l++)
        for (int b = 0; b < 8; b++)
          if (iabs(eye.rdq[0][l][b] - eye.rd_centre[0][l][b]) > 2)
            env.error($sformatf("lane %0d bit %0d RDQ tap %0d, planted %0d", l, b, eye.rdq[0][l][b],
                                eye.rd_centre[0][l][b]));

      // traffic on the retrained rank
      env.last_progress = env.cycle;
      rank_traffic(0, 200, 67);
      drain();
      settle(300);
    end

    u_apb.read(`SCD_REG_INT_STATUS, v);
    u_apb.read(DRIFT_STATUS, status);
    env.note($sformatf("INT_STATUS 0x%08h, DRIFT_STATUS 0x%08h, %0d of %0d data samples outside the eye", v,
                       status, eye.data_misses, eye.data_samples));
    if (v[`SCD_INT_RD_TIMING]) env.error("a read fault was raised on the reads of the rank");
    if (v[`SCD_INT_ECC_UE] || v[`SCD_INT_ECC_CE]) env.error("reads of the rank were corrected or failed by ECC");
    if (v[`SCD_INT_TRAIN_FAIL]) env.error("training failed a lane");
    if (eye.data_misses != 0)
      env.error($sformatf("%0d of %0d read samples fell outside the eye", eye.data_misses, eye.data_samples));
  endtask

  // ==========================================================================
  // Test: a dropped read word during the GATE or DESKEW step
  // ==========================================================================
  // One word is dropped once the sweeps have placed after_mpr MPR reads: 200
  // falls in the GATE sweep and 700 in the DESKEW sweep. The read recovery
  // restarts the step while the rank is in MPR mode, which takes no PREA, so
  // the step must leave the mode first. Every trained delay must still match
  // its planted centre.
  task automatic test_train_rd_fault(input int after_mpr);
    scd_tb_eye eye;
    bit [31:0] v;
    eye = scd_tb_eye::get();
    env.watchdog = 1500000;
    env.cfg.enable_build_features();
    eye.enable    = 1;
    eye.noise_pct = 0;
    eye.clear_taps();
    eye.plant(env.cfg.mr[0][6][5:0]);
    fork
      begin
        while (dram.n_mpr_rd[0] < after_mpr) @(posedge clk);
        u_phy.fault_done = 0;
        u_phy.fault_word = u_phy.rd_words_out + 1;
        u_phy.fault_kind = FAULT_DROP;
      end
    join_none
    bring_up_trained(1, 4'hF, 32'h023F0437);
    u_phy.fault_kind = FAULT_NONE;
    if (!u_phy.fault_done) env.error($sformatf("no read word was dropped after %0d MPR reads", after_mpr));
    u_apb.read(`SCD_REG_INT_STATUS, v);
    if (!v[`SCD_INT_RD_TIMING]) env.error($sformatf("INT_STATUS 0x%08h shows no read fault", v));
    u_apb.read(fail_addr(0, 1), v);
    if (v != 0) env.error($sformatf("GATE failure codes 0x%08h after the restarted step", v));
    u_apb.read(fail_addr(0, 2), v);
    if (v != 0) env.error($sformatf("DESKEW failure codes 0x%08h after the restarted step", v));

    for (int l = 0; l < LANES; l++) begin
      if (iabs(eye.gate[0][l] - eye.gate_centre[0][l]) > 2)
        env.error($sformatf("lane %0d GATE tap %0d, planted %0d", l, eye.gate[0][l], eye.gate_centre[0][l]));
      for (int b = 0; b < 8; b++)
        if (iabs(eye.rdq[0][l][b] - eye.rd_centre[0][l][b]) > 2)
          env.error($sformatf("lane %0d bit %0d RDQ tap %0d, planted %0d", l, b, eye.rdq[0][l][b],
                              eye.rd_centre[0][l][b]));
    end

    // traffic over the trained channel
    eye.data_samples  = 0;
    eye.data_misses   = 0;
    env.last_progress = env.cycle;
    run_random(60, 50, 3, 0, 0, 10);
    drain();
    settle(64);
    if (eye.data_misses != 0)
      env.error($sformatf("%0d of %0d data samples fell outside the trained eyes", eye.data_misses, eye.data_samples));
  endtask

  // ==========================================================================
  // Test: AXI read order per ID
  // ==========================================================================
  // One line that needs PRE and ACT under ID 1, then row hits under ID 2 on
  // the same port. ID 2 must return first, and each ID in AR order.
  task automatic test_axi_id_order();
    scd_tb_txn slow[$], fast[$];
    line_addr_t hot, cold;
    env.cfg.enable_build_features();
    env.cfg.page_to = 16'hFFFF;
    bring_up();
    full_backpressure_off();
    for (int trial = 0; trial < 8; trial++) begin
      scd_tb_txn t;
      hot  = unmap_line(env.cfg, 0, 1, trial % 4, 40 + trial, 0);
      cold = unmap_line(env.cfg, 0, 2, trial % 4, 90 + trial, 0);
      for (int k = 0; k < 4; k++) write_line_wait(0, line_byte_addr(hot + 4 * k));
      write_line_wait(0, line_byte_addr(cold));
      // open the hot row and move the cold bank to another row
      read_line_wait(1, line_byte_addr(hot));
      read_line_wait(1, line_byte_addr(unmap_line(env.cfg, 0, 2, trial % 4, 200 + trial, 0)));
      settle(50);
      t = env.make_read(0, 8'h11, line_byte_addr(cold), 1);
      env.push(t);
      slow.push_back(t);
      for (int k = 0; k < 4; k++) begin
        t = env.make_read(0, 8'h22, line_byte_addr(hot + 4 * k), 1);
        env.push(t);
        fast.push_back(t);
      end
      drain();
      if (fast[4*trial].t_first > slow[trial].t_first)
        env.error($sformatf("trial %0d: ID 0x22 row hit issued at %0d returned at %0d, after ID 0x11 row miss issued at %0d returned at %0d",
                            trial, fast[4*trial].t_issue, fast[4*trial].t_first, slow[trial].t_issue, slow[trial].t_first));
      for (int k = 1; k < 4; k++)
        if (fast[4*trial + k].t_first < fast[4*trial + k - 1].t_first)
          env.error($sformatf("trial %0d: ID 0x22 bursts out of AR order", trial));
      env.note($sformatf("trial %0d: row miss back at %0d, first row hit at %0d (issued %0d and %0d)", trial,
                         slow[trial].t_first, fast[4*trial].t_first, slow[trial].t_issue, fast[4*trial].t_issue));
    end
  endtask

  // ==========================================================================
  // Register helpers
  // ==========================================================================
  function automatic void shadow_list(ref bit [11:0] regs[$]);
    regs.delete();
    regs.push_back(`SCD_REG_FEATURE);
    for (int i = 0; i <= 12; i++) regs.push_back(`SCD_REG_TIM0 + 4 * i);
    for (int i = 0; i < 4; i++) regs.push_back(`SCD_REG_DFI0 + 4 * i);
    regs.push_back(`SCD_REG_ODT0);
    regs.push_back(`SCD_REG_ODT1);
    regs.push_back(`SCD_REG_INIT0);
    regs.push_back(`SCD_REG_INIT1);
    regs.push_back(`SCD_REG_ARB0);
    regs.push_back(`SCD_REG_ARB1);
    regs.push_back(`SCD_REG_SCH0);
    regs.push_back(`SCD_REG_SCH1);
    for (int i = 0; i < 3; i++) regs.push_back(`SCD_REG_REF0 + 4 * i);
    for (int i = 0; i < 7; i++) regs.push_back(`SCD_REG_MR_R0 + 4 * i);
    for (int i = 0; i < 7; i++) regs.push_back(`SCD_REG_MR_R1 + 4 * i);
    for (int i = 0; i < 10; i++) regs.push_back(`SCD_REG_MAP0 + 4 * i);
  endfunction

  task automatic wait_apply_done(input int limit);
    bit [31:0] v;
    int polls;
    polls = 0;
    do begin
      u_apb.read(`SCD_REG_STATUS, v);
      polls++;
      if (polls > limit) env.error("STATUS.APPLY_BUSY never cleared");
    end while (v[`SCD_STAT_APPLY_BUSY]);
  endtask

  task automatic clear_interrupts();
    u_apb.write(`SCD_REG_INT_STATUS, 32'hFFFF_FFFF);
    wait_clocks(2);
  endtask

  // ==========================================================================
  // Test: shadow registers and apply
  // ==========================================================================
  // Before initialization every shadow register is loaded at once by APPLY,
  // with every bit toggled. After initialization, fields that traffic can
  // survive are changed under traffic: the active copies must not move until
  // a safe point with the command bus quiet and no data in flight.
  task automatic test_reg_apply();
    bit [11:0] regs[$];
    bit [31:0] active0[$], shadow[$];
    bit [31:0] v, st;
    bit err;
    longint t_irq;
    int trcd0, trp0, trc0;
    env.cfg.enable_build_features();
    env.cfg.update_derived();
    apply_reset(16);
    shadow_list(regs);

    for (int pass = 0; pass < 2; pass++) begin
      active0.delete();
      shadow.delete();
      foreach (regs[i]) begin
        u_apb.read(regs[i] + ACTIVE_OFFSET, v);
        active0.push_back(v);
      end
      foreach (regs[i]) u_apb.write(regs[i], pass ? ~active0[i] : $urandom);
      foreach (regs[i]) begin
        u_apb.read(regs[i], v);
        shadow.push_back(v);
        u_apb.read(regs[i] + ACTIVE_OFFSET, v);
        if (v != active0[i])
          env.error($sformatf("active copy 0x%03h moved from 0x%08h to 0x%08h on a shadow write", regs[i], active0[i], v));
      end
      clear_interrupts();
      u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_APPLY);
      u_apb.read(`SCD_REG_STATUS, st);
      if (st[`SCD_STAT_APPLY_BUSY]) env.error("APPLY before initialization did not load at once");
      foreach (regs[i]) begin
        u_apb.read(regs[i] + ACTIVE_OFFSET, v);
        if (v != shadow[i])
          env.error($sformatf("before init: active 0x%03h reads 0x%08h after APPLY, shadow 0x%08h", regs[i], v, shadow[i]));
      end
      expect_reg(`SCD_REG_INT_STATUS, 32'h1 << `SCD_INT_APPLY_DONE, 32'h1 << `SCD_INT_APPLY_DONE, "APPLY_DONE after APPLY");
      // The active copies are RO, so a write is ignored without PSLVERR
      u_apb.write_expect_error(regs[pass] + ACTIVE_OFFSET, ~shadow[pass], err);
      if (err) env.error($sformatf("write to RO active copy 0x%03h answered with PSLVERR", regs[pass] + ACTIVE_OFFSET));
      u_apb.read(regs[pass] + ACTIVE_OFFSET, v);
      if (v != shadow[pass])
        env.error($sformatf("write to RO active copy 0x%03h changed it to 0x%08h", regs[pass] + ACTIVE_OFFSET, v));
    end

    // initialization applies the firmware values
    fw_program();
    fw_init();
    foreach (regs[i]) begin
      bit [31:0] a;
      u_apb.read(regs[i], v);
      u_apb.read(regs[i] + ACTIVE_OFFSET, a);
      if (v != a) env.error($sformatf("after INIT_START: active 0x%03h 0x%08h, shadow 0x%08h", regs[i], a, v));
    end

    // under traffic
    u_apb.write(`SCD_REG_INT_ENABLE, 32'h1 << `SCD_INT_APPLY_DONE);
    gen_stop = 0;
    fork
      run_random(100000, 50, 7, 0, 0, 10);
    join_none
    trcd0 = env.cfg.trcd;
    trp0  = env.cfg.trp;
    trc0  = env.cfg.trc;
    for (int round = 0; round < 4; round++) begin
      bit [31:0] tim0_old, tim0_new;
      wait_clocks(2000);
      clear_interrupts();
      tim0_new = pack4(trcd0 + 2 + round, trp0 + 2 + round, env.cfg.tras, trc0 + 4 + 2 * round);
      u_apb.read(`SCD_REG_TIM0 + ACTIVE_OFFSET, tim0_old);
      u_apb.write(`SCD_REG_TIM0, tim0_new);
      u_apb.write(`SCD_REG_ARB0, pack4(1 + round, 2, 3, 8 - round));
      u_apb.write(`SCD_REG_SCH1, {env.cfg.retain[7:0], env.cfg.fwd_wait[7:0], 16'(40 + 10 * round)});
      u_apb.write(`SCD_REG_REF1, {env.cfg.sr_idle[15:0], 16'(300 + round)});
      wait_clocks(300);
      expect_reg(`SCD_REG_TIM0 + ACTIVE_OFFSET, '1, tim0_old, "TIM0 active copy before APPLY");
      u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_APPLY);
      u_apb.read(`SCD_REG_STATUS, st);
      if (!st[`SCD_STAT_APPLY_BUSY] && !irq)
        env.error("APPLY under traffic completed without waiting for a safe point");
      // irq is seen in the clock after the load. A command placed by the
      // bank unit reaches the DFI two clocks later, so the four safe clocks
      // up to the load show on the DFI from t_irq - 2 to t_irq + 1.
      while (!irq) @(posedge clk);
      t_irq = env.cycle;
      wait_clocks(2);
      foreach (dfi_cmd_clocks[i])
        if (dfi_cmd_clocks[i] >= t_irq - 2 && dfi_cmd_clocks[i] <= t_irq + 1)
          env.error($sformatf("apply loaded at clock %0d with a DRAM command on the DFI at clock %0d", t_irq - 1,
                              dfi_cmd_clocks[i]));
      foreach (dfi_data_clocks[i])
        if (dfi_data_clocks[i] >= t_irq - 2 && dfi_data_clocks[i] <= t_irq + 1)
          env.error($sformatf("apply loaded at clock %0d with data on the DFI at clock %0d", t_irq - 1,
                              dfi_data_clocks[i]));
      wait_apply_done(100);

      // Commands placed under the old timings are older than the new tRC
      // after 40 clocks, and the device checks the new values from then on.
      wait_clocks(40);
      env.cfg.trcd = trcd0 + 2 + round;
      env.cfg.trp  = trp0 + 2 + round;
      env.cfg.trc  = trc0 + 4 + 2 * round;
      expect_reg(`SCD_REG_TIM0 + ACTIVE_OFFSET, '1, tim0_new, "TIM0 active copy after APPLY");
      expect_reg(`SCD_REG_ARB0 + ACTIVE_OFFSET, '1, pack4(1 + round, 2, 3, 8 - round), "ARB0 active copy after APPLY");
      env.note($sformatf("apply %0d done, irq at clock %0d", round, t_irq));
    end
    gen_stop = 1;
    drain();
  endtask

  // ==========================================================================
  // Test: interrupt sources
  // ==========================================================================
  // Each source is raised with its enable clear (status set, irq low), then
  // enabled (irq high) and cleared by writing 1 (irq low). REPLAY_LIMIT,
  // ALERT_STUCK and RD_FATAL need repeated device failures that the
  // testbench cannot raise on purpose, so they are not covered here.
  task automatic check_int_source(input int source, input string what, input bit [31:0] keep = '0);
    bit [31:0] v;
    u_apb.read(`SCD_REG_INT_STATUS, v);
    if (!v[source]) env.error($sformatf("%s did not set INT_STATUS bit %0d (INT_STATUS 0x%08h)", what, source, v));
    u_apb.write(`SCD_REG_INT_ENABLE, 32'h0);
    wait_clocks(2);
    if (irq) env.error($sformatf("irq high with every enable clear (%s pending)", what));
    u_apb.write(`SCD_REG_INT_ENABLE, 32'h1 << source);
    wait_clocks(2);
    if (!irq) env.error($sformatf("irq low with %s pending and enabled", what));
    u_apb.write(`SCD_REG_INT_STATUS, 32'h1 << source);
    wait_clocks(2);
    u_apb.read(`SCD_REG_INT_STATUS, v);
    if (v[source]) env.error($sformatf("%s still set after writing 1 to INT_STATUS bit %0d", what, source));
    if (irq) env.error($sformatf("irq still high after clearing %s", what));
    u_apb.write(`SCD_REG_INT_ENABLE, 32'h0);
    u_apb.write(`SCD_REG_INT_STATUS, ~keep);
    wait_clocks(2);
    env.note($sformatf("interrupt %s raised, masked and cleared", what));
  endtask

  task automatic test_int_sources();
    scd_tb_eye eye;
    scd_tb_txn t;
    eye = scd_tb_eye::get();
    env.cfg.enable_build_features();

    // write leveling with lane 3 never seeing CK high
    eye.enable    = 1;
    eye.noise_pct = 0;
    eye.clear_taps();
    eye.plant(env.cfg.mr[0][6][5:0]);
    eye.wl_edge[0][3] = 200;
    bring_up_trained(1, 4'h1, 32'h023F0407);
    eye.enable = 0;
    expect_reg(fail_addr(0, STEP_WLVL), 32'h7 << 9, FAIL_NONE << 9, "write leveling failure of lane 3");
    // both boot events are pending together, so the first check keeps the other
    check_int_source(`SCD_INT_INIT_DONE, "INIT_DONE", 32'h1 << `SCD_INT_TRAIN_FAIL);
    check_int_source(`SCD_INT_TRAIN_FAIL, "training failure");

    mrs_cmd(0, 3, env.cfg.mr[0][3], 1'b0);
    check_int_source(`SCD_INT_MRS_DONE, "MRS_DONE");

    u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_APPLY);
    wait_apply_done(200);
    check_int_source(`SCD_INT_APPLY_DONE, "APPLY_DONE");

    if (env.cfg.build_ecc) begin
      for (int i = 0; i < 2; i++) write_line_wait(i, 40'hB0_0000 + i * 64);
      settle(300);
      plant_error(40'hB0_0000 >> 6, 1, 2);
      plant_error((40'hB0_0000 >> 6) + 1, 2, 5);
      read_line_wait(2, 40'hB0_0000);
      check_int_source(`SCD_INT_ECC_CE, "ECC_CE");
      read_line_wait(2, 40'hB0_0040);
      check_int_source(`SCD_INT_ECC_UE, "ECC_UE");
    end else begin
      env.note("ECC_CE and ECC_UE cannot be raised in the build without ECC");
    end

    // a dropped read word in a read stream
    for (int i = 0; i < 8; i++) begin
      t = env.make_write(i % 4, 1, 40'hC0_0000 + i * 512, 7);
      env.push(t);
    end
    settle(300);
    u_phy.fault_word = u_phy.rd_words_out + 9;
    u_phy.fault_kind = FAULT_DROP;
    for (int i = 0; i < 8; i++) begin
      t = env.make_read(i % 4, 2, 40'hC0_0000 + i * 512, 7);
      env.push(t);
    end
    drain();
    check_int_source(`SCD_INT_RD_TIMING, "RD_TIMING");
  endtask

  // ==========================================================================
  // Scrubber helpers
  // ==========================================================================
  // Line k of the scrub walk on rank 0, row 0: bank group, bank and column
  // from the lowest walk bit up.
  function automatic line_addr_t walk_line(int k);
    return unmap_line(env.cfg, 0, k % 4, (k / 4) % 4, 0, k / 16);
  endfunction

  function automatic bit stored_line(line_addr_t line, output bit [575:0] burst);
    dram_loc_t loc;
    loc = map_line(env.cfg, line);
    return dram.stored(loc.rank, loc.bg, loc.ba, loc.row, loc.col, burst);
  endfunction

  // Data bytes of the stored burst against the reference memory
  task automatic check_stored_line(input line_addr_t line, input string what);
    bit [575:0] burst;
    scd_tb_version v;
    if (!stored_line(line, burst)) env.error($sformatf("%s: line 0x%0h not stored", what, line));
    v = env.mem.latest(line);
    for (int b = 0; b < 8; b++)
      if (burst[72*b +: 64] != v.data[64*b +: 64])
        env.error($sformatf("%s: line 0x%0h beat %0d stored 0x%016h, reference 0x%016h", what, line, b,
                            burst[72*b +: 64], v.data[64*b +: 64]));
  endtask

  task automatic write_walk_lines(input int count);
    for (int k = 0; k < count; k++) begin
      scd_tb_txn t;
      t = env.make_write(k % 4, 1, line_byte_addr(walk_line(k)), 1);
      env.push(t);
    end
    settle(300);
  endtask

  function automatic bit [31:0] ecc_reg(int source, int ofs);
    return ECC_LOG_BASE + 12'h20 * source + ofs;
  endfunction

  // ==========================================================================
  // Test: scrubber repairs a correctable line and keeps a poisoned one
  // ==========================================================================
  task automatic test_scrub_ce_ue();
    bit [575:0] clean[int];
    bit [575:0] poisoned;
    bit [31:0] v;
    int ce_lines[3] = '{5, 9, 13};
    int ue_line;
    int last_index;
    require_build(env.cfg.build_ecc, "ECC_EN=1");
    env.cfg.enable_build_features();
    bring_up();
    ue_line = 20;
    write_walk_lines(48);
    foreach (ce_lines[i]) begin
      void'(stored_line(walk_line(ce_lines[i]), clean[ce_lines[i]]));
      plant_error(walk_line(ce_lines[i]), 1, i + 2);
    end
    plant_error(walk_line(ue_line), 2, 6);
    void'(stored_line(walk_line(ue_line), poisoned));
    u_apb.write(ECC_CLEAR, 32'h7);
    clear_interrupts();

    u_apb.write(SCRUB_INTERVAL, 16);
    u_apb.write(SCRUB_CTRL, 1);
    last_index = -1;
    while (last_index < 40) begin
      int index;
      u_apb.read(SCRUB_LINE, v);
      index = -1;
      for (int k = 0; k < 64; k++) if (walk_line(k) == line_addr_t'(v)) index = k;
      if (index < 0) env.error($sformatf("SCRUB_LINE 0x%08h is not a line of the walk from line 0", v));
      if (index < last_index) env.error($sformatf("scrub walk went back from line %0d to line %0d", last_index, index));
      last_index = index;
    end
    u_apb.write(SCRUB_CTRL, 0);
    settle(300);

    foreach (ce_lines[i]) begin
      bit [575:0] now_burst;
      void'(stored_line(walk_line(ce_lines[i]), now_burst));
      if (now_burst != clean[ce_lines[i]])
        env.error($sformatf("walk line %0d: correctable error not repaired by the scrubber", ce_lines[i]));
    end
    begin
      bit [575:0] now_burst;
      void'(stored_line(walk_line(ue_line), now_burst));
      if (now_burst != poisoned) env.error("the scrubber rewrote the uncorrectable line");
    end
    u_apb.read(ecc_reg(2, 0), v);
    if (v[15:0] != 3 || v[31:16] != 1)
      env.error($sformatf("ECC_CNT_2 shows %0d correctable and %0d uncorrectable, the walk met 3 and 1", v[15:0], v[31:16]));
    expect_reg(ecc_reg(2, 8), '1, walk_line(ce_lines[0]), "ECC_FIRST_ADDR_2 names the first planted line");
    expect_reg(ecc_reg(2, 4), 32'h8000_0800, 32'h8000_0000, "ECC_FIRST_2 valid and correctable");
    expect_reg(ecc_reg(2, 16), '1, walk_line(ue_line), "ECC_LAST_ADDR_2 names the uncorrectable line");
    expect_reg(ecc_reg(2, 12), 32'h8000_0800, 32'h8000_0800, "ECC_LAST_2 valid and uncorrectable");
    expect_reg(`SCD_REG_INT_STATUS, 32'h3, 32'h3, "ECC_CE and ECC_UE from the scrubber");

    // masters read every line: the repaired ones clean, the poisoned one SLVERR
    for (int k = 0; k < 48; k++) read_line_wait(k % 4, line_byte_addr(walk_line(k)));
    u_apb.read(ecc_reg(0, 0), v);
    if (v[15:0] != 0 || v[31:16] != 1)
      env.error($sformatf("reads after the scrub found %0d correctable and %0d uncorrectable errors, expected 0 and 1",
                          v[15:0], v[31:16]));
  endtask

  // ==========================================================================
  // Test: read-modify-write racing a scrub of the same line
  // ==========================================================================
  // Every trial line holds a planted correctable error. A partial write to
  // it is started at a delay from -20 to +16 clocks around the moment the
  // scrub of that line is due, so both orders occur.
  task automatic test_scrub_rmw_race();
    const int interval = 48;
    int scrub_first, write_first;
    scd_tb_txn writes[int];
    longint due[int];
    bit [31:0] v;
    require_build(env.cfg.build_ecc, "ECC_EN=1");
    env.cfg.enable_build_features();
    env.watchdog = 400000;
    bring_up();
    write_walk_lines(64);
    for (int k = 4; k < 44; k++) plant_error(walk_line(k), 1, k % 8);
    u_apb.write(ECC_CLEAR, 32'h7);
    u_apb.write(SCRUB_INTERVAL, interval);
    u_apb.write(SCRUB_CTRL, 1);

    scrub_first = 0;
    write_first = 0;
    begin
      bit [31:0] prev;
      longint start_at[int];
      u_apb.read(SCRUB_LINE, prev);
      while (writes.size() < 40) begin
        u_apb.read(SCRUB_LINE, v);
        if (v != prev) begin
          prev = v;
          for (int k = 4; k < 44; k++)
            if (walk_line(k) == line_addr_t'(v) && !due.exists(k)) begin
              due[k]      = env.cycle + interval;
              start_at[k] = env.cycle + interval - 20 + 4 * (k % 10);
            end
        end
        foreach (start_at[k])
          if (!writes.exists(k) && env.cycle >= start_at[k]) begin
            scd_tb_txn w;
            w = env.make_write(k % 4, 3, line_byte_addr(walk_line(k)), 1);
            w.wstrb[0] = 32'h0000_FFFF << (k % 16);
            w.wstrb[1] = 32'h0;
            env.push(w);
            writes[k] = w;
          end
      end
    end
    drain();
    u_apb.write(SCRUB_CTRL, 0);
    settle(300);

    foreach (writes[k]) begin
      if (writes[k].t_issue < due[k]) write_first++;
      else scrub_first++;
      check_stored_line(walk_line(k), $sformatf("race line %0d", k));
    end
    env.note($sformatf("%0d trials with the partial write first, %0d with the scrub due first", write_first, scrub_first));
    if (write_first == 0 || scrub_first == 0) env.error("the race trials did not produce both orders");
    u_apb.write(ECC_CLEAR, 32'h1);
    for (int k = 4; k < 44; k++) read_line_wait(k % 4, line_byte_addr(walk_line(k)));
    u_apb.read(ecc_reg(0, 0), v);
    if (v != 0) env.error($sformatf("reads after the race found errors (ECC_CNT_0 0x%08h), a line kept its planted error", v));
  endtask

  // ==========================================================================
  // Test: scrubbing under full traffic
  // ==========================================================================
  task automatic test_scrub_traffic();
    bit [31:0] v0, v1;
    require_build(env.cfg.build_ecc, "ECC_EN=1");
    env.cfg.enable_build_features();
    env.cfg.zqcs_en  = 1;
    env.cfg.zqcs_int = 4000;
    bring_up();
    u_apb.write(SCRUB_INTERVAL, 4);
    u_apb.write(SCRUB_CTRL, 1);
    u_apb.read(SCRUB_LINE, v0);
    random_backpressure(40, 100);
    run_random(300, 55, 7, 0, 3, 20);
    drain();
    full_backpressure_off();
    u_apb.read(SCRUB_LINE, v1);
    env.note($sformatf("SCRUB_LINE moved from 0x%08h to 0x%08h under traffic", v0, v1));
    if (v1 == v0) env.error("the scrubber made no progress under traffic");
    u_apb.write(SCRUB_CTRL, 0);
  endtask

  // ==========================================================================
  // Test registration
  // ==========================================================================
  `SCD_TB_TEST(train_accuracy,     test_train_accuracy())
  `SCD_TB_TEST(train_accuracy_seeds, test_train_accuracy_seeds())
  `SCD_TB_TEST(train_accuracy_sweep, test_train_accuracy_sweep())
  `SCD_TB_TEST(train_fail_windows, test_train_fail_windows())
  `SCD_TB_TEST(drift_ramp,         test_drift_ramp())
  `SCD_TB_TEST(drift_self_refresh, test_drift_self_refresh())
  `SCD_TB_TEST(drift_par_restart,  test_drift_par_restart())
  `SCD_TB_TEST(drift_exit_parity,  test_drift_exit_parity())
  `SCD_TB_TEST(drift_train_stop,   test_drift_train_stop())
  `SCD_TB_TEST(train_rd_fault_gate, test_train_rd_fault(200))
  `SCD_TB_TEST(train_rd_fault_deskew, test_train_rd_fault(700))
  `SCD_TB_TEST(axi_id_order,       test_axi_id_order())
  `SCD_TB_TEST(reg_apply,          test_reg_apply())
  `SCD_TB_TEST(int_sources,        test_int_sources())
  `SCD_TB_TEST(scrub_ce_ue,        test_scrub_ce_ue())
  `SCD_TB_TEST(scrub_rmw_race,     test_scrub_rmw_race())
  `SCD_TB_TEST(scrub_traffic,      test_scrub_traffic())
