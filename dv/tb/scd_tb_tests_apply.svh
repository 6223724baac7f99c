// ============================================================================
// scd_tb_tests_apply.svh : large timing raises applied under traffic
// ============================================================================

  localparam int APPLY_TRIALS    = 8;
  localparam int APPLY_RAISE_MIN = 17;
  localparam int APPLY_RAISE_MAX = 160;
  localparam int APPLY_ROWS      = 32;

  typedef struct {
    int trcd;
    int trp;
    int tras;
    int trc;
    int trtp;
    int twr;
  } apply_tim_t;

  bit apply_two_ranks;

  // ==========================================================================
  // Traffic
  // ==========================================================================
  // Single lines of eight banks in each rank used and 32 rows, so that most
  // requests need a new activate and the pages close on their timeout.
  task automatic apply_traffic();
    while (!gen_stop) begin
      for (int p = 0; p < 4; p++)
        if (env.rd_q[p].size() + env.wr_q[p].size() < 4) begin
          scd_tb_txn t;
          bit [39:0] a;
          int rank;
          rank = apply_two_ranks ? env.rnd(0, 1) : 0;
          a = loc_addr(rank, env.rnd(0, 3), env.rnd(0, 1), env.rnd(0, APPLY_ROWS - 1), env.rnd(0, 127));
          if (env.coin(50)) t = env.make_read(p, env.rnd(0, 7), a, 1);
          else begin
            t = env.make_write(p, env.rnd(0, 7), a, 1);
            if (!lines_free(t)) continue;
          end
          env.push(t);
        end
      wait_clocks(env.rnd(1, 3));
    end
  endtask

  // ==========================================================================
  // Apply
  // ==========================================================================
  // The device model works from env.cfg, which is written in the clock that
  // the apply interrupt is seen. The interrupt follows the load by one or
  // two clocks, inside the quiet clocks around the load, so the model judges
  // every command placed after the load, and none before it, by the new
  // values.
  task automatic apply_load(input apply_tim_t tim, input int page_to, input string what, output longint load_ck);
    int n;
    clear_interrupts();
    u_apb.write(`SCD_REG_TIM0, pack4(tim.trcd, tim.trp, tim.tras, tim.trc));
    u_apb.write(`SCD_REG_TIM1, pack4(tim.trtp, tim.twr, env.cfg.tccd_s, env.cfg.tccd_l));
    u_apb.write(`SCD_REG_SCH1, {env.cfg.retain[7:0], env.cfg.fwd_wait[7:0], page_to[15:0]});
    u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_APPLY);

    n = 0;
    while (!irq) begin
      @(posedge clk);
      if (++n > 20000) env.error($sformatf("no APPLY_DONE within 20,000 clocks of the %s apply", what));
    end
    env.cfg.trcd    = tim.trcd;
    env.cfg.trp     = tim.trp;
    env.cfg.tras    = tim.tras;
    env.cfg.trc     = tim.trc;
    env.cfg.trtp    = tim.trtp;
    env.cfg.twr     = tim.twr;
    env.cfg.page_to = page_to;
    load_ck         = 4 * env.cycle + env.cfg.cmd_lat;
    env.note($sformatf("%s apply seen at clock %0d: tRCD %0d tRP %0d tRAS %0d tRC %0d tRTP %0d tWR %0d, PAGE_TO %0d",
                       what, env.cycle, tim.trcd, tim.trp, tim.tras, tim.trc, tim.trtp, tim.twr, page_to));

    wait_apply_done(100);
    expect_reg(`SCD_REG_TIM0 + ACTIVE_OFFSET, '1, pack4(tim.trcd, tim.trp, tim.tras, tim.trc),
               $sformatf("TIM0 active copy after the %s apply", what));
    expect_reg(`SCD_REG_TIM1 + ACTIVE_OFFSET, '1, pack4(tim.trtp, tim.twr, env.cfg.tccd_s, env.cfg.tccd_l),
               $sformatf("TIM1 active copy after the %s apply", what));
  endtask

  // ==========================================================================
  // Reach of the raise
  // ==========================================================================
  // ACTs, column commands and PREs after the load whose bank's last ACT or
  // precharge came before it, and whose new minimum against that command
  // runs past the load. These are the commands that the raise constrains.
  function automatic int apply_reach(longint load_ck, output int act_n, output int cas_n, output int pre_n);
    longint act[2][16], pre[2][16];
    bit     first_act[2][16], first_cas[2][16], first_pre[2][16];
    act_n = 0;
    cas_n = 0;
    pre_n = 0;
    foreach (act[r, b]) begin
      act[r][b]       = NEVER;
      pre[r][b]       = NEVER;
      first_act[r][b] = 1;
      first_cas[r][b] = 1;
      first_pre[r][b] = 1;
    end
    foreach (dram.log[i]) begin
      cmd_rec_t c;
      int r, b;
      c = dram.log[i];
      r = c.rank;
      b = c.bg * 4 + c.ba;
      if (c.t < load_ck) begin
        case (c.cmd)
          DEV_ACT: act[r][b] = c.t;
          DEV_PRE: pre[r][b] = c.t;
          DEV_PREA: for (int k = 0; k < 16; k++) pre[r][k] = c.t;
          default: ;
        endcase
        continue;
      end
      case (c.cmd)
        DEV_ACT: begin
          if (first_act[r][b] && act[r][b] != NEVER &&
              (act[r][b] + env.cfg.trc > load_ck || (pre[r][b] != NEVER && pre[r][b] + env.cfg.trp > load_ck)))
            act_n++;
          first_act[r][b] = 0;
          first_cas[r][b] = 0;
          first_pre[r][b] = 0;
        end
        DEV_RD, DEV_WR: begin
          if (first_cas[r][b] && act[r][b] != NEVER && act[r][b] + env.cfg.trcd > load_ck) cas_n++;
          first_cas[r][b] = 0;
        end
        DEV_PRE: begin
          if (first_pre[r][b] && act[r][b] != NEVER && act[r][b] + env.cfg.tras > load_ck) pre_n++;
          first_pre[r][b] = 0;
        end
        default: ;
      endcase
    end
    return act_n + cas_n + pre_n;
  endfunction

  // ==========================================================================
  // Test: raises of 17 to 160 CK applied under traffic
  // ==========================================================================
  // Each trial raises tRCD, tRP, tRAS, tRC, tRTP and tWR by 17 to 160 CK
  // each over the bring-up values, with a new PAGE_TO of 1 to 8, lets the
  // traffic run on the raised values and lowers them again. The device
  // model checks every command against the values in force, the new ones
  // against the commands before the apply as well.
  task automatic test_apply_raise_large();
    apply_tim_t base;
    int reach_total, reach_act;
    env.watchdog = 400000;
    env.cfg.enable_build_features();
    env.cfg.two_ranks = 1;
    env.cfg.mirror    = env.coin(50);
    env.cfg.page_to   = env.rnd(1, 8);
    bring_up();
    base = '{env.cfg.trcd, env.cfg.trp, env.cfg.tras, env.cfg.trc, env.cfg.trtp, env.cfg.twr};
    u_apb.write(`SCD_REG_INT_ENABLE, 32'h1 << `SCD_INT_APPLY_DONE);
    dram.log_en = 1;
    gen_stop    = 0;
    fork
      apply_traffic();
    join_none

    reach_total = 0;
    reach_act   = 0;
    for (int trial = 0; trial < APPLY_TRIALS; trial++) begin
      apply_tim_t raised;
      longint load_ck, lower_ck;
      int acts, cas, pres;
      apply_two_ranks = trial % 2;
      dram.log.delete();
      wait_clocks(env.rnd(300, 700));

      raised.trcd = base.trcd + env.rnd(APPLY_RAISE_MIN, APPLY_RAISE_MAX);
      raised.trp  = base.trp + env.rnd(APPLY_RAISE_MIN, APPLY_RAISE_MAX);
      raised.tras = base.tras + env.rnd(APPLY_RAISE_MIN, APPLY_RAISE_MAX);
      raised.trc  = base.trc + env.rnd(APPLY_RAISE_MIN, APPLY_RAISE_MAX);
      raised.trtp = base.trtp + env.rnd(APPLY_RAISE_MIN, APPLY_RAISE_MAX);
      raised.twr  = base.twr + env.rnd(APPLY_RAISE_MIN, APPLY_RAISE_MAX);
      apply_load(raised, env.rnd(1, 8), $sformatf("trial %0d raise", trial), load_ck);
      wait_clocks(env.rnd(1000, 1600));

      void'(apply_reach(load_ck, acts, cas, pres));
      env.note($sformatf("trial %0d, %0d rank%s: after the raise, %0d ACTs, %0d column commands and %0d PREs held by the new values against commands before the apply",
                         trial, apply_two_ranks + 1, apply_two_ranks ? "s" : "", acts, cas, pres));
      reach_total += acts + cas + pres;
      reach_act   += acts;

      apply_load(base, env.rnd(1, 8), $sformatf("trial %0d lower", trial), lower_ck);
    end

    gen_stop = 1;
    drain();
    settle(300);
    env.note($sformatf("%0d raises: %0d commands held by a raised value against a command before the apply, %0d of them ACTs",
                       APPLY_TRIALS, reach_total, reach_act));
    // Most raises find only one or two banks with an ACT or PRE recent
    // enough, because the safe point waits out the old minimums first.
    if (reach_act < APPLY_TRIALS / 2)
      env.error($sformatf("only %0d ACTs after %0d raises were held by a new tRC or tRP against commands before the apply, %0d needed",
                          reach_act, APPLY_TRIALS, APPLY_TRIALS / 2));
  endtask

  // ==========================================================================
  // Registration
  // ==========================================================================
  `SCD_TB_TEST(apply_raise_large, test_apply_raise_large())
