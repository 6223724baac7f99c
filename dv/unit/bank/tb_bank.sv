// ============================================================================
// tb_bank.sv : scd_bank unit testbench
// ============================================================================
`include "scd_defs.vh"

// ============================================================================
// Environment: one scd_bank with scheduler and maintenance drivers
// ============================================================================
module tb_bank_env #(
    parameter int BPG      = 4,
    parameter int DIRECTED = 1,
    parameter int SEED     = 1
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);
  import tb_bank_pkg::*;

  localparam int RANKS = 2;
  localparam int BANKS = RANKS * 4 * BPG;
  localparam int NMNT = `SCD_MNT_SRCS;
  localparam int NP = 4;

  // --------------------------------------------------------------------------
  // DUT signals
  // --------------------------------------------------------------------------
  logic                             rst_n;
  logic [       `SCD_CFG_TIM_W-1:0] cfg_tim;
  logic [          `SCD_FEAT_W-1:0] cfg_feat;
  logic [                      7:0] par_win;
  logic [       `SCD_CFG_DFI_W-1:0] cfg_dfi;
  logic                             cas_valid;
  logic                             cas_write;
  logic [           `SCD_TAG_W-1:0] cas_tag;
  logic                             cas_rank;
  logic [            `SCD_BG_W-1:0] cas_bg;
  logic [            `SCD_BA_W-1:0] cas_ba;
  logic [           `SCD_COL_W-1:0] cas_col;
  logic                             cas_ap;
  logic                             cas_accept;
  logic                             act_valid;
  logic                             act_rank;
  logic [            `SCD_BG_W-1:0] act_bg;
  logic [            `SCD_BA_W-1:0] act_ba;
  logic [           `SCD_ROW_W-1:0] act_row;
  logic                             act_accept;
  logic                             pre_valid;
  logic                             pre_rank;
  logic [            `SCD_BG_W-1:0] pre_bg;
  logic [            `SCD_BA_W-1:0] pre_ba;
  logic                             pre_accept;
  logic [                 NMNT-1:0] mnt_valid;
  logic [      NMNT*`SCD_CMD_W-1:0] mnt_cmd;
  logic [                 NMNT-1:0] mnt_rank;
  logic [       NMNT*`SCD_BG_W-1:0] mnt_bg;
  logic [       NMNT*`SCD_BA_W-1:0] mnt_ba;
  logic [NMNT*`SCD_DRAM_ADDR_W-1:0] mnt_addr;
  logic [      NMNT*`SCD_TAG_W-1:0] mnt_tag;
  logic [                 NMNT-1:0] mnt_ready;
  logic                             mnt_ref_urgent;
  logic                             dram_reset_n;
  logic                             dfi_hold;
  logic                             rd_tag_full;
  logic                             rd_tag_one;
  logic [                BANKS-1:0] bank_open;
  logic [     BANKS*`SCD_ROW_W-1:0] bank_row;
  logic [                BANKS-1:0] bank_rd_ok;
  logic [                BANKS-1:0] bank_wr_ok;
  logic [                BANKS-1:0] bank_act_ok;
  logic [                BANKS-1:0] bank_pre_ok;
  logic [                RANKS-1:0] rank_rd_none;
  logic [                   NP-1:0] slot_valid;
  logic [        NP*`SCD_CMD_W-1:0] slot_cmd;
  logic [                   NP-1:0] slot_rank;
  logic [         NP*`SCD_BG_W-1:0] slot_bg;
  logic [         NP*`SCD_BA_W-1:0] slot_ba;
  logic [  NP*`SCD_DRAM_ADDR_W-1:0] slot_addr;
  logic [        NP*`SCD_SRC_W-1:0] slot_src;
  logic [        NP*`SCD_TAG_W-1:0] slot_tag;
  logic [             NP*RANKS-1:0] slot_cke;
  logic                             slot_reset_n;
  logic                             bus_idle;
  logic                             timers_idle;
  logic [                RANKS-1:0] rank_gear_wait;

  scd_bank #(
      .RANKS          (RANKS),
      .BANKS_PER_GROUP(BPG),
      .WCRC_EN        (1)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_tim       (cfg_tim),
      .cfg_feat      (cfg_feat),
      .cfg_par_win   (par_win),
      .cfg_rdlat_r0  (cfg_dfi[`SCD_DFI_RDLAT_R0]),
      .cfg_rdlat_r1  (cfg_dfi[`SCD_DFI_RDLAT_R1]),
      .s_cas_valid   (cas_valid),
      .s_cas_write   (cas_write),
      .s_cas_tag     (cas_tag),
      .s_cas_rank    (cas_rank),
      .s_cas_bg      (cas_bg),
      .s_cas_ba      (cas_ba),
      .s_cas_col     (cas_col),
      .s_cas_ap      (cas_ap),
      .cas_accept    (cas_accept),
      .s_act_valid   (act_valid),
      .s_act_rank    (act_rank),
      .s_act_bg      (act_bg),
      .s_act_ba      (act_ba),
      .s_act_row     (act_row),
      .act_accept    (act_accept),
      .s_pre_valid   (pre_valid),
      .s_pre_rank    (pre_rank),
      .s_pre_bg      (pre_bg),
      .s_pre_ba      (pre_ba),
      .pre_accept    (pre_accept),
      .mnt_valid     (mnt_valid),
      .mnt_cmd       (mnt_cmd),
      .mnt_rank      (mnt_rank),
      .mnt_bg        (mnt_bg),
      .mnt_ba        (mnt_ba),
      .mnt_addr      (mnt_addr),
      .mnt_tag       (mnt_tag),
      .mnt_ready     (mnt_ready),
      .mnt_ref_urgent(mnt_ref_urgent),
      .dram_reset_n  (dram_reset_n),
      .dfi_hold      (dfi_hold),
      .rd_tag_full   (rd_tag_full),
      .rd_tag_one    (rd_tag_one),
      .bank_open     (bank_open),
      .bank_row      (bank_row),
      .bank_rd_ok    (bank_rd_ok),
      .bank_wr_ok    (bank_wr_ok),
      .bank_act_ok   (bank_act_ok),
      .bank_pre_ok   (bank_pre_ok),
      .rank_rd_none  (rank_rd_none),
      .m_slot_valid  (slot_valid),
      .m_slot_cmd    (slot_cmd),
      .m_slot_rank   (slot_rank),
      .m_slot_bg     (slot_bg),
      .m_slot_ba     (slot_ba),
      .m_slot_addr   (slot_addr),
      .m_slot_src    (slot_src),
      .m_slot_tag    (slot_tag),
      .m_slot_cke    (slot_cke),
      .m_slot_reset_n(slot_reset_n),
      .bus_idle      (bus_idle),
      .timers_idle   (timers_idle),
      .rank_gear_wait(rank_gear_wait)
  );

  // --------------------------------------------------------------------------
  // Commands and queues
  // --------------------------------------------------------------------------
  typedef struct {
    int cmd;
    int rank;
    int bg;
    int ba;
    int addr;
    int tag;
    int src;
    int wait_cycles;
    int phase;
  } cmd_t;

  bank_model model;
  tim_t      tim;
  cmd_t      mq           [ NMNT] [$];
  cmd_t      expect_q     [    $];
  int        lock         [RANKS];
  bit        mpr          [RANKS];
  bit        urgent_seq;
  longint    cyc;
  int        counts       [   16];
  int        rejects;
  int        tight_checks;
  bit        offer_sched;
  bit        tight_on;
  bit        drv_open     [BANKS];
  bit        prev_reset_n;
  longint    last_ck      [   16];
  cmd_t      log_q        [    $];
  longint    log_ck       [    $];
  bit        hint_on;
  int        hint_checks;
  bit        rd_last;
  bit        rd_now;
  bit        hold_last;
  int        tag_holds;

  localparam int LOCK_NONE = -1;

  function automatic int bank_of(int r, int g, int ba);
    return (r * 4 + g) * BPG + ba;
  endfunction

  function automatic string cmd_name(int c);
    case (c)
      `SCD_CMD_ACT:  return "ACT";
      `SCD_CMD_RD:   return "RD";
      `SCD_CMD_RDA:  return "RDA";
      `SCD_CMD_WR:   return "WR";
      `SCD_CMD_WRA:  return "WRA";
      `SCD_CMD_PRE:  return "PRE";
      `SCD_CMD_PREA: return "PREA";
      `SCD_CMD_REF:  return "REF";
      `SCD_CMD_MRS:  return "MRS";
      `SCD_CMD_ZQCL: return "ZQCL";
      `SCD_CMD_ZQCS: return "ZQCS";
      `SCD_CMD_SRE:  return "SRE";
      `SCD_CMD_SRX:  return "SRX";
      `SCD_CMD_PDE:  return "PDE";
      `SCD_CMD_PDX:  return "PDX";
      default:       return "NOP";
    endcase
  endfunction

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("[%0d] BPG%0d ERROR cycle %0d: %s", $time, BPG, cyc, msg);
    if ($test$plusargs("first_error_fatal")) $fatal(1, "stopped at the first error");
  endtask

  // Expected DRAM address of a command, from the slot bus rules
  function automatic int format_addr(int cmd, int addr);
    int a;
    case (cmd)
      `SCD_CMD_ACT, `SCD_CMD_MRS: a = addr;
      `SCD_CMD_RD, `SCD_CMD_WR: a = (addr & ~(1 << 10)) | (1 << 12);
      `SCD_CMD_RDA, `SCD_CMD_WRA: a = addr | (1 << 10) | (1 << 12);
      `SCD_CMD_PREA, `SCD_CMD_ZQCL: a = 1 << 10;
      default: a = 0;
    endcase
    return a;
  endfunction

  function automatic cmd_t mk(int cmd, int rank, int bg = 0, int ba = 0, int addr = 0, int tag = 0);
    cmd_t c;
    c.cmd = cmd;
    c.rank = rank;
    c.bg = bg;
    c.ba = ba;
    c.addr = addr & 'h3ffff;
    c.tag = tag & 'h7f;
    c.src = 0;
    c.wait_cycles = 0;
    c.phase = -1;
    return c;
  endfunction

  function automatic cmd_t mk_wait(int n);
    cmd_t c = mk(`SCD_CMD_NOP, 0);
    c.wait_cycles = n;
    return c;
  endfunction

  function automatic cmd_t mk_mrs(int rank, int mr, int op, int tag = 0);
    return mk(`SCD_CMD_MRS, rank, (mr >> 2) & 1, mr & 3, op, tag);
  endfunction

  // --------------------------------------------------------------------------
  // Drive the inputs of the current clock
  // --------------------------------------------------------------------------
  task automatic drive_mnt();
    mnt_valid = '0;
    for (int s = 0; s < NMNT; s++) begin
      if (mq[s].size() > 0 && mq[s][0].wait_cycles == 0) begin
        mnt_valid[s] = 1'b1;
        mnt_cmd[s*`SCD_CMD_W+:`SCD_CMD_W] = mq[s][0].cmd;
        mnt_rank[s] = mq[s][0].rank[0];
        mnt_bg[s*`SCD_BG_W+:`SCD_BG_W] = mq[s][0].bg[1:0];
        mnt_ba[s*`SCD_BA_W+:`SCD_BA_W] = mq[s][0].ba[1:0];
        mnt_addr[s*`SCD_DRAM_ADDR_W+:`SCD_DRAM_ADDR_W] = mq[s][0].addr[17:0];
        mnt_tag[s*`SCD_TAG_W+:`SCD_TAG_W] = mq[s][0].tag[6:0];
      end
    end
  endtask

  task automatic clear_sched();
    cas_valid = 0;
    act_valid = 0;
    pre_valid = 0;
  endtask

  // random scheduler candidates from the driver's own view of the banks
  task automatic drive_sched_random();
    int tries;
    int b;
    int cb;
    int ab;
    clear_sched();
    if (!offer_sched) return;
    cb = -1;
    ab = -1;
    if ($urandom_range(99) < 70) begin
      for (tries = 0; tries < 8; tries++) begin
        b = $urandom_range(BANKS - 1);
        if (drv_open[b] && lock[b/(4*BPG)] == LOCK_NONE) begin
          cas_valid = 1;
          cas_write = $urandom_range(99) < 40;
          cas_ap    = $urandom_range(99) < 15;
          cas_rank  = b / (4 * BPG);
          cas_bg    = (b / BPG) % 4;
          cas_ba    = b % BPG;
          cas_col   = $urandom;
          cas_tag   = $urandom;
          cb        = b;
          break;
        end
      end
    end
    if ($urandom_range(99) < 50) begin
      for (tries = 0; tries < 8; tries++) begin
        b = $urandom_range(BANKS - 1);
        if (!drv_open[b] && b != cb && lock[b/(4*BPG)] == LOCK_NONE) begin
          act_valid = 1;
          act_rank  = b / (4 * BPG);
          act_bg    = (b / BPG) % 4;
          act_ba    = b % BPG;
          act_row   = $urandom;
          ab        = b;
          break;
        end
      end
    end
    if ($urandom_range(99) < 25) begin
      for (tries = 0; tries < 8; tries++) begin
        b = $urandom_range(BANKS - 1);
        if ($urandom_range(9) == 0 && cb >= 0) b = cb;
        if (drv_open[b] && b != ab && lock[b/(4*BPG)] == LOCK_NONE) begin
          pre_valid = 1;
          pre_rank  = b / (4 * BPG);
          pre_bg    = (b / BPG) % 4;
          pre_ba    = b % BPG;
          break;
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Decisions of the current clock
  // --------------------------------------------------------------------------
  // The hold acts on the record flags of the last clock. With two records
  // left, a read placed in either of the last two clocks holds the next.
  function automatic bit tag_hold();
    return hold_last;
  endfunction

  function automatic bit is_read(int cmd);
    return (cmd == `SCD_CMD_RD) || (cmd == `SCD_CMD_RDA);
  endfunction

  // first phase of the next slot clock at which the model allows a command
  function automatic int first_legal(int cmd, int r, int g, int ba, bit pda);
    longint base = 4 * (cyc + 1);
    if (is_read(cmd) && tag_hold()) return -1;
    for (int p = 0; p < NP; p++) begin
      if (tim.gear && (p % 2) != 0) continue;
      if (model.check(cmd, r, g, ba, pda, base + p, mpr[r]) == "") return p;
    end
    return -1;
  endfunction

  // The hints describe the clock after this one, from every command placed
  // up to the previous clock.
  function automatic bit legal_next_next(int cmd, int r, int g, int ba);
    longint base = 4 * (cyc + 2);
    for (int p = 0; p < NP; p++) begin
      if (tim.gear && (p % 2) != 0) continue;
      if (model.check(cmd, r, g, ba, 0, base + p, 0) == "") return 1;
    end
    return 0;
  endfunction

  task automatic check_hints();
    int r, g, ba;
    for (int b = 0; b < BANKS; b++) begin
      r  = b / (4 * BPG);
      g  = (b / BPG) % 4;
      ba = b % BPG;
      if (bank_open[b] != model.open[b]) fail($sformatf("bank_open[%0d] is %b", b, bank_open[b]));
      if (!model.r_cke[r] || mpr[r]) continue;
      hint_checks++;
      if (model.open[b]) begin
        if (bank_rd_ok[b] != legal_next_next(`SCD_CMD_RD, r, g, ba))
          fail($sformatf("bank_rd_ok[%0d] is %b", b, bank_rd_ok[b]));
        if (bank_wr_ok[b] != legal_next_next(`SCD_CMD_WR, r, g, ba))
          fail($sformatf("bank_wr_ok[%0d] is %b", b, bank_wr_ok[b]));
      end else begin
        if (bank_act_ok[b] != legal_next_next(`SCD_CMD_ACT, r, g, ba))
          fail($sformatf("bank_act_ok[%0d] is %b", b, bank_act_ok[b]));
      end
      if (bank_pre_ok[b] != legal_next_next(`SCD_CMD_PRE, r, g, ba))
        fail($sformatf("bank_pre_ok[%0d] is %b", b, bank_pre_ok[b]));

      // The scheduler picks a refused read again, so a rank shown without a
      // legal read must have none at any bank.
      if (rank_rd_none[r] && model.open[b] && first_legal(`SCD_CMD_RD, r, g, ba, 0) >= 0)
        fail($sformatf("rank_rd_none[%0d] with a legal read at bank %0d", r, b));
    end
  endtask

  task automatic sample ();
    int   n_sched;
    int   n_mnt;
    int   hint_b;
    cmd_t e;
    int   fl;
    n_sched = int'(cas_valid) + int'(act_valid) + int'(pre_valid);
    n_mnt   = $countones(mnt_valid);
    if (hint_on) check_hints();

    // scheduler column command
    if (cas_valid) begin
      e = mk(
          cas_write ? (cas_ap ? `SCD_CMD_WRA : `SCD_CMD_WR) : (cas_ap ? `SCD_CMD_RDA : `SCD_CMD_RD),
          cas_rank,
          cas_bg,
          cas_ba,
          int'(cas_col) << 3,
          cas_tag
      );
      e.addr = format_addr(e.cmd, e.addr);
      fl = first_legal(e.cmd, e.rank, e.bg, e.ba, 0);
      if (tight_on && n_sched == 1 && n_mnt == 0 && !dfi_hold && lock[e.rank] == LOCK_NONE) begin
        tight_checks++;
        if ((fl >= 0) != cas_accept)
          fail($sformatf(
               "%s accept %0d but model first legal phase %0d", cmd_name(e.cmd), cas_accept, fl));
        e.phase = fl;
      end
      if (cas_accept) begin
        expect_q.push_back(e);
        drv_open[bank_of(e.rank, e.bg, e.ba)] = !cas_ap;
      end else rejects++;
    end else if (cas_accept) fail("cas_accept without valid");

    if (act_valid) begin
      e  = mk(`SCD_CMD_ACT, act_rank, act_bg, act_ba, act_row);
      fl = first_legal(e.cmd, e.rank, e.bg, e.ba, 0);
      if (tight_on && n_sched == 1 && n_mnt == 0 && !dfi_hold && lock[e.rank] == LOCK_NONE) begin
        tight_checks++;
        if ((fl >= 0) != act_accept)
          fail($sformatf("ACT accept %0d but model first legal phase %0d", act_accept, fl));
        e.phase = fl;
      end
      if (act_accept) begin
        expect_q.push_back(e);
        drv_open[bank_of(e.rank, e.bg, e.ba)] = 1;
      end else rejects++;
    end else if (act_accept) fail("act_accept without valid");

    if (pre_valid) begin
      e  = mk(`SCD_CMD_PRE, pre_rank, pre_bg, pre_ba);
      fl = first_legal(e.cmd, e.rank, e.bg, e.ba, 0);
      if (tight_on && n_sched == 1 && n_mnt == 0 && !dfi_hold && lock[e.rank] == LOCK_NONE) begin
        tight_checks++;
        if ((fl >= 0) != pre_accept)
          fail($sformatf("PRE accept %0d but model first legal phase %0d", pre_accept, fl));
        e.phase = fl;
      end
      if (pre_accept) begin
        expect_q.push_back(e);
        drv_open[bank_of(e.rank, e.bg, e.ba)] = 0;
      end else rejects++;
    end else if (pre_accept) fail("pre_accept without valid");

    if (cas_accept && pre_accept && cas_rank == pre_rank && cas_bg == pre_bg && cas_ba == pre_ba)
      fail("CAS and PRE to one bank placed in one clock");

    // read record hold
    rd_now = cas_accept && !cas_write;
    for (int s = 0; s < NMNT; s++) if (mnt_ready[s] && is_read(mq[s][0].cmd)) rd_now = 1;
    if (tag_hold()) begin
      tag_holds++;
      if (cas_accept && !cas_write) fail("read placed while the read records are full");
      for (int s = 0; s < NMNT; s++)
      if (mnt_ready[s] && is_read(mq[s][0].cmd))
        fail($sformatf("mnt %0d read placed while the read records are full", s));
    end

    // maintenance
    if ($countones(mnt_ready) > 1) fail("more than one mnt_ready");
    for (int s = 0; s < NMNT; s++) begin
      if (mnt_ready[s] && !mnt_valid[s]) fail("mnt_ready without valid");
      if (mnt_valid[s]) begin
        e = mq[s][0];
        e.src = s + 1;
        if (tight_on && n_mnt == 1 && n_sched == 0 && !dfi_hold) begin
          fl = first_legal(e.cmd, e.rank, e.bg, e.ba, e.cmd == `SCD_CMD_MRS && e.tag[0]);
          tight_checks++;
          if ((fl >= 0) != mnt_ready[s])
            fail($sformatf(
                 "mnt %0d %s ready %0d but model first legal phase %0d",
                 s,
                 cmd_name(
                     e.cmd
                 ),
                 mnt_ready[s],
                 fl
                 ));
          e.phase = fl;
        end
        if (mnt_ready[s]) begin
          e.addr = format_addr(e.cmd, e.addr);
          expect_q.push_back(e);
          void'(mq[s].pop_front());
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Slot bus of the current clock: commands placed in the previous one
  // --------------------------------------------------------------------------
  task automatic check_slots();
    bit matched;
    longint ck;
    int c, r, g, ba, addr, src, tag;
    string why;
    if (slot_reset_n !== prev_reset_n) fail("slot_reset_n does not follow dram_reset_n");
    for (int p = 0; p < NP; p++) begin
      if (slot_valid[p]) begin
        c    = slot_cmd[p*`SCD_CMD_W+:`SCD_CMD_W];
        r    = slot_rank[p];
        g    = slot_bg[p*`SCD_BG_W+:`SCD_BG_W];
        ba   = slot_ba[p*`SCD_BA_W+:`SCD_BA_W];
        addr = slot_addr[p*`SCD_DRAM_ADDR_W+:`SCD_DRAM_ADDR_W];
        src  = slot_src[p*`SCD_SRC_W+:`SCD_SRC_W];
        tag  = slot_tag[p*`SCD_TAG_W+:`SCD_TAG_W];
        ck   = 4 * cyc + p;
        why  = model.check(c, r, g, ba, c == `SCD_CMD_MRS && tag[0], ck, mpr[r]);
        if (why != "")
          fail(
              $sformatf(
              "%s rank %0d bg %0d ba %0d at CK %0d phase %0d: %s", cmd_name(c), r, g, ba, ck, p, why
              ));
        model.commit(c, r, g, ba, c == `SCD_CMD_MRS && tag[0], ck);
        counts[c]++;
        last_ck[c] = ck;
        log_q.push_back(mk(c, r, g, ba, addr, tag));
        log_ck.push_back(ck);
        if (c == `SCD_CMD_MRS && g[0] == 0 && ba == 3) mpr[r] = addr[2];
        matched = 0;
        foreach (expect_q[i]) begin
          if (!matched && expect_q[i].cmd == c && expect_q[i].rank == r && expect_q[i].bg == g
              && expect_q[i].ba == ba && expect_q[i].addr == addr && expect_q[i].src == src
              && expect_q[i].tag == tag) begin
            if (expect_q[i].phase >= 0 && expect_q[i].phase != p)
              fail(
                  $sformatf(
                  "%s placed at phase %0d, first legal phase %0d", cmd_name(c), p, expect_q[i].phase
                  ));
            expect_q.delete(i);
            matched = 1;
          end
        end
        if (!matched) fail($sformatf("unexpected %s on slot phase %0d", cmd_name(c), p));

        // In gear-down a self-refresh exit leaves the rank in 1N mode, and
        // the initialization source enters gear-down again: MR3, tSYNC_GEAR
        // (tMOD + 4 CK) and the sync pulse.
        if (c == `SCD_CMD_SRX && tim.gear) begin
          lock[r] = `SCD_MNT_INIT;
          mq[`SCD_MNT_INIT].push_back(mk_mrs(r, 3, 'h8));
          mq[`SCD_MNT_INIT].push_back(mk_wait((tim.mod_t + 4 + 3) / 4 + 2));
          mq[`SCD_MNT_INIT].push_back(mk(`SCD_CMD_NOP, r));
        end

        // the driver's bank view follows maintenance commands
        if (src != `SCD_SRC_SCHED) begin
          if (c == `SCD_CMD_PREA) for (int k = 0; k < 4 * BPG; k++) drv_open[r*4*BPG+k] = 0;
          if (c == `SCD_CMD_PRE || c == `SCD_CMD_RDA || c == `SCD_CMD_WRA)
            drv_open[bank_of(r, g, ba)] = 0;
          if (c == `SCD_CMD_ACT) drv_open[bank_of(r, g, ba)] = 1;
        end
      end
      for (int rr = 0; rr < RANKS; rr++) begin
        if (slot_cke[p*RANKS+rr] !== (model.r_cke[rr] & prev_reset_n))
          fail($sformatf("slot_cke rank %0d phase %0d is %b", rr, p, slot_cke[p*RANKS+rr]));
      end
    end
    if (expect_q.size() != 0) begin
      fail($sformatf("%0d accepted commands missing from the slot bus", expect_q.size()));
      expect_q.delete();
    end
  endtask

  // One clock: sample the decisions, advance, check the slot bus. The work
  // runs in one process so that its body is elaborated once.
  logic [2:0] accepted;
  int tick_requests = 0;
  int ticks_done = 0;

  task automatic tick();
    tick_requests++;
    wait (ticks_done == tick_requests);
  endtask

  always begin
    wait (ticks_done != tick_requests);
    #1;
    sample ();
    prev_reset_n = dram_reset_n;
    accepted = {cas_accept, act_accept, pre_accept};
    hold_last = rst_n && (rd_tag_full || (rd_tag_one && (rd_now || rd_last)));
    rd_last = rd_now;
    @(posedge clk);
    cyc++;
    #1;

    // a taken request never stays on the inputs
    if (accepted[2]) cas_valid = 0;
    if (accepted[1]) act_valid = 0;
    if (accepted[0]) pre_valid = 0;
    drive_mnt();
    check_slots();
    for (int s = 0; s < NMNT; s++)
    if (mq[s].size() > 0 && mq[s][0].wait_cycles > 0) begin
      mq[s][0].wait_cycles--;
      if (mq[s][0].wait_cycles == 0) void'(mq[s].pop_front());
    end
    ticks_done++;
  end

  // --------------------------------------------------------------------------
  // Set-up
  // --------------------------------------------------------------------------
  task automatic set_tim(input string name, input int v);
    case (name)
      "RCD": cfg_tim[`SCD_TIM_RCD] = v;
      "RP": cfg_tim[`SCD_TIM_RP] = v;
      "RAS": cfg_tim[`SCD_TIM_RAS] = v;
      "RC": cfg_tim[`SCD_TIM_RC] = v;
      "RTP": cfg_tim[`SCD_TIM_RTP] = v;
      "WR": cfg_tim[`SCD_TIM_WR] = v;
      "CCD_S": cfg_tim[`SCD_TIM_CCD_S] = v;
      "CCD_L": cfg_tim[`SCD_TIM_CCD_L] = v;
      "RRD_S": cfg_tim[`SCD_TIM_RRD_S] = v;
      "RRD_L": cfg_tim[`SCD_TIM_RRD_L] = v;
      "WTR_S": cfg_tim[`SCD_TIM_WTR_S] = v;
      "WTR_L": cfg_tim[`SCD_TIM_WTR_L] = v;
      "FAW": cfg_tim[`SCD_TIM_FAW] = v;
      "RL": cfg_tim[`SCD_TIM_RL] = v;
      "WL": cfg_tim[`SCD_TIM_WL] = v;
      "PL": cfg_tim[`SCD_TIM_PL] = v;
      "RFC1": cfg_tim[`SCD_TIM_RFC1] = v;
      "RFC2": cfg_tim[`SCD_TIM_RFC2] = v;
      "RFC4": cfg_tim[`SCD_TIM_RFC4] = v;
      "XP": cfg_tim[`SCD_TIM_XP] = v;
      "CKE": cfg_tim[`SCD_TIM_CKE] = v;
      "CKESR": cfg_tim[`SCD_TIM_CKESR] = v;
      "MOD": cfg_tim[`SCD_TIM_MOD] = v;
      "XS": cfg_tim[`SCD_TIM_XS] = v;
      "XSDLL": cfg_tim[`SCD_TIM_XSDLL] = v;
      "ZQINIT": cfg_tim[`SCD_TIM_ZQINIT] = v;
      "ZQCS": cfg_tim[`SCD_TIM_ZQCS] = v;
      "XPR": cfg_tim[`SCD_TIM_XPR] = v;
      "MRD": cfg_tim[`SCD_TIM_MRD] = v;
      "RTW": cfg_tim[`SCD_TIM_RTW] = v;
      "R2R": cfg_tim[`SCD_TIM_R2R_RANK] = v;
      "W2W": cfg_tim[`SCD_TIM_W2W_RANK] = v;
      "W2R": cfg_tim[`SCD_TIM_W2R_RANK] = v;
      "WR_CRC_DM": cfg_tim[`SCD_TIM_WR_CRC_DM] = v;
      "WTR_S_CRC_DM": cfg_tim[`SCD_TIM_WTR_S_CRC_DM] = v;
      "WTR_L_CRC_DM": cfg_tim[`SCD_TIM_WTR_L_CRC_DM] = v;
      default: $fatal(1, "unknown timing %s", name);
    endcase
  endtask

  // Raises one field by a number of CK, at most to its largest value
  task automatic raise_tim(input string name, input int by);
    logic [`SCD_CFG_TIM_W-1:0] keep;
    logic [`SCD_CFG_TIM_W-1:0] field;
    int shift;
    longint value;
    longint top;
    keep  = cfg_tim;
    cfg_tim = '0;
    set_tim(name, -1);
    field = cfg_tim;
    cfg_tim = keep;
    shift = 0;
    while (!field[shift]) shift++;
    top   = (longint'(1) << $countones(field)) - 1;
    value = longint'((keep & field) >> shift) + by;
    if (value > top) value = top;
    set_tim(name, int'(value));
  endtask

  localparam int PROFILE_DDR4_3200 = 0;
  localparam int PROFILE_MIN = 1;
  localparam int PROFILE_MAX = 2;
  localparam int PROFILE_RANDOM = 3;
  localparam int PROFILE_SHORT_RC = 4;

  // DDR4-3200 22-22-22 in CK, 8 Gb x8
  task automatic load_profile(int profile);
    static
    string
    names[36] = '{
        "RCD",
        "RP",
        "RAS",
        "RC",
        "RTP",
        "WR",
        "CCD_S",
        "CCD_L",
        "RRD_S",
        "RRD_L",
        "WTR_S",
        "WTR_L",
        "FAW",
        "RL",
        "WL",
        "PL",
        "RFC1",
        "RFC2",
        "RFC4",
        "XP",
        "CKE",
        "CKESR",
        "MOD",
        "XS",
        "XSDLL",
        "ZQINIT",
        "ZQCS",
        "XPR",
        "MRD",
        "RTW",
        "R2R",
        "W2W",
        "W2R",
        "WR_CRC_DM",
        "WTR_S_CRC_DM",
        "WTR_L_CRC_DM"
    };
    static
    int
    typical[36] = '{
        22,
        22,
        52,
        74,
        12,
        24,
        4,
        8,
        4,
        8,
        4,
        12,
        34,
        22,
        20,
        0,
        560,
        416,
        288,
        10,
        8,
        9,
        24,
        576,
        1024,
        1024,
        128,
        576,
        8,
        8,
        2,
        2,
        2,
        30,
        10,
        18
    };
    static
    int
    large_set[36] = '{
        255,
        255,
        255,
        255,
        255,
        255,
        255,
        255,
        255,
        255,
        255,
        255,
        255,
        255,
        255,
        255,
        1500,
        1200,
        900,
        255,
        255,
        255,
        255,
        1600,
        1800,
        1400,
        900,
        1000,
        255,
        255,
        255,
        255,
        255,
        255,
        255,
        255
    };
    cfg_tim = '0;
    for (int i = 0; i < 36; i++) begin
      case (profile)
        PROFILE_DDR4_3200: set_tim(names[i], typical[i]);
        PROFILE_MIN:       set_tim(names[i], (i % 3 == 0) ? 0 : 1);
        PROFILE_MAX:       set_tim(names[i], large_set[i]);
        PROFILE_SHORT_RC:  set_tim(names[i], typical[i]);
        default:           set_tim(names[i], $urandom_range(typical[i] * 2, typical[i] / 3));
      endcase
    end

    // tRC one to four CK below tRAS + tRP, and a short tRTP, so that the
    // precharge of an RDA or WRA waits for tRAS
    if (profile == PROFILE_SHORT_RC) begin
      set_tim("RCD", 26);
      set_tim("RP", 25);
      set_tim("RAS", 56);
      set_tim("RC", 81 - $urandom_range(4, 1));
      set_tim("RTP", $urandom_range(8, 6));
    end
  endtask

  // RDLAT near RL. Often the ranks differ by R2R_RANK, so that a rank switch
  // from the later rank leaves no gap on the data bus.
  task automatic set_rdlat_random();
    int lat;
    int other;
    lat = int'(cfg_tim[`SCD_TIM_RL]) + $urandom_range(8);
    if (lat > 250) lat = 250;
    case ($urandom_range(
        2
    ))
      0: other = lat;
      1: other = lat - int'(cfg_tim[`SCD_TIM_R2R_RANK]);
      default: other = lat + $urandom_range(3);
    endcase
    if (other < 0) other = 0;
    if ($urandom_range(1)) begin
      cfg_dfi[`SCD_DFI_RDLAT_R0] = lat[7:0];
      cfg_dfi[`SCD_DFI_RDLAT_R1] = other[7:0];
    end else begin
      cfg_dfi[`SCD_DFI_RDLAT_R0] = other[7:0];
      cfg_dfi[`SCD_DFI_RDLAT_R1] = lat[7:0];
    end
  endtask

  task automatic do_reset();
    rst_n = 0;
    dram_reset_n = 0;
    dfi_hold = 0;
    rd_tag_full = 0;
    rd_tag_one = 0;
    rd_last = 0;
    hold_last = 0;
    clear_sched();
    mnt_valid = '0;
    mnt_ref_urgent = 0;
    for (int s = 0; s < NMNT; s++) mq[s].delete();
    expect_q.delete();
    for (int r = 0; r < RANKS; r++) begin
      lock[r] = LOCK_NONE;
      mpr[r]  = 0;
    end
    for (int b = 0; b < BANKS; b++) drv_open[b] = 0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1;
    tim = decode_tim(cfg_tim, cfg_feat, 1, cfg_dfi);
    model.t = tim;
    model.reset();
    prev_reset_n = 0;
    repeat (2) tick();
    dram_reset_n = 1;
    tick();
  endtask

  // wake both ranks with the initialization source
  task automatic wake_ranks();
    for (int r = 0; r < RANKS; r++) begin
      mq[`SCD_MNT_INIT].push_back(mk(`SCD_CMD_PDX, r));
    end
    run_mnt_only(200);
  endtask

  task automatic run_mnt_only(int limit);
    int n = 0;
    while (n < limit) begin
      bit busy = 0;
      for (int s = 0; s < NMNT; s++) if (mq[s].size() > 0) busy = 1;
      if (!busy) break;
      clear_sched();
      drive_mnt();
      tick();
      n++;
    end
    if (n >= limit) fail("maintenance queue did not drain");
  endtask

  task automatic idle(int n);
    repeat (n) begin
      clear_sched();
      drive_mnt();
      tick();
    end
  endtask

  // --------------------------------------------------------------------------
  // Random maintenance sequences
  // --------------------------------------------------------------------------
  int seq_src[RANKS];

  function automatic bit src_idle(int s);
    return mq[s].size() == 0;
  endfunction

  task automatic start_sequences();
    int r;
    int kind;
    r = $urandom_range(RANKS - 1);
    if (lock[r] != LOCK_NONE) return;
    if (src_idle(`SCD_MNT_REF) && $urandom_range(149) == 0) begin
      lock[r] = `SCD_MNT_REF;
      kind = $urandom_range(99);
      mnt_ref_urgent = $urandom_range(1);
      if (kind < 55) begin
        mq[`SCD_MNT_REF].push_back(mk(`SCD_CMD_PREA, r));
        mq[`SCD_MNT_REF].push_back(mk(`SCD_CMD_REF, r));
      end else if (kind < 70) begin
        mq[`SCD_MNT_REF].push_back(mk(`SCD_CMD_PREA, r));
        mq[`SCD_MNT_REF].push_back(mk(`SCD_CMD_ZQCS, r));
      end else if (kind < 85) begin
        mq[`SCD_MNT_REF].push_back(mk(`SCD_CMD_PDE, r));
        mq[`SCD_MNT_REF].push_back(mk_wait($urandom_range(30, 1)));
        mq[`SCD_MNT_REF].push_back(mk(`SCD_CMD_PDX, r));
      end else begin
        mq[`SCD_MNT_REF].push_back(mk(`SCD_CMD_PREA, r));
        mq[`SCD_MNT_REF].push_back(mk(`SCD_CMD_SRE, r));
        mq[`SCD_MNT_REF].push_back(mk_wait($urandom_range(30, 1)));
        mq[`SCD_MNT_REF].push_back(mk(`SCD_CMD_SRX, r));
      end
    end else if (src_idle(`SCD_MNT_DRIFT) && $urandom_range(399) == 0) begin
      lock[r] = `SCD_MNT_DRIFT;
      mq[`SCD_MNT_DRIFT].push_back(mk(`SCD_CMD_PREA, r));
      mq[`SCD_MNT_DRIFT].push_back(mk_mrs(r, 3, 'h4));
      for (int i = 0; i < 3; i++)
      mq[`SCD_MNT_DRIFT].push_back(mk(`SCD_CMD_RD, r, i, 0, 0, $urandom));
      mq[`SCD_MNT_DRIFT].push_back(mk_mrs(r, 3, 'h0));
    end else if (src_idle(`SCD_MNT_TRAIN) && $urandom_range(499) == 0) begin
      lock[r] = `SCD_MNT_TRAIN;
      mq[`SCD_MNT_TRAIN].push_back(mk(`SCD_CMD_PREA, r));
      if ($urandom_range(1)) begin
        mq[`SCD_MNT_TRAIN].push_back(mk_mrs(r, 1, 'h80));
        mq[`SCD_MNT_TRAIN].push_back(mk_wait($urandom_range(10, 1)));
        mq[`SCD_MNT_TRAIN].push_back(mk_mrs(r, 1, 'h00));
      end else begin
        mq[`SCD_MNT_TRAIN].push_back(mk(`SCD_CMD_ACT, r, 2, 1, $urandom));
        mq[`SCD_MNT_TRAIN].push_back(mk(`SCD_CMD_WR, r, 2, 1, $urandom & 'h3f8, 7));
        mq[`SCD_MNT_TRAIN].push_back(mk(`SCD_CMD_RDA, r, 2, 1, $urandom & 'h3f8, 9));
      end
    end else if (src_idle(`SCD_MNT_INIT) && $urandom_range(599) == 0) begin
      lock[r] = `SCD_MNT_INIT;
      mq[`SCD_MNT_INIT].push_back(mk(`SCD_CMD_PREA, r));
      if ($urandom_range(1)) begin
        mq[`SCD_MNT_INIT].push_back(mk_mrs(r, $urandom_range(5) == 3 ? 2 : 5, $urandom & 'h3ff0b));
      end else begin
        mq[`SCD_MNT_INIT].push_back(mk_mrs(r, 3, 'h10));
        mq[`SCD_MNT_INIT].push_back(mk_mrs(r, 6, $urandom & 'h3f, 1));
        mq[`SCD_MNT_INIT].push_back(mk_mrs(r, 3, 'h00, 1));
      end
    end else if (src_idle(`SCD_MNT_ERR) && $urandom_range(699) == 0) begin
      lock[r] = `SCD_MNT_ERR;
      mq[`SCD_MNT_ERR].push_back(mk(`SCD_CMD_PREA, r));
    end
  endtask

  task automatic release_locks();
    for (int r = 0; r < RANKS; r++)
      if (lock[r] != LOCK_NONE && mq[lock[r]].size() == 0) lock[r] = LOCK_NONE;
  endtask

  // --------------------------------------------------------------------------
  // Register apply
  // --------------------------------------------------------------------------
  // The apply of the register unit: no new traffic, a safe point of four
  // clocks with no timer running, the data bus idle and no maintenance
  // request, the load, and a placement hold in the clock after it. The
  // model checks every later command against the new values. The bank unit
  // may hold commands after the load for as long as the largest delay, so
  // the exact placement and hint checks pause for that long.
  int relax;
  int applies;
  bit relax_hint;

  task automatic wait_safe_point(input string what);
    int quiet;
    int n;
    offer_sched = 0;
    clear_sched();
    dfi_hold = 0;
    rd_tag_full = 0;
    rd_tag_one = 0;
    n = 0;
    quiet = 0;
    while (quiet < 4 && n < 60000) begin
      clear_sched();
      drive_mnt();
      #1;
      if (timers_idle && bus_idle && mnt_valid == '0) quiet++;
      else quiet = 0;
      tick();
      release_locks();
      n++;
    end
    if (n >= 60000) fail({what, ": no safe point"});
  endtask

  task automatic load_timings(input logic [`SCD_CFG_TIM_W-1:0] value);
    int most;
    int waits[$];
    cfg_tim = value;
    tim = decode_tim(cfg_tim, cfg_feat, 1, cfg_dfi);
    model.t = tim;
    if (relax == 0) relax_hint = hint_on;
    tight_on = 0;
    hint_on = 0;
    dfi_hold = 1;
    clear_sched();
    drive_mnt();
    tick();
    dfi_hold = 0;
    waits = '{tim.rc, tim.ras + tim.rp, tim.wl + tim.burst_wr + tim.wr + tim.rp, tim.faw,
              tim.wl + tim.burst_wr + tim.mod_t, tim.mod_t + 4, tim.rfc, tim.xs, tim.xsdll, tim.xp,
              tim.xpr, tim.zqinit, tim.zqcs, tim.cke, tim.ckesr, tim.rl + 5,
              tim.wl + tim.burst_wr + tim.w2r, tim.wl + tim.burst_wr + tim.wtr_l, 255};
    most = 0;
    foreach (waits[i]) if (waits[i] > most) most = waits[i];
    relax = most / 4 + 8;
    applies++;
    if ($test$plusargs("apply_trace")) $display("BPG%0d apply %0d loaded at cycle %0d", BPG, applies, cyc);
  endtask

  // exact checks again once every restarted timer has run out
  task automatic relax_step();
    if (relax > 0) begin
      relax--;
      if (relax == 0) begin
        tight_on = 1;
        hint_on  = relax_hint;
      end
    end
  endtask

  // Every field but RL and PL is set back to its profile value or raised by
  // 17 to 160 CK.
  task automatic apply_raise(input logic [`SCD_CFG_TIM_W-1:0] base);
    static
    string
    names[33] = '{
        "RCD",
        "RP",
        "RAS",
        "RC",
        "RTP",
        "WR",
        "CCD_S",
        "CCD_L",
        "RRD_S",
        "RRD_L",
        "WTR_S",
        "WTR_L",
        "FAW",
        "WL",
        "RFC1",
        "RFC2",
        "RFC4",
        "XP",
        "CKE",
        "CKESR",
        "MOD",
        "XS",
        "XSDLL",
        "ZQINIT",
        "ZQCS",
        "MRD",
        "RTW",
        "R2R",
        "W2W",
        "W2R",
        "WR_CRC_DM",
        "WTR_S_CRC_DM",
        "WTR_L_CRC_DM"
    };
    wait_safe_point("apply");
    cfg_tim = base;
    foreach (names[i]) if ($urandom_range(1)) raise_tim(names[i], $urandom_range(160, 17));
    load_timings(cfg_tim);
    offer_sched = 1;
  endtask

  // The minimal-build example: TIM0 0x4a341616 to 0xcd963738 after a PRE,
  // tRP 22 to 55 and tRC 74 to 205.
  task automatic test_apply_example();
    longint act0;
    longint pre0;
    longint act1;
    logic [`SCD_CFG_TIM_W-1:0] next;
    cfg_feat = '0;
    load_profile(PROFILE_DDR4_3200);
    cfg_tim[`SCD_TIM_RCD] = 8'h16;
    cfg_tim[`SCD_TIM_RP]  = 8'h16;
    cfg_tim[`SCD_TIM_RAS] = 8'h34;
    cfg_tim[`SCD_TIM_RC]  = 8'h4a;
    do_reset();
    tight_on = 1;
    wake_ranks();
    idle(4);
    offer_act(0, 0, 0, 'h123);
    until_accepted("apply example: ACT");
    offer_pre(0, 0, 0);
    until_accepted("apply example: PRE");
    idle(2);
    act0 = last_ck[`SCD_CMD_ACT];
    pre0 = last_ck[`SCD_CMD_PRE];
    wait_safe_point("apply example");
    next = cfg_tim;
    next[`SCD_TIM_RCD] = 8'h38;
    next[`SCD_TIM_RP]  = 8'h37;
    next[`SCD_TIM_RAS] = 8'h96;
    next[`SCD_TIM_RC]  = 8'hcd;
    load_timings(next);
    offer_act(0, 0, 0, 'h124);
    until_accepted("apply example: ACT after the load");
    idle(2);
    act1 = last_ck[`SCD_CMD_ACT];
    if (act1 - pre0 < 55 || act1 - act0 < 205)
      fail($sformatf("apply example: ACT %0d CK after the PRE and %0d after the ACT, tRP 55 tRC 205",
                     act1 - pre0, act1 - act0));
    $display("BPG%0d apply example: ACT %0d CK after the PRE and %0d CK after the ACT", BPG,
             act1 - pre0, act1 - act0);
    offer_pre(0, 0, 0);
    until_accepted("apply example: PRE after the load");
    while (relax > 0) begin
      idle(1);
      relax_step();
    end
  endtask

  // --------------------------------------------------------------------------
  // Random run
  // --------------------------------------------------------------------------
  task automatic random_run(input string name, input int profile, input bit gear, input bit crc,
                            input int fgr, input int cycles, input bit dm = 0,
                            input int apply_every = 0);
    int count0[16];
    int min_count;
    logic [`SCD_CFG_TIM_W-1:0] base;
    cfg_feat = '0;
    par_win = 8'd11;
    cfg_feat[`SCD_FEAT_GEAR_DOWN] = gear;
    cfg_feat[`SCD_FEAT_WCRC] = crc;
    cfg_feat[`SCD_FEAT_DM] = dm;
    cfg_feat[`SCD_FEAT_FGR] = fgr[1:0];
    load_profile(profile);
    set_rdlat_random();
    do_reset();
    count0 = counts;
    min_count = (profile == PROFILE_MAX) ? 3 : 20;
    tight_on = 1;

    // initialization: exits, mode registers in order, calibration
    for (int r = 0; r < RANKS; r++) mq[`SCD_MNT_INIT].push_back(mk(`SCD_CMD_PDX, r));
    for (int r = 0; r < RANKS; r++) begin
      mq[`SCD_MNT_INIT].push_back(mk_mrs(r, 3, 'h0));
      mq[`SCD_MNT_INIT].push_back(mk_mrs(r, 6, 'h1a));
      mq[`SCD_MNT_INIT].push_back(mk_mrs(r, 5, 'h400));
      mq[`SCD_MNT_INIT].push_back(mk_mrs(r, 4, 'h0));
      mq[`SCD_MNT_INIT].push_back(mk_mrs(r, 2, 'h28));
      mq[`SCD_MNT_INIT].push_back(mk_mrs(r, 1, 'h1));
      mq[`SCD_MNT_INIT].push_back(mk_mrs(r, 0, 'h1234));
      mq[`SCD_MNT_INIT].push_back(mk(`SCD_CMD_ZQCL, r));
    end
    run_mnt_only(40000);

    offer_sched = 1;
    base = cfg_tim;
    for (int n = 0; n < cycles; n++) begin
      if (apply_every > 0 && n % apply_every == apply_every - 1) apply_raise(base);
      relax_step();
      start_sequences();
      drive_sched_random();
      drive_mnt();
      dfi_hold = ($urandom_range(199) == 0);
      rd_tag_full = ($urandom_range(49) == 0);
      rd_tag_one = ($urandom_range(9) == 0);
      tick();
      release_locks();
    end
    dfi_hold = 0;
    rd_tag_full = 0;
    rd_tag_one = 0;
    offer_sched = 0;
    while (relax > 0) begin
      idle(1);
      relax_step();
    end

    // drain
    for (int n = 0; n < 60000; n++) begin
      bit busy = 0;
      for (int s = 0; s < NMNT; s++) if (mq[s].size() > 0) busy = 1;
      if (!busy) break;
      clear_sched();
      drive_mnt();
      tick();
      release_locks();
    end
    for (int s = 0; s < NMNT; s++)
      if (mq[s].size() > 0) fail($sformatf("%s: source %0d stuck", name, s));
    idle(700);
    if (!bus_idle) fail($sformatf("%s: bus_idle low after the drain", name));

    $display(
        "BPG%0d %-12s ACT %0d RD %0d RDA %0d WR %0d WRA %0d PRE %0d PREA %0d REF %0d MRS %0d SRE %0d PDE %0d rejects %0d",
        BPG, name, counts[`SCD_CMD_ACT] - count0[`SCD_CMD_ACT],
        counts[`SCD_CMD_RD] - count0[`SCD_CMD_RD], counts[`SCD_CMD_RDA] - count0[`SCD_CMD_RDA],
        counts[`SCD_CMD_WR] - count0[`SCD_CMD_WR], counts[`SCD_CMD_WRA] - count0[`SCD_CMD_WRA],
        counts[`SCD_CMD_PRE] - count0[`SCD_CMD_PRE], counts[`SCD_CMD_PREA] - count0[`SCD_CMD_PREA],
        counts[`SCD_CMD_REF] - count0[`SCD_CMD_REF], counts[`SCD_CMD_MRS] - count0[`SCD_CMD_MRS],
        counts[`SCD_CMD_SRE] - count0[`SCD_CMD_SRE], counts[`SCD_CMD_PDE] - count0[`SCD_CMD_PDE],
        rejects);
    if (counts[`SCD_CMD_ACT] - count0[`SCD_CMD_ACT] < min_count
        || counts[`SCD_CMD_RD] - count0[`SCD_CMD_RD] < min_count
        || counts[`SCD_CMD_WR] - count0[`SCD_CMD_WR] < min_count
        || counts[`SCD_CMD_REF] - count0[`SCD_CMD_REF] < 1)
      fail($sformatf("%s: too little traffic placed", name));
  endtask

  // --------------------------------------------------------------------------
  // Directed tests
  // --------------------------------------------------------------------------
  task automatic expect_decisions(input string what, input bit cas_e, input bit act_e,
                                  input bit pre_e, input logic [NMNT-1:0] ready_e);
    #1;
    if (cas_accept !== cas_e || act_accept !== act_e || pre_accept !== pre_e || mnt_ready !== ready_e)
      fail($sformatf(
           "%s: accepts cas %b act %b pre %b ready %b, expected %b %b %b %b",
           what,
           cas_accept,
           act_accept,
           pre_accept,
           mnt_ready,
           cas_e,
           act_e,
           pre_e,
           ready_e
           ));
  endtask

  function automatic longint find_ck(int cmd, int bg, int from);
    for (int i = from; i < log_q.size(); i++)
    if (log_q[i].cmd == cmd && log_q[i].bg == bg) return log_ck[i];
    return NEVER;
  endfunction

  task automatic offer_cas(bit write, int r, int g, int ba, int tag, bit ap = 0);
    cas_valid = 1;
    cas_write = write;
    cas_ap    = ap;
    cas_rank  = r;
    cas_bg    = g;
    cas_ba    = ba;
    cas_col   = tag;
    cas_tag   = tag;
  endtask

  task automatic offer_act(int r, int g, int ba, int row);
    act_valid = 1;
    act_rank  = r;
    act_bg    = g;
    act_ba    = ba;
    act_row   = row;
  endtask

  task automatic offer_pre(int r, int g, int ba);
    pre_valid = 1;
    pre_rank  = r;
    pre_bg    = g;
    pre_ba    = ba;
  endtask

  // DDR4-1600 10-10-10: ACT at CK 0 and 4, RD at CK 10 and 14
  task automatic test_interleave();
    int start;
    longint c0;
    bit rd_done[2];
    int n;
    cfg_feat = '0;
    load_profile(PROFILE_MIN);
    set_tim("RCD", 10);
    set_tim("RP", 10);
    set_tim("RL", 10);
    set_tim("WL", 9);
    set_tim("RRD_S", 4);
    set_tim("RRD_L", 5);
    set_tim("CCD_S", 4);
    set_tim("CCD_L", 5);
    set_tim("RAS", 28);
    set_tim("RC", 38);
    set_tim("FAW", 20);
    set_tim("XPR", 0);
    do_reset();
    tight_on = 1;
    wake_ranks();
    idle(4);
    start = log_q.size();

    clear_sched();
    offer_act(0, 0, 0, 'h100);
    tick();
    clear_sched();
    offer_act(0, 1, 0, 'h200);
    offer_cas(0, 0, 0, 0, 1);
    tick();
    rd_done = '{0, 0};
    n = 0;
    while (!(rd_done[0] && rd_done[1]) && n < 20) begin
      clear_sched();
      if (!rd_done[0]) offer_cas(0, 0, 0, 0, 1);
      else offer_cas(0, 0, 1, 0, 2);
      #1;
      if (cas_accept) begin
        if (!rd_done[0]) rd_done[0] = 1;
        else rd_done[1] = 1;
      end
      tick();
      n++;
    end
    idle(2);
    c0 = find_ck(`SCD_CMD_ACT, 0, start);
    if (c0 == NEVER || (c0 % 4) != 0) fail("interleave: first ACT not at phase 0");
    if (find_ck(`SCD_CMD_ACT, 1, start) != c0 + 4) fail("interleave: second ACT not at CK 4");
    if (find_ck(`SCD_CMD_RD, 0, start) != c0 + 10) fail("interleave: first RD not at CK 10");
    if (find_ck(`SCD_CMD_RD, 1, start) != c0 + 14) fail("interleave: second RD not at CK 14");
    $display("BPG%0d interleave   ACT %0d %0d RD %0d %0d (CK from the first ACT)", BPG, 0, find_ck(
             `SCD_CMD_ACT, 1, start) - c0, find_ck(`SCD_CMD_RD, 0, start) - c0, find_ck(
             `SCD_CMD_RD, 1, start) - c0);

    // hit and conflict to one bank in one clock: the CAS wins
    idle(12);
    clear_sched();
    offer_cas(0, 0, 0, 0, 5);
    offer_pre(0, 0, 0);
    expect_decisions("hit and conflict", 1, 0, 0, '0);
    tick();
    clear_sched();
    offer_pre(0, 0, 0);
    idle_until_pre();

  endtask

  task automatic until_accepted(input string what);
    int n = 0;
    forever begin
      #1;
      if ((cas_valid && cas_accept) || (act_valid && act_accept) || (pre_valid && pre_accept)
          || n > 600)
        break;
      tick();
      n++;
    end
    if (n > 600) fail({what, ": never accepted"});
    tick();
    clear_sched();
  endtask

  task automatic idle_until_pre();
    int n = 0;
    while (n < 40) begin
      #1;
      if (pre_accept) break;
      tick();
      n++;
    end
    if (n >= 40) fail("PRE never accepted");
    tick();
    clear_sched();
  endtask

  // maintenance command to a rank keeps scheduler commands of that rank out
  task automatic test_exclusion();
    idle(40);
    clear_sched();
    offer_act(0, 2, 0, 'h11);
    offer_act(1, 2, 0, 'h12);
    tick();
    clear_sched();
    offer_act(1, 3, 0, 'h13);
    tick();
    idle(20);
    mq[`SCD_MNT_INIT].push_back(mk(`SCD_CMD_PRE, 0, 2, 1));
    drive_mnt();
    offer_cas(0, 0, 1, 0, 8);
    offer_act(1, 0, 1, 'h22);
    expect_decisions("exclusion", 0, 1, 0, 5'b00010);
    tick();
    clear_sched();
    idle(20);

    // non-urgent refresh yields to a scheduler command of its rank
    mnt_ref_urgent = 0;
    mq[`SCD_MNT_REF].push_back(mk(`SCD_CMD_PRE, 1, 3, 1));
    drive_mnt();
    offer_act(1, 1, 1, 'h33);
    expect_decisions("non-urgent refresh", 0, 1, 0, 5'b00000);
    tick();
    clear_sched();
    drive_mnt();
    offer_pre(1, 0, 1);
    mnt_ref_urgent = 1;
    expect_decisions("urgent refresh", 0, 0, 0, 5'b00100);
    tick();
    clear_sched();
    mnt_ref_urgent = 0;
    idle(20);
  endtask

  // maintenance priority: error, init, urgent refresh, training, drift
  task automatic test_priority(bit urgent);
    logic [NMNT-1:0] order[5];
    tight_on = 0;
    mnt_ref_urgent = urgent;
    for (int s = 0; s < NMNT; s++) mq[s].push_back(mk(`SCD_CMD_PRE, 0, 3, s % BPG));
    if (urgent) order = '{5'b00001, 5'b00010, 5'b00100, 5'b01000, 5'b10000};
    else order = '{5'b00001, 5'b00010, 5'b01000, 5'b10000, 5'b00100};
    for (int i = 0; i < 5; i++) begin
      clear_sched();
      drive_mnt();
      expect_decisions($sformatf("priority step %0d urgent %0d", i, urgent), 0, 0, 0, order[i]);
      tick();
    end
    mnt_ref_urgent = 0;
    tight_on = 1;
    idle(10);
  endtask

  // power-down and self-refresh entry and exit
  task automatic test_power();
    longint t0;
    cfg_feat = '0;
    load_profile(PROFILE_DDR4_3200);
    set_tim("CKE", 6);
    set_tim("XP", 9);
    set_tim("CKESR", 11);
    set_tim("XS", 40);
    set_tim("XSDLL", 101);
    set_tim("XPR", 17);
    do_reset();
    tight_on = 1;
    wake_ranks();
    if (last_ck[`SCD_CMD_PDX] < 0) fail("power: no PDX after reset");

    // the first command after the reset exit waits tXPR
    clear_sched();
    offer_act(0, 0, 0, 'h1);
    until_accepted("ACT");
    idle(30);

    // power-down with a bank open, and an ACT waiting through it
    mq[`SCD_MNT_REF].push_back(mk(`SCD_CMD_PDE, 0));
    run_mnt_only(100);
    mq[`SCD_MNT_REF].push_back(mk(`SCD_CMD_PDX, 0));
    drive_mnt();
    clear_sched();
    offer_act(0, 1, 0, 'h2);
    until_accepted("ACT after power-down");
    idle(2);
    if (last_ck[`SCD_CMD_PDX] - last_ck[`SCD_CMD_PDE] != 6) fail("power: PDX not at tCKE");
    if (last_ck[`SCD_CMD_ACT] - last_ck[`SCD_CMD_PDX] != 9)
      fail($sformatf(
           "power: ACT %0d CK after PDX, tXP 9", last_ck[`SCD_CMD_ACT] - last_ck[`SCD_CMD_PDX]));

    // self-refresh
    idle(80);
    mq[`SCD_MNT_REF].push_back(mk(`SCD_CMD_PREA, 0));
    mq[`SCD_MNT_REF].push_back(mk(`SCD_CMD_SRE, 0));
    mq[`SCD_MNT_REF].push_back(mk(`SCD_CMD_SRX, 0));
    run_mnt_only(400);
    if (last_ck[`SCD_CMD_SRX] - last_ck[`SCD_CMD_SRE] != 11) fail("power: SRX not at tCKESR");
    t0 = last_ck[`SCD_CMD_SRX];
    offer_act(0, 2, 0, 'h3);
    until_accepted("ACT");
    if (last_ck[`SCD_CMD_ACT] - t0 != 40) fail("power: ACT not at tXS");
    idle(10);
    offer_cas(0, 0, 2, 0, 9);
    until_accepted("RD");
    if (last_ck[`SCD_CMD_RD] - t0 < 101 || last_ck[`SCD_CMD_RD] - t0 > 104)
      fail($sformatf("power: RD %0d CK after SRX, tXSDLL 101", last_ck[`SCD_CMD_RD] - t0));
    idle(10);
  endtask

  // Gear-down entry (JESD79-4, Gear-down Mode). The sync pulse is a NOP of
  // the initialization source on an even CK, and every later command of its
  // rank waits tCMD_GEAR (tMOD + 4), a read tDLLK (tXSDLL). After a self-refresh
  // exit only the initialization source reaches the rank until its sync
  // pulse.
  task automatic test_gear_entry();
    longint sync_ck;
    longint t0;
    int n;
    int waited;
    int syncs;
    cfg_feat = '0;
    cfg_feat[`SCD_FEAT_GEAR_DOWN] = 1;
    syncs = counts[`SCD_CMD_NOP];
    load_profile(PROFILE_DDR4_3200);
    set_tim("MOD", 24);
    set_tim("CKESR", 11);
    set_tim("XS", 40);
    set_tim("XSDLL", 101);
    do_reset();
    tight_on = 1;
    wake_ranks();
    if (rank_gear_wait != '0) fail("gear: rank waits for its entry after the DRAM reset");

    // power-up: MR3, the sync pulse after tSYNC_GEAR, then MR6 at tCMD_GEAR
    mq[`SCD_MNT_INIT].push_back(mk_mrs(0, 3, 'h8));
    mq[`SCD_MNT_INIT].push_back(mk_wait(9));
    mq[`SCD_MNT_INIT].push_back(mk(`SCD_CMD_NOP, 0));
    mq[`SCD_MNT_INIT].push_back(mk_mrs(0, 6, 'h0));
    run_mnt_only(200);
    sync_ck = last_ck[`SCD_CMD_NOP];
    if (counts[`SCD_CMD_NOP] != syncs + 1) fail("gear: sync pulse not placed");
    else if (sync_ck % 2 != 0) fail($sformatf("gear: sync pulse at odd CK %0d", sync_ck));
    if (last_ck[`SCD_CMD_MRS] - sync_ck != 28)
      fail($sformatf("gear: MRS %0d CK after the sync pulse, tCMD_GEAR 28",
                     last_ck[`SCD_CMD_MRS] - sync_ck));

    // a read waits tXSDLL after the sync pulse
    clear_sched();
    offer_act(0, 0, 0, 'h1);
    until_accepted("gear: ACT");
    offer_cas(0, 0, 0, 0, 9);
    until_accepted("gear: RD");
    if (last_ck[`SCD_CMD_RD] - sync_ck < 101 || last_ck[`SCD_CMD_RD] - sync_ck > 104)
      fail($sformatf("gear: RD %0d CK after the sync pulse, tXSDLL 101",
                     last_ck[`SCD_CMD_RD] - sync_ck));
    idle(40);

    // Self-refresh: after the exit, REF and the scheduler wait for the
    // entry, which the slot check queues on the initialization source.
    mq[`SCD_MNT_REF].push_back(mk(`SCD_CMD_PREA, 0));
    mq[`SCD_MNT_REF].push_back(mk(`SCD_CMD_SRE, 0));
    mq[`SCD_MNT_REF].push_back(mk(`SCD_CMD_SRX, 0));
    mq[`SCD_MNT_REF].push_back(mk(`SCD_CMD_REF, 0));
    mnt_ref_urgent = 1;
    tight_on = 0;
    n = 0;
    waited = 0;
    while ((mq[`SCD_MNT_REF].size() > 0 || mq[`SCD_MNT_INIT].size() > 0) && n < 800) begin
      clear_sched();
      if (rank_gear_wait[0]) offer_act(0, 1, 0, 'h5);
      drive_mnt();
      #1;
      if (rank_gear_wait[0]) begin
        waited++;
        if (mnt_ready[`SCD_MNT_REF]) fail("gear: REF placed before the sync pulse");
        if (act_accept) fail("gear: scheduler ACT placed before the sync pulse");
      end
      tick();
      n++;
    end
    clear_sched();
    if (waited == 0) fail("gear: rank did not wait for its entry after SRX");
    t0 = last_ck[`SCD_CMD_SRX];
    if (last_ck[`SCD_CMD_MRS] - t0 != 40)
      fail($sformatf("gear: MR3 %0d CK after SRX, tXS 40", last_ck[`SCD_CMD_MRS] - t0));
    sync_ck = last_ck[`SCD_CMD_NOP];
    if (counts[`SCD_CMD_NOP] != syncs + 2) fail("gear: no sync pulse after SRX");
    if (rank_gear_wait != '0) fail("gear: rank still waits after its sync pulse");
    run_mnt_only(400);
    if (last_ck[`SCD_CMD_REF] - sync_ck != 28)
      fail($sformatf("gear: REF %0d CK after the sync pulse, tCMD_GEAR 28",
                     last_ck[`SCD_CMD_REF] - sync_ck));
    mnt_ref_urgent = 0;
    tight_on = 1;
    idle(10);
  endtask

  // only the owner places commands on a rank in MPR mode
  task automatic test_owner();
    int n;
    mq[`SCD_MNT_DRIFT].push_back(mk(`SCD_CMD_PREA, 1));
    mq[`SCD_MNT_DRIFT].push_back(mk_mrs(1, 3, 'h4));
    run_mnt_only(200);
    mq[`SCD_MNT_DRIFT].push_back(mk_wait(30));
    mq[`SCD_MNT_DRIFT].push_back(mk(`SCD_CMD_RD, 1, 0, 0, 0, 3));
    mq[`SCD_MNT_DRIFT].push_back(mk_mrs(1, 3, 'h0));
    mq[`SCD_MNT_REF].push_back(mk(`SCD_CMD_REF, 1));
    mnt_ref_urgent = 1;
    tight_on = 0;
    n = 0;
    while (mq[`SCD_MNT_DRIFT].size() > 0 && n < 400) begin
      clear_sched();
      offer_act(1, 1, 0, 'h5);
      drive_mnt();
      #1;
      if (mnt_ready[`SCD_MNT_REF]) fail("owner: REF placed on a rank in MPR mode");
      if (act_accept) fail("owner: scheduler ACT placed on a rank in MPR mode");
      tick();
      n++;
    end
    clear_sched();
    run_mnt_only(400);
    mnt_ref_urgent = 0;
    tight_on = 1;
    idle(10);
  endtask

  // With CA parity on, an MPR exit of drift holds every ACT of its rank for
  // PAR_WIN + 5 clocks after the MRS is placed.
  task automatic test_exit_hold();
    int n;
    cfg_feat[`SCD_FEAT_CAPAR] = 1;
    mq[`SCD_MNT_DRIFT].push_back(mk(`SCD_CMD_PREA, 1));
    mq[`SCD_MNT_DRIFT].push_back(mk_mrs(1, 3, 'h4));
    mq[`SCD_MNT_DRIFT].push_back(mk_wait(30));
    mq[`SCD_MNT_DRIFT].push_back(mk_mrs(1, 3, 'h0));
    run_mnt_only(400);
    tight_on = 0;
    n = 0;
    clear_sched();
    offer_act(1, 1, 0, 'h5);
    forever begin
      #1;
      if (act_accept || n > 600) break;
      tick();
      n++;
    end
    tick();
    clear_sched();
    if (n < par_win + 5 || n > par_win + 6)
      fail($sformatf(
           "exit hold: ACT accepted %0d clocks after the MPR exit, PAR_WIN %0d", n, par_win));
    offer_pre(1, 1, 0);
    until_accepted("exit hold: PRE");
    cfg_feat[`SCD_FEAT_CAPAR] = 0;
    tight_on = 1;
    idle(10);
  endtask

  // --------------------------------------------------------------------------
  // Read runs
  // --------------------------------------------------------------------------
  task automatic open_groups(int r);
    for (int g = 0; g < 4; g++) begin
      clear_sched();
      offer_act(r, g, 0, 'h40 + g);
      until_accepted("read runs: ACT");
    end
  endtask

  // Offers each read of the list from the clock after the last one was
  // taken, and checks the CK between consecutive reads on the slot bus.
  task automatic read_stream(input string what, input int rank_seq[$], input int gaps[$]);
    int     start;
    int     got;
    int     n;
    int     bad;
    longint ck    [$];
    start = log_q.size();
    got = 0;
    n = 0;
    while (got < rank_seq.size() && n < 4000) begin
      clear_sched();
      offer_cas(0, rank_seq[got], got % 4, 0, got);
      #1;
      if (cas_accept) got++;
      tick();
      n++;
    end
    clear_sched();
    idle(2);
    for (int i = start; i < log_q.size(); i++)
      if (log_q[i].cmd == `SCD_CMD_RD) ck.push_back(log_ck[i]);
    if (ck.size() != rank_seq.size()) begin
      fail($sformatf("%s: %0d of %0d reads placed", what, ck.size(), rank_seq.size()));
      return;
    end
    bad = 0;
    for (int i = 1; i < ck.size(); i++) begin
      if (ck[i] - ck[i-1] != gaps[i]) begin
        bad++;
        fail($sformatf(
             "%s: read %0d %0d CK after read %0d, expected %0d",
             what,
             i,
             ck[i] - ck[i-1],
             i - 1,
             gaps[i]
             ));
      end
    end
    $display(
        "BPG%0d read runs   %-10s %0d reads, first at phase %0d, last at phase %0d, %0d gaps wrong",
        BPG, what, ck.size(), ck[0] % 4, ck[ck.size()-1] % 4, bad);
  endtask

  // Reads one CK apart on the data bus form a run of at most RD_RUN reads,
  // after which the next burst starts one CK late, or two in gear-down,
  // where commands take even CK only.
  task automatic test_read_runs();
    int seq [$];
    int gaps[$];
    int run;
    int r2r;
    run = `SCD_RD_RUN;

    // one rank, 1N: the gap moves the stream one phase on per run
    cfg_feat = '0;
    load_profile(PROFILE_DDR4_3200);
    cfg_dfi[`SCD_DFI_RDLAT_R0] = 8'd24;
    cfg_dfi[`SCD_DFI_RDLAT_R1] = 8'd22;
    r2r = cfg_tim[`SCD_TIM_R2R_RANK];
    do_reset();
    tight_on = 1;
    wake_ranks();
    open_groups(0);
    open_groups(1);
    for (int i = 0; i < 4 * run - 8; i++) begin
      seq.push_back(0);
      gaps.push_back((i > 0 && i % run == 0) ? 5 : 4);
    end
    read_stream("one rank", seq, gaps);
    idle(10);

    // RDLAT of rank 0 is R2R_RANK above rank 1, so a switch to rank 1 keeps
    // the run and the reads of both ranks count
    seq.delete();
    gaps.delete();
    for (int i = 0; i < run + 4; i++) begin
      seq.push_back(i < run / 2 ? 0 : 1);
      if (i == run / 2) gaps.push_back(4 + r2r);
      else gaps.push_back((i > 0 && i % run == 0) ? 5 : 4);
    end
    read_stream("two ranks", seq, gaps);
    idle(10);

    // gear-down
    cfg_feat[`SCD_FEAT_GEAR_DOWN] = 1;
    do_reset();
    wake_ranks();
    open_groups(0);
    seq.delete();
    gaps.delete();
    for (int i = 0; i < 2 * run + 2; i++) begin
      seq.push_back(0);
      gaps.push_back((i > 0 && i % run == 0) ? 6 : 4);
    end
    read_stream("gear-down", seq, gaps);
    cfg_feat = '0;
    idle(10);
  endtask

  // --------------------------------------------------------------------------
  // Read record hold
  // --------------------------------------------------------------------------
  // Offers a read to the four bank groups of rank 0 in turn for a number of
  // clocks and returns the clocks in which one was placed.
  task automatic offer_reads(input int clocks, output bit taken[$]);
    taken.delete();
    for (int n = 0; n < clocks; n++) begin
      clear_sched();
      offer_cas(0, 0, n % 4, 0, n);
      #1;
      taken.push_back(cas_accept);
      tick();
    end
    clear_sched();
  endtask

  task automatic test_read_records();
    bit taken[$];
    int count;
    int pairs;
    cfg_feat = '0;
    load_profile(PROFILE_DDR4_3200);
    do_reset();
    tight_on = 1;
    wake_ranks();
    open_groups(0);
    idle(10);

    // At most one record free. The flag acts from the next clock, after
    // which neither the scheduler nor a maintenance source reads.
    rd_tag_full = 1;
    offer_reads(12, taken);
    if (!taken[0]) fail("read records full: the flag held a read in its own clock");
    for (int i = 1; i < 12; i++)
    if (taken[i]) fail($sformatf("read records full: a read was placed in clock %0d", i));
    mq[`SCD_MNT_DRIFT].push_back(mk(`SCD_CMD_RD, 0, 1, 0, 'h10, 3));
    idle(12);
    if (mq[`SCD_MNT_DRIFT].size() != 1) fail("read records full: a maintenance read was placed");
    rd_tag_full = 0;
    run_mnt_only(50);
    idle(10);

    // Two records free: no read in the two clocks after a read
    rd_tag_one = 1;
    offer_reads(24, taken);
    count = 0;
    pairs = 0;
    foreach (taken[i]) begin
      if (taken[i]) count++;
      if (i > 0 && taken[i] && taken[i-1]) pairs++;
      if (i > 1 && taken[i] && taken[i-2]) pairs++;
    end
    if (pairs != 0) fail($sformatf("two read records: %0d reads within two clocks", pairs));
    if (count < 7) fail($sformatf("two read records: only %0d of 24 clocks placed a read", count));
    rd_tag_one = 0;
    idle(10);

    // records free: reads in every clock
    offer_reads(24, taken);
    count = 0;
    foreach (taken[i]) if (taken[i]) count++;
    if (count < 20) fail($sformatf("records free: only %0d of 24 clocks placed a read", count));
    idle(10);
    $display("BPG%0d read records: hold with one record, two records and free records checked", BPG);
  endtask

  // --------------------------------------------------------------------------
  // Read spacing with a scheduler pick
  // --------------------------------------------------------------------------
  // Shows three reads as the scheduler does. A read is picked one clock
  // before it is shown, oldest first, from the bank hints of the pick clock.
  // The pick skips the other reads of the bank group on show, and the read
  // on show itself unless rank_rd_none shows that it cannot be placed. The
  // first two reads share bank group 0 of rank 0, and the third reaches the
  // queue in the clock the second is first shown.
  task automatic sched_reads(input int r2, output longint ck[3]);
    int     rank     [3];
    int     group    [3];
    bit     done     [3];
    bit     pending  [3];
    int     shown;
    int     pick;
    int     n;
    int     start;
    bit     skip;
    rank  = '{0, 0, r2};
    group = '{0, 0, 1};
    done  = '{0, 0, 0};
    pending = '{1, 1, 0};
    ck = '{NEVER, NEVER, NEVER};
    start = log_q.size();
    shown = 0;
    n = 0;
    while (!(done[0] && done[1] && done[2]) && n < 200) begin
      clear_sched();
      if (shown >= 0) offer_cas(0, rank[shown], group[shown], 0, 16 + shown);
      if (shown == 1) pending[2] = 1;
      #1;
      if (shown >= 0 && cas_accept) done[shown] = 1;
      pick = -1;
      for (int i = 0; i < 3; i++) begin
        if (pick >= 0 || !pending[i] || done[i]) continue;
        skip = 0;
        if (shown >= 0) begin
          if (i == shown) skip = !rank_rd_none[rank[i]];
          else skip = (group[i] == group[shown]) && (rank[i] == rank[shown]);
        end
        if (!skip && bank_rd_ok[bank_of(rank[i], group[i], 0)]) pick = i;
      end
      tick();
      shown = pick;
      n++;
    end
    clear_sched();
    idle(2);
    if (n >= 200) fail("read spacing: reads not placed");
    for (int i = start; i < log_q.size(); i++)
      if (log_q[i].cmd == `SCD_CMD_RD && log_q[i].tag >= 16 && log_q[i].tag < 19)
        ck[log_q[i].tag-16] = log_ck[i];
  endtask

  // A lone read due 5 to 16 CK after the previous read, by tCCD_S in one
  // rank or by 4 CK plus R2R_RANK across ranks, is placed at that CK. The
  // first read sets the phase of the second through tCCD_L, which runs from
  // 8 to 11 CK.
  task automatic test_read_spacing();
    longint ck[3];
    int gap;
    int want1;
    int bad;
    int cases;
    cfg_feat = '0;
    load_profile(PROFILE_DDR4_3200);
    cfg_dfi[`SCD_DFI_RDLAT_R0] = 8'd24;
    cfg_dfi[`SCD_DFI_RDLAT_R1] = 8'd24;
    do_reset();
    tight_on = 1;
    wake_ranks();
    open_groups(0);
    open_groups(1);
    bad = 0;
    cases = 0;
    for (int other = 0; other < 2; other++) begin
      for (gap = 5; gap <= 16; gap++) begin
        for (int lead = 8; lead < 12; lead++) begin
          if (other) begin
            set_tim("CCD_S", 4);
            set_tim("R2R", gap - 4);
          end else begin
            set_tim("CCD_S", gap);
            set_tim("R2R", 2);
          end
          set_tim("CCD_L", lead);
          tim = decode_tim(cfg_tim, cfg_feat, 1, cfg_dfi);
          model.t = tim;
          idle(12);
          sched_reads(other, ck);
          want1 = (tim.ccd_l > tim.ccd_s) ? tim.ccd_l : tim.ccd_s;
          if (want1 < 4) want1 = 4;
          cases++;
          if (ck[1] - ck[0] != want1 || ck[2] - ck[1] != gap) begin
            bad++;
            fail($sformatf(
                 "read spacing: %s %0d, tCCD_L %0d: reads %0d and %0d CK apart, expected %0d and %0d",
                 other ? "R2R_RANK" : "tCCD_S", other ? gap - 4 : gap, lead, ck[1] - ck[0],
                 ck[2] - ck[1], want1, gap));
          end
        end
      end
    end
    $display("BPG%0d read spacing %0d pairs, %0d placed late or early", BPG, cases, bad);
    load_profile(PROFILE_DDR4_3200);
    idle(10);
  endtask

  // --------------------------------------------------------------------------
  // Auto-precharge with tRC below tRAS + tRP
  // --------------------------------------------------------------------------
  // The precharge of an RDA or WRA starts at the later of tRTP after the RDA
  // (WL + BL + tWR after the WRA) and tRAS after the ACT (JESD79-4, READ and
  // WRITE with auto-precharge). The next ACT of the bank, and a REF of the
  // rank, wait tRP after it.
  function automatic longint auto_pre_gap(bit write, longint col_gap);
    longint start;
    start = write ? col_gap + tim.wl + tim.burst_wr + tim.wr : col_gap + tim.rtp;
    if (start < tim.ras) start = tim.ras;
    start += tim.rp;
    return (start > tim.rc) ? start : tim.rc;
  endfunction

  task automatic auto_pre_case(input string what, input bit write, input bit refresh);
    longint act_ck;
    longint col_ck;
    longint next_ck;
    longint want;
    int start;
    start = log_q.size();
    clear_sched();
    offer_act(0, 1, 1, 'h77);
    until_accepted({what, ": ACT"});
    offer_cas(write, 0, 1, 1, 21, 1);
    until_accepted({what, ": column command"});
    if (refresh) begin
      mq[`SCD_MNT_REF].push_back(mk(`SCD_CMD_REF, 0));
      mnt_ref_urgent = 1;
      run_mnt_only(400);
      mnt_ref_urgent = 0;
    end else begin
      offer_act(0, 1, 1, 'h78);
      until_accepted({what, ": second ACT"});
    end
    idle(2);
    act_ck = NEVER;
    col_ck = NEVER;
    next_ck = NEVER;
    for (int i = start; i < log_q.size(); i++) begin
      if (log_q[i].cmd == `SCD_CMD_ACT && act_ck == NEVER) act_ck = log_ck[i];
      else if (log_q[i].cmd == (write ? `SCD_CMD_WRA : `SCD_CMD_RDA)) col_ck = log_ck[i];
      else if (log_q[i].cmd == (refresh ? `SCD_CMD_REF : `SCD_CMD_ACT)) next_ck = log_ck[i];
    end
    if (act_ck == NEVER || col_ck == NEVER || next_ck == NEVER) begin
      fail($sformatf("%s: commands missing from the slot bus", what));
      return;
    end
    want = auto_pre_gap(write, col_ck - act_ck);
    if (next_ck - act_ck != want)
      fail($sformatf("%s: %s %0d CK after the ACT, %s %0d CK after it, expected %0d", what,
                     write ? "WRA" : "RDA", col_ck - act_ck, refresh ? "REF" : "ACT",
                     next_ck - act_ck, want));
    $display("BPG%0d %-14s %s at %0d, %s at %0d CK after the ACT", BPG, what,
             write ? "WRA" : "RDA", col_ck - act_ck, refresh ? "REF" : "ACT", next_ck - act_ck);
    if (!refresh) begin
      offer_pre(0, 1, 1);
      until_accepted({what, ": PRE"});
    end
    idle(10);
  endtask

  task automatic test_auto_precharge();
    cfg_feat = '0;
    load_profile(PROFILE_DDR4_3200);
    set_tim("RCD", 26);
    set_tim("RP", 25);
    set_tim("RAS", 56);
    set_tim("RC", 79);
    set_tim("RTP", 7);
    do_reset();
    tight_on = 1;
    wake_ranks();
    idle(4);
    auto_pre_case("RDA short tRC", 0, 0);
    auto_pre_case("RDA then REF", 0, 1);

    // a WRA early in a long tRAS
    set_tim("RAS", 80);
    set_tim("RC", 90);
    set_tim("WL", 9);
    set_tim("WR", 10);
    do_reset();
    wake_ranks();
    idle(4);
    auto_pre_case("WRA long tRAS", 1, 0);
    auto_pre_case("WRA then REF", 1, 1);
    load_profile(PROFILE_DDR4_3200);
  endtask

  // --------------------------------------------------------------------------
  // tCCD_S between a read and a write of one rank
  // --------------------------------------------------------------------------
  // A write after a read of the rank in another bank group waits tCCD_S even
  // with a smaller TIM10.RTW, and a read after a write waits tCCD_S even when
  // WL + BL + tWTR_S is shorter.
  task automatic ccd_turn_case(input string what, input bit first_write, input int want);
    longint first_ck;
    longint second_ck;
    int start;
    start = log_q.size();
    clear_sched();
    offer_cas(first_write, 0, 0, 0, 40);
    until_accepted({what, ": first column command"});
    offer_cas(!first_write, 0, 1, 0, 41);
    until_accepted({what, ": second column command"});
    idle(2);
    first_ck  = find_ck(first_write ? `SCD_CMD_WR : `SCD_CMD_RD, 0, start);
    second_ck = find_ck(first_write ? `SCD_CMD_RD : `SCD_CMD_WR, 1, start);
    if (first_ck == NEVER || second_ck == NEVER) fail({what, ": commands missing"});
    else if (second_ck - first_ck != want)
      fail($sformatf("%s: %0d CK apart, expected %0d", what, second_ck - first_ck, want));
    $display("BPG%0d %-14s %0d CK apart", BPG, what, second_ck - first_ck);
    idle(20);
  endtask

  task automatic test_ccd_turn();
    cfg_feat = '0;
    load_profile(PROFILE_DDR4_3200);
    set_tim("RTW", 2);
    set_tim("CCD_S", 7);
    set_tim("CCD_L", 9);
    do_reset();
    tight_on = 1;
    wake_ranks();
    open_groups(0);
    idle(10);
    ccd_turn_case("RD then WR", 0, 7);

    set_tim("WL", 2);
    set_tim("WTR_S", 1);
    set_tim("CCD_S", 10);
    set_tim("CCD_L", 12);
    do_reset();
    wake_ranks();
    open_groups(0);
    idle(10);
    ccd_turn_case("WR then RD", 1, 10);
    load_profile(PROFILE_DDR4_3200);
  endtask

  // --------------------------------------------------------------------------
  // Waits after a PDA MRS
  // --------------------------------------------------------------------------
  // Every later command of the rank, another MRS included, waits WL + 4 +
  // tMOD after a PDA MRS, or WL + 5 + tMOD with write CRC. An MRS also
  // waits tMRD, which the fields allow to be the longer wait.
  task automatic test_pda_wait(input bit crc, input int mrd);
    longint mrs_ck[$];
    int start;
    int want;
    int want_mrs;
    cfg_feat = '0;
    cfg_feat[`SCD_FEAT_WCRC] = crc;
    load_profile(PROFILE_DDR4_3200);
    set_tim("WL", 20);
    set_tim("MOD", 24);
    set_tim("MRD", mrd);
    do_reset();
    tight_on = 1;
    wake_ranks();
    idle(10);
    want = 20 + (crc ? 5 : 4) + 24;
    want_mrs = (mrd > want) ? mrd : want;
    start = log_q.size();
    lock[0] = `SCD_MNT_INIT;
    mq[`SCD_MNT_INIT].push_back(mk_mrs(0, 3, 'h10));
    mq[`SCD_MNT_INIT].push_back(mk_mrs(0, 6, 'h15, 1));
    mq[`SCD_MNT_INIT].push_back(mk_mrs(0, 6, 'h16, 1));
    mq[`SCD_MNT_INIT].push_back(mk_mrs(0, 3, 'h00, 1));
    run_mnt_only(400);
    lock[0] = LOCK_NONE;
    offer_act(0, 2, 1, 'h99);
    until_accepted("PDA: ACT");
    for (int i = start; i < log_q.size(); i++)
      if (log_q[i].cmd == `SCD_CMD_MRS || log_q[i].cmd == `SCD_CMD_ACT) mrs_ck.push_back(log_ck[i]);
    if (mrs_ck.size() != 5) fail($sformatf("PDA: %0d of 5 commands placed", mrs_ck.size()));
    else begin
      if (mrs_ck[1] - mrs_ck[0] != tim.mrd)
        fail($sformatf("PDA: first PDA MRS %0d CK after MR3, tMRD %0d", mrs_ck[1] - mrs_ck[0],
                       tim.mrd));
      for (int i = 2; i < 5; i++)
        if (mrs_ck[i] - mrs_ck[i-1] != ((i < 4) ? want_mrs : want))
          fail($sformatf("PDA: command %0d %0d CK after a PDA MRS, expected %0d", i,
                         mrs_ck[i] - mrs_ck[i-1], (i < 4) ? want_mrs : want));
      $display("BPG%0d PDA waits     crc %0d tMRD %0d: MRS %0d and %0d, ACT %0d CK after a PDA MRS",
               BPG, crc, mrd, mrs_ck[2] - mrs_ck[1], mrs_ck[3] - mrs_ck[2],
               mrs_ck[4] - mrs_ck[3]);
    end
    offer_pre(0, 2, 1);
    until_accepted("PDA: PRE");
    idle(10);
    cfg_feat = '0;
  endtask

  // --------------------------------------------------------------------------
  // Program
  // --------------------------------------------------------------------------
  int seed;

  initial begin
    errors = 0;
    done = 0;
    cyc = 0;
    rejects = 0;
    tight_checks = 0;
    hint_checks = 0;
    offer_sched = 0;
    tight_on = 0;
    hint_on = 0;
    relax = 0;
    applies = 0;
    foreach (counts[i]) counts[i] = 0;
    foreach (last_ck[i]) last_ck[i] = NEVER;
    model = new(RANKS, BPG);
    rst_n = 0;
    cfg_tim = '0;
    cfg_feat = '0;
    par_win = 8'd11;
    cfg_dfi = '0;
    cfg_dfi[`SCD_DFI_RDLAT_R0] = 8'd32;
    cfg_dfi[`SCD_DFI_RDLAT_R1] = 8'd32;
    dram_reset_n = 0;
    dfi_hold = 0;
    rd_tag_full = 0;
    rd_tag_one = 0;
    rd_last = 0;
    hold_last = 0;
    tag_holds = 0;
    mnt_valid = '0;
    mnt_cmd = '0;
    mnt_rank = '0;
    mnt_bg = '0;
    mnt_ba = '0;
    mnt_addr = '0;
    mnt_tag = '0;
    mnt_ref_urgent = 0;
    clear_sched();
    cas_write = 0;
    cas_tag = 0;
    cas_rank = 0;
    cas_bg = 0;
    cas_ba = 0;
    cas_col = 0;
    cas_ap = 0;
    act_rank = 0;
    act_bg = 0;
    act_ba = 0;
    act_row = 0;
    pre_rank = 0;
    pre_bg = 0;
    pre_ba = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 7919 + SEED));
    wait (start);

    if (DIRECTED) begin
      test_interleave();
      test_exclusion();
      test_priority(1);
      test_priority(0);
      test_owner();
      test_exit_hold();
      test_power();
      test_gear_entry();
      test_read_runs();
      test_read_records();
      test_read_spacing();
      test_auto_precharge();
      test_ccd_turn();
      test_pda_wait(0, 8);
      test_pda_wait(1, 8);
      test_pda_wait(0, 60);
      test_apply_example();
    end
    hint_on = 1;
    random_run("ddr4-3200", PROFILE_DDR4_3200, 0, 0, 0, 5000);
    random_run("crc-fgr2x", PROFILE_DDR4_3200, 0, 1, 1, 3000);
    random_run("crc-dm", PROFILE_DDR4_3200, 0, 1, 0, 3000, 1);
    random_run("dm", PROFILE_DDR4_3200, 0, 0, 0, 2000, 1);
    random_run("crc-dm-rand", PROFILE_RANDOM, 0, 1, 0, 3000, 1);
    random_run("gear-down", PROFILE_DDR4_3200, 1, 1, 2, 3000);
    random_run("short-rc", PROFILE_SHORT_RC, 0, $urandom_range(1), 0, 3000);
    random_run("apply", PROFILE_DDR4_3200, 0, $urandom_range(1), 0, 6000, 0, 400);
    random_run("apply-gear", PROFILE_DDR4_3200, 1, 1, 2, 5000, 0, 500);
    random_run("min", PROFILE_MIN, 0, 0, 0, 3000);
    random_run("min-gear", PROFILE_MIN, 1, 1, 0, 2000);
    random_run("max", PROFILE_MAX, 0, 1, 0, 8000);
    random_run("random", PROFILE_RANDOM, $urandom_range(1), $urandom_range(1), $urandom_range(2),
               3000);
    $display("BPG%0d checks: %0d placement, %0d hint, %0d record holds, %0d applies, %0d errors",
             BPG, tight_checks, hint_checks, tag_holds, applies, errors);
    done = 1;
  end

endmodule

// ============================================================================
// Top
// ============================================================================
module tb_bank;
  localparam longint WATCHDOG = 600000;

  logic clk = 0;
  logic start = 0;
  logic done4;
  logic done2;
  int errors4;
  int errors2;
  longint cycles = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("TEST tb_bank FAIL: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  tb_bank_env #(
      .BPG     (4),
      .DIRECTED(1),
      .SEED    (11)
  ) u_env4 (
      .clk   (clk),
      .start (start),
      .done  (done4),
      .errors(errors4)
  );

  tb_bank_env #(
      .BPG     (2),
      .DIRECTED(0),
      .SEED    (23)
  ) u_env2 (
      .clk   (clk),
      .start (start),
      .done  (done2),
      .errors(errors2)
  );

  initial begin
    #20 start = 1;
    wait (done4 && done2);
    if (errors4 + errors2 == 0) begin
      $display("TEST tb_bank PASS");
      $finish;
    end else begin
      $display("TEST tb_bank FAIL: %0d errors", errors4 + errors2);
      $fatal(1, "errors");
    end
  end

endmodule
