// ============================================================================
// tb_err.sv : scd_err unit testbench
// ============================================================================
`timescale 1ns / 1ps
`include "scd_defs.vh"

module tb_err;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int RANKS = 2;
  localparam int PHASES = `SCD_PHASES;
  localparam int CMD_W = `SCD_CMD_W;
  localparam int SRC_W = `SCD_SRC_W;
  localparam int TAG_W = `SCD_TAG_W;
  localparam int ADDR_W = `SCD_DRAM_ADDR_W;
  localparam int TIME_W = `SCD_TIME_W;
  localparam int WATCHDOG = 400000;

  // Register offsets and reset values of the specification
  localparam logic [11:0] REG_FILTER = 12'h200;
  localparam logic [11:0] REG_PARITY = 12'h204;
  localparam logic [11:0] REG_WINDOW = 12'h208;
  localparam logic [11:0] REG_LIMIT = 12'h20C;
  localparam logic [11:0] REG_QUIET = 12'h210;
  localparam logic [11:0] REG_STATUS = 12'h214;
  localparam logic [11:0] REG_ALERT_CNT = 12'h218;
  localparam logic [11:0] REG_REPLAY_CNT = 12'h21C;
  localparam logic [11:0] REG_RD_CNT = 12'h220;
  localparam logic [11:0] REG_STUCK_CNT = 12'h224;
  localparam logic [11:0] REG_LOG0 = 12'h228;
  localparam logic [11:0] REG_LOG1 = 12'h22C;
  localparam logic [11:0] REG_LOG2 = 12'h230;
  localparam logic [11:0] REG_RD_LOG = 12'h234;

  // Timings of the test, in CK
  localparam int T_RP = 22;
  localparam int T_MOD = 24;
  localparam int T_CKESR = 9;
  localparam int T_XS = 40;
  localparam int T_XSDLL = 64;
  localparam int T_WL = 20;
  localparam int T_VREFDQX = 240;
  // WL, a BL10 burst and tMOD after a PDA MRS
  localparam int T_PDA = T_WL + 5 + T_MOD;

  // ==========================================================================
  // DUT signals
  // ==========================================================================
  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  logic [       `SCD_CFG_TIM_W-1:0] cfg_tim;
  logic [        `SCD_CFG_MR_W-1:0] cfg_mr;
  logic [          `SCD_FEAT_W-1:0] cfg_feat;
  logic [               PHASES-1:0] alert_n;
  logic [               PHASES-1:0] slot_valid;
  logic [         PHASES*CMD_W-1:0] slot_cmd;
  logic [               PHASES-1:0] slot_rank;
  logic [   PHASES*`SCD_BG_W-1:0] slot_bg;
  logic [   PHASES*`SCD_BA_W-1:0] slot_ba;
  logic [        PHASES*ADDR_W-1:0] slot_addr;
  logic [         PHASES*SRC_W-1:0] slot_src;
  logic [         PHASES*TAG_W-1:0] slot_tag;
  logic [         PHASES*RANKS-1:0] slot_cke;
  logic [                RANKS-1:0] rank_sr;
  logic [                RANKS-1:0] rank_pd;
  logic                             init_busy;
  logic [                      8:0] init_pda_mask;
  logic                             bus_idle;
  logic                             rd_fault_valid;
  logic [           `SCD_RDF_W-1:0] rd_fault_kind;
  logic                             rd_fault_rank;
  logic [                TAG_W-1:0] rd_fault_tag;
  logic                             rd_inflight;
  logic                             rd_fail_valid;
  logic [                TAG_W-1:0] rd_fail_tag;
  logic                             abandon;
  logic                             init_start;
  logic                             init_done;
  logic                             dram_reset_n;
  logic                             queues_empty;
  logic                             train_idle;
  logic                             err_reg_wr;
  logic [      `SCD_APB_ADDR_W-1:0] xreg_addr;
  logic [                     31:0] xreg_wdata;

  // One group of outputs per build: full, minimal, CRC only, parity only
  localparam int BUILDS = 4;
  localparam int B_FULL = 0;
  localparam int B_MIN = 1;
  localparam int B_CRC = 2;
  localparam int B_PAR = 3;

  logic [BUILDS-1:0] m_mnt_valid;
  logic [BUILDS*CMD_W-1:0] m_mnt_cmd;
  logic [BUILDS-1:0] m_mnt_rank;
  logic [BUILDS*`SCD_BG_W-1:0] m_mnt_bg;
  logic [BUILDS*`SCD_BA_W-1:0] m_mnt_ba;
  logic [BUILDS*ADDR_W-1:0] m_mnt_addr;
  logic [BUILDS*TAG_W-1:0] m_mnt_tag;
  logic [BUILDS-1:0] m_mnt_ready;
  logic [BUILDS*TIME_W-1:0] err_now;
  logic [BUILDS-1:0] err_freeze;
  logic [BUILDS-1:0] err_rd_hold;
  logic [BUILDS*`SCD_CFG_ERR_W-1:0] cfg_err;
  logic [BUILDS-1:0] rb_valid;
  logic [BUILDS-1:0] rb_rd_all;
  logic [BUILDS*TIME_W-1:0] rb_rd_since;
  logic [BUILDS-1:0] rb_rd_count;
  logic [BUILDS-1:0] rb_wr_en;
  logic [BUILDS*TIME_W-1:0] rb_wr_since;
  logic [BUILDS-1:0] rd_discard_valid;
  logic [BUILDS-1:0] rd_discard_all;
  logic [BUILDS*TIME_W-1:0] rd_discard_since;
  logic [BUILDS-1:0] rd_quiet;
  logic [BUILDS*RANKS-1:0] redo_ref;
  logic [BUILDS*RANKS-1:0] redo_zqcs;
  logic [BUILDS-1:0] init_redo_valid;
  logic [BUILDS*3-1:0] init_redo_index;
  logic [BUILDS-1:0] sw_redo_valid;
  logic [BUILDS-1:0] sw_redo_rank;
  logic [BUILDS*3-1:0] sw_redo_index;
  logic [BUILDS*18-1:0] sw_redo_opcode;
  logic [BUILDS-1:0] sw_redo_pda;
  logic [BUILDS*9-1:0] sw_redo_mask;
  logic [BUILDS*RANKS-1:0] train_restart;
  logic [BUILDS*RANKS-1:0] drift_restart;
  logic [BUILDS-1:0] err_flush;
  logic [BUILDS-1:0] err_close;
  logic [BUILDS-1:0] init_restart;
  logic [BUILDS-1:0] halted;
  logic [BUILDS*32-1:0] err_reg_rdata;
  logic [BUILDS-1:0] err_reg_hit;
  logic [BUILDS-1:0] int_rd_recover;
  logic [BUILDS-1:0] int_par_replay;
  logic [BUILDS-1:0] int_crc_replay;
  logic [BUILDS-1:0] int_replay_limit;
  logic [BUILDS-1:0] int_alert_stuck;
  logic [BUILDS-1:0] int_rd_fatal;
  logic [BUILDS-1:0] int_alert;
  logic [BUILDS-1:0] err_busy;

  genvar b;
  generate
    for (b = 0; b < BUILDS; b++) begin : g_dut
      scd_err #(
          .CAPAR_EN((b == B_FULL) || (b == B_PAR)),
          .WCRC_EN ((b == B_FULL) || (b == B_CRC)),
          .RANKS   (RANKS)
      ) u_dut (
          .clk             (clk),
          .rst_n           (rst_n),
          .cfg_tim         (cfg_tim),
          .cfg_mr          (cfg_mr),
          .cfg_feat        (cfg_feat),
          .alert_n         (alert_n),
          .slot_valid      (slot_valid),
          .slot_cmd        (slot_cmd),
          .slot_rank       (slot_rank),
          .slot_bg         (slot_bg),
          .slot_ba         (slot_ba),
          .slot_addr       (slot_addr),
          .slot_src        (slot_src),
          .slot_tag        (slot_tag),
          .slot_cke        (slot_cke),
          .rank_sr         (rank_sr),
          .rank_pd         (rank_pd),
          .init_busy       (init_busy),
          .init_done       (init_done),
          .init_pda_mask   (init_pda_mask),
          .dram_reset_n    (dram_reset_n),
          .queues_empty    (queues_empty),
          .train_idle      (train_idle),
          .bus_idle        (bus_idle),
          .m_mnt_valid     (m_mnt_valid[b]),
          .m_mnt_cmd       (m_mnt_cmd[b*CMD_W+:CMD_W]),
          .m_mnt_rank      (m_mnt_rank[b]),
          .m_mnt_bg        (m_mnt_bg[b*`SCD_BG_W+:`SCD_BG_W]),
          .m_mnt_ba        (m_mnt_ba[b*`SCD_BA_W+:`SCD_BA_W]),
          .m_mnt_addr      (m_mnt_addr[b*ADDR_W+:ADDR_W]),
          .m_mnt_tag       (m_mnt_tag[b*TAG_W+:TAG_W]),
          .m_mnt_ready     (m_mnt_ready[b]),
          .err_now         (err_now[b*TIME_W+:TIME_W]),
          .err_freeze      (err_freeze[b]),
          .err_rd_hold     (err_rd_hold[b]),
          .cfg_err         (cfg_err[b*`SCD_CFG_ERR_W+:`SCD_CFG_ERR_W]),
          .rb_valid        (rb_valid[b]),
          .rb_rd_all       (rb_rd_all[b]),
          .rb_rd_since     (rb_rd_since[b*TIME_W+:TIME_W]),
          .rb_rd_count     (rb_rd_count[b]),
          .rb_wr_en        (rb_wr_en[b]),
          .rb_wr_since     (rb_wr_since[b*TIME_W+:TIME_W]),
          .rd_discard_valid(rd_discard_valid[b]),
          .rd_discard_all  (rd_discard_all[b]),
          .rd_discard_since(rd_discard_since[b*TIME_W+:TIME_W]),
          .rd_quiet        (rd_quiet[b]),
          .rd_fault_valid  (rd_fault_valid),
          .rd_fault_kind   (rd_fault_kind),
          .rd_fault_rank   (rd_fault_rank),
          .rd_fault_tag    (rd_fault_tag),
          .rd_inflight     (rd_inflight),
          .rd_fail_valid   (rd_fail_valid),
          .rd_fail_tag     (rd_fail_tag),
          .redo_ref        (redo_ref[b*RANKS+:RANKS]),
          .redo_zqcs       (redo_zqcs[b*RANKS+:RANKS]),
          .init_redo_valid (init_redo_valid[b]),
          .init_redo_index (init_redo_index[b*3+:3]),
          .sw_redo_valid   (sw_redo_valid[b]),
          .sw_redo_rank    (sw_redo_rank[b]),
          .sw_redo_index   (sw_redo_index[b*3+:3]),
          .sw_redo_opcode  (sw_redo_opcode[b*18+:18]),
          .sw_redo_pda     (sw_redo_pda[b]),
          .sw_redo_mask    (sw_redo_mask[b*9+:9]),
          .train_restart   (train_restart[b*RANKS+:RANKS]),
          .drift_restart   (drift_restart[b*RANKS+:RANKS]),
          .abandon         (abandon),
          .init_start      (init_start),
          .err_flush       (err_flush[b]),
          .err_close       (err_close[b]),
          .init_restart    (init_restart[b]),
          .halted          (halted[b]),
          .err_reg_wr      (err_reg_wr),
          .xreg_addr       (xreg_addr),
          .xreg_wdata      (xreg_wdata),
          .err_reg_rdata   (err_reg_rdata[b*32+:32]),
          .err_reg_hit     (err_reg_hit[b]),
          .int_rd_recover  (int_rd_recover[b]),
          .int_par_replay  (int_par_replay[b]),
          .int_crc_replay  (int_crc_replay[b]),
          .int_replay_limit(int_replay_limit[b]),
          .int_alert_stuck (int_alert_stuck[b]),
          .int_rd_fatal    (int_rd_fatal[b]),
          .int_alert       (int_alert[b]),
          .err_busy        (err_busy[b])
      );
    end
  endgenerate

  always #1 clk = ~clk;

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  longint cyc = 0;
  int errors = 0;
  int unsigned seed = 1;
  string section = "reset";

  function automatic void fail(input string what);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d [%s]: %s", cyc, section, what);
    if ($test$plusargs("first_error_fatal")) $fatal(1, "stopped at the first error");
  endfunction

  initial begin
    #(4 * WATCHDOG);
    $display("TEST tb_err FAIL: watchdog expired in %s", section);
    $fatal(1);
  end

  // ==========================================================================
  // Command records
  // ==========================================================================
  typedef struct {
    longint clock;
    int phase;
    logic [3:0] cmd;
    bit rank;
    logic [2:0] src;
    logic [2:0] mr;
    logic [17:0] addr;
    logic [6:0] tag;
    logic [8:0] mask;
    bit init_busy;
  } cmd_t;

  cmd_t hist[$];        // every command shown on the slot bus
  cmd_t pending[$];     // commands of other sources waiting for placement
  cmd_t err_placed[$];  // commands the error unit placed, this recovery
  cmd_t err_slot;       // placed last clock, shown on the slot bus now
  bit err_slot_valid;

  function automatic cmd_t make(input logic [3:0] cmd, input int rank, input logic [2:0] src,
                                input int mr, input logic [17:0] addr, input logic [6:0] tag);
    cmd_t c;
    c.clock = 0;
    c.phase = 0;
    c.cmd = cmd;
    c.rank = rank[0];
    c.src = src;
    c.mr = mr[2:0];
    c.addr = addr;
    c.tag = tag;
    c.mask = '0;
    c.init_busy = 0;
    return c;
  endfunction

  function automatic string show(input cmd_t c);
    return $sformatf("cmd %0d rank %0d mr %0d addr %h tag %h mask %h", c.cmd, c.rank, c.mr, c.addr,
                     c.tag, c.mask);
  endfunction

  // ==========================================================================
  // Rank model
  // ==========================================================================
  // CKE, self-refresh and mode registers follow every command on the slot
  // bus, as the specification tracks them.
  bit cke[RANKS];
  bit in_sr[RANKS];
  bit mode_mpr[RANKS], mode_pda[RANKS], mode_wlev[RANKS], mode_vref[RANKS];
  logic [2:0] owner[RANKS];

  function automatic void track(input cmd_t c);
    int r = c.rank;
    string mode;
    if (mode_vref[r]) mode = "VREFDQ training";
    if (mode_wlev[r]) mode = "write leveling";
    if (mode_mpr[r]) mode = "MPR";
    if (c.cmd inside {`SCD_CMD_PDE, `SCD_CMD_SRE} && mode != "")
      fail($sformatf("%s to rank %0d in %s mode", (c.cmd == `SCD_CMD_PDE) ? "PDE" : "SRE", r, mode));
    case (c.cmd)
      `SCD_CMD_PDE: cke[r] = 0;
      `SCD_CMD_SRE: begin
        cke[r] = 0;
        in_sr[r] = 1;
      end
      `SCD_CMD_PDX: cke[r] = 1;
      `SCD_CMD_SRX: begin
        cke[r] = 1;
        in_sr[r] = 0;
      end
      `SCD_CMD_MRS: begin
        if (!(mode_mpr[r] || mode_pda[r] || mode_wlev[r] || mode_vref[r])) owner[r] = c.src;
        if (c.mr == 3) begin
          mode_mpr[r] = c.addr[2];
          mode_pda[r] = c.addr[4];
        end
        if (c.mr == 1) mode_wlev[r] = c.addr[7];
        if (c.mr == 6) mode_vref[r] = c.addr[7];
      end
      default: ;
    endcase
  endfunction

  // ==========================================================================
  // Stimulus state
  // ==========================================================================
  // ALERT_n pulses in CK: start and width
  typedef struct {
    longint start;
    int width;
  } pulse_t;
  pulse_t pulses[$];

  int glitch_ck, crc_pw, par_pw, stuck_ck, par_win, crc_win, replay_limit, fatal_limit, quiet;
  int bank_delay;
  bit freeze_prev;
  int filtered_pulses;
  int crc_escalations;
  bit crc_escalate_ok;
  int rd_inflight_left;
  bit rd_inflight_on_discard;
  int inflight_hold;
  longint inflight_drop_at;

  // ==========================================================================
  // Observation of one recovery
  // ==========================================================================
  longint freeze_rise, first_t0, freeze_fall;
  int hist_mark;
  int rb_count[BUILDS];
  int par_replays[BUILDS], crc_replays[BUILDS], alerts[BUILDS], stucks[BUILDS];
  int limit_events, fatal_events, recover_events;
  longint rb_at, rb_rd_at, discard_at, rd_release_at;
  logic [TIME_W-1:0] seen_rd_since, seen_wr_since, seen_discard_since;
  bit seen_wr_en, seen_rd_all, seen_rd_count;
  int sw_redos;
  cmd_t seen_sw_redos[$];
  int discards;
  logic [RANKS-1:0] seen_redo_ref, seen_redo_zqcs, seen_train, seen_drift;
  bit seen_init_redo;
  logic [2:0] seen_init_index;
  int rd_rbs;
  bit rd_rb_all, rd_rb_count, rd_rb_wr;
  longint hold_rise, quiet_rise;

  function automatic void clear_observation();
    err_placed.delete();
    freeze_rise = -1;
    first_t0 = -1;
    freeze_fall = -1;
    rb_at = -1;
    rb_rd_at = -1;
    discard_at = -1;
    discards = 0;
    seen_redo_ref = '0;
    seen_redo_zqcs = '0;
    seen_train = '0;
    seen_drift = '0;
    seen_init_redo = 0;
    seen_init_index = 0;
    sw_redos = 0;
    seen_sw_redos.delete();
    rd_rbs = 0;
    limit_events = 0;
    fatal_events = 0;
    recover_events = 0;
    hold_rise = -1;
    quiet_rise = -1;
    rd_release_at = -1;
    foreach (rb_count[i]) rb_count[i] = 0;
  endfunction

  // ==========================================================================
  // One clock
  // ==========================================================================
  function automatic logic [TIME_W-1:0] now_of(input longint clock);
    return clock[TIME_W-1:0];
  endfunction

  task automatic step();
    cmd_t c;
    int phase;
    @(posedge clk);
    #0.5;
    cyc++;

    // ALERT_n, one sample per phase
    for (int p = 0; p < PHASES; p++) begin
      longint ck = 4 * cyc + p;
      alert_n[p] = 1'b1;
      foreach (pulses[i]) if (ck >= pulses[i].start && ck < pulses[i].start + pulses[i].width)
        alert_n[p] = 1'b0;
    end

    // Slot bus: the error unit's command of the last clock in phase 0, then
    // other sources, which the freeze of the last clock kept back
    slot_valid = '0;
    slot_cmd = '0;
    slot_rank = '0;
    slot_bg = '0;
    slot_ba = '0;
    slot_addr = '0;
    slot_src = '0;
    slot_tag = '0;
    phase = 0;
    if (err_slot_valid) begin
      err_slot.clock = cyc;
      err_slot.phase = 0;
      put_slot(err_slot, 0);
      phase = 1;
      err_slot_valid = 0;
    end
    while (!freeze_prev && pending.size() != 0 && phase < PHASES) begin
      c = pending.pop_front();
      c.clock = cyc;
      c.phase = phase;
      put_slot(c, phase);
      phase++;
    end
    for (int r = 0; r < RANKS; r++)
      for (int p = 0; p < PHASES; p++) slot_cke[p*RANKS+r] = cke[r];

    // Read fault of this clock
    rd_fault_valid = fault_next;
    fault_next = 0;

    // Read data in flight: dropped some clocks after a discard
    rd_inflight = (inflight_hold > 0);
    if (inflight_hold > 0) begin
      inflight_hold--;
      if (inflight_hold == 0) inflight_drop_at = cyc;
    end

    #0.1;
    observe();
    respond();
    freeze_prev = err_freeze[B_FULL];
  endtask

  function automatic void put_slot(input cmd_t c, input int phase);
    slot_valid[phase] = 1'b1;
    slot_cmd[phase*CMD_W+:CMD_W] = c.cmd;
    slot_rank[phase] = c.rank;
    slot_bg[phase*2+:2] = {1'b0, c.mr[2]};
    slot_ba[phase*2+:2] = c.mr[1:0];
    slot_addr[phase*ADDR_W+:ADDR_W] = c.addr;
    slot_src[phase*SRC_W+:SRC_W] = c.src;
    slot_tag[phase*TAG_W+:TAG_W] = c.tag;
    c.init_busy = init_busy;
    c.mask = init_pda_mask;
    hist.push_back(c);
    track(c);
  endfunction

  // ==========================================================================
  // PDA tag from recovery on MRS only
  // ==========================================================================
  // The MR3 restore of a rank in PDA mode goes to every device through PDA,
  // so only an MRS of the error unit may carry the PDA tag.
  always @(posedge clk) begin
    for (int b = 0; b < BUILDS; b++)
      if (rst_n && m_mnt_valid[b] && m_mnt_tag[b*TAG_W+`SCD_TAG_PDA] &&
          m_mnt_cmd[b*CMD_W+:CMD_W] != `SCD_CMD_MRS)
        fail($sformatf("build %0d maintenance command %0d with the PDA tag", b,
                       m_mnt_cmd[b*CMD_W+:CMD_W]));
  end

  // Maintenance port responders: the full build after a random delay, the
  // other builds at once.
  int bank_wait = -1;

  task automatic respond();
    cmd_t c;
    m_mnt_ready = '0;
    for (int i = 1; i < BUILDS; i++) m_mnt_ready[i] = m_mnt_valid[i];
    if (m_mnt_valid[B_FULL]) begin
      if (bank_wait < 0) bank_wait = $urandom_range(bank_delay);
      if (bank_wait == 0) begin
        m_mnt_ready[B_FULL] = 1'b1;
        bank_wait = -1;
        c = make(m_mnt_cmd[B_FULL*CMD_W+:CMD_W], m_mnt_rank[B_FULL], `SCD_SRC_ERR,
                 {m_mnt_bg[0], m_mnt_ba[1:0]}, m_mnt_addr[ADDR_W-1:0], m_mnt_tag[TAG_W-1:0]);
        c.clock = cyc;
        err_placed.push_back(c);
        err_slot = c;
        err_slot_valid = 1;
        if (!err_freeze[B_FULL]) fail("maintenance command outside the freeze");
      end else begin
        bank_wait--;
      end
    end
    #0.1;
  endtask

  // Events of every build, each clock
  function automatic void observe();
    for (int i = 0; i < BUILDS; i++) begin
      if (err_now[i*TIME_W+:TIME_W] != now_of(cyc)) begin
        fail($sformatf("build %0d err_now %0d, expected %0d", i, err_now[i*TIME_W+:TIME_W],
                       now_of(cyc)));
      end
      if (int_par_replay[i]) par_replays[i]++;
      if (int_crc_replay[i]) crc_replays[i]++;
      if (int_alert[i]) alerts[i]++;
      if (int_alert_stuck[i]) stucks[i]++;
      if (rb_valid[i]) rb_count[i]++;
    end
    // The minimal build freezes only for a halt.
    if (m_mnt_valid[B_MIN] || (err_freeze[B_MIN] && !halted[B_MIN]) || rb_valid[B_MIN] && rb_wr_en[B_MIN] ||
        rd_discard_valid[B_MIN])
      fail("minimal build started a replay");
    if ((m_mnt_valid[B_CRC] || int_par_replay[B_CRC]) && !crc_escalate_ok)
      fail("CRC-only build ran a parity recovery");
    if (int_crc_replay[B_PAR]) fail("parity-only build ran a CRC replay");

    // full build
    if (err_freeze[B_FULL] && !freeze_prev) begin
      freeze_rise = cyc;
      hist_mark = hist.size();
      if (first_t0 < 0) first_t0 = cyc;
    end
    if (!err_freeze[B_FULL] && freeze_prev) freeze_fall = cyc;
    if (err_rd_hold[B_FULL] && hold_rise < 0) hold_rise = cyc;
    if (rd_quiet[B_FULL] && quiet_rise < 0) quiet_rise = cyc;
    if (rd_discard_valid[B_FULL]) begin
      discards++;
      discard_at = cyc;
      seen_discard_since = rd_discard_since[TIME_W-1:0];
      if (rd_discard_all[B_FULL]) fail("alert recovery discarded every read");
      if (rd_inflight_on_discard) inflight_hold = 6;
    end
    if (rb_valid[B_FULL]) begin
      if (rb_wr_en[B_FULL]) begin
        if (rb_at >= 0) fail("second alert rollback");
        rb_at = cyc;
        seen_wr_en = 1;
        seen_rd_since = rb_rd_since[TIME_W-1:0];
        seen_wr_since = rb_wr_since[TIME_W-1:0];
        seen_rd_all = rb_rd_all[B_FULL];
        seen_rd_count = rb_rd_count[B_FULL];
      end else begin
        rd_rbs++;
        rb_rd_at = cyc;
        rd_rb_all = rb_rd_all[B_FULL];
        rd_rb_count = rb_rd_count[B_FULL];
      end
    end
    seen_redo_ref |= redo_ref[RANKS-1:0];
    seen_redo_zqcs |= redo_zqcs[RANKS-1:0];
    seen_train |= train_restart[RANKS-1:0];
    seen_drift |= drift_restart[RANKS-1:0];
    if (init_redo_valid[B_FULL]) begin
      seen_init_redo = 1;
      seen_init_index = init_redo_index[2:0];
    end
    if (sw_redo_valid[B_FULL]) begin
      cmd_t c;
      sw_redos++;
      c = make(`SCD_CMD_MRS, sw_redo_rank[B_FULL], `SCD_SRC_INIT, sw_redo_index[2:0],
               sw_redo_opcode[17:0], {6'd0, sw_redo_pda[B_FULL]});
      c.mask = sw_redo_pda[B_FULL] ? sw_redo_mask[8:0] : 9'd0;
      seen_sw_redos.push_back(c);
      if (!err_freeze[B_FULL] || rb_at >= 0) fail("software MRS redo outside the recovery");
    end
    if (sw_redo_valid[B_MIN] || sw_redo_valid[B_CRC]) fail("software MRS redo without parity replay");
    if (int_replay_limit[B_FULL]) limit_events++;
    if (int_rd_fatal[B_FULL]) fatal_events++;
    if (int_rd_recover[B_FULL]) recover_events++;
    if (rd_fault_valid && !err_rd_hold[B_FULL]) fail("read hold not raised with the fault");
    if (err_rd_hold[B_FULL] && !rd_fault_valid && rd_release_at >= 0 && rd_release_at < cyc &&
        rd_rbs > 0 && rb_rd_at < cyc - 1 && !rd_hold_expected)
      fail("read hold kept after the read rollback");
  endfunction

  bit rd_hold_expected;
  bit fault_next;
  longint gear_since;

  // ==========================================================================
  // Register access
  // ==========================================================================
  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data,
                         input int build = B_FULL);
    xreg_addr = addr;
    #0.01;
    data = err_reg_rdata[build*32+:32];
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    err_reg_wr = 1;
    xreg_addr = addr;
    xreg_wdata = data;
    step();
    err_reg_wr = 0;
  endtask

  // ==========================================================================
  // Reference model of a recovery
  // ==========================================================================
  // Expected maintenance commands of a parity recovery, from the commands of
  // the window, the rank state and the active mode registers.
  typedef struct {
    cmd_t list[$];
    cmd_t close[$];
    logic [RANKS-1:0] redo_ref;
    logic [RANKS-1:0] redo_zqcs;
    logic [RANKS-1:0] train;
    logic [RANKS-1:0] drift;
    bit init_redo;
    int init_index;
    logic [RANKS-1:0] involved;
    bit owner_cmd;
    cmd_t redos[$];
  } expect_t;

  // A software MRS that sets a mode bit, as the bank unit sees it
  function automatic bit enters_mode(input cmd_t c);
    return (c.mr == 3 && (c.addr[2] || c.addr[4])) || (c.mr inside {1, 6} && c.addr[7]);
  endfunction

  function automatic logic [17:0] mr_value(input int rank, input int mr);
    return cfg_mr[(rank*7+mr)*32+:18];
  endfunction

  function automatic int step_of(input int mr);
    int order[7] = '{3, 6, 5, 4, 2, 1, 0};
    foreach (order[i]) if (order[i] == mr) return i;
    return 7;
  endfunction

  function automatic expect_t model_parity(input longint t0, input bit two_ranks);
    expect_t e;
    longint since = t0 - par_win;
    bit power[RANKS];
    bit mr3_doubt[RANKS], mr1_doubt[RANKS], mr6_doubt[RANKS], pda_doubt[RANKS];
    bit train_cmd[RANKS], drift_cmd[RANKS];
    bit sim_mpr[RANKS], sim_pda[RANKS], sim_wlev[RANKS], sim_vref[RANKS];
    bit sw = 0;
    cmd_t sw_cmd;
    logic [17:0] sw_copy[RANKS][7];
    bit reenter3[RANKS];
    bit wake_late;
    bit gear_open[RANKS], gear_due[RANKS], gear_doubt[RANKS];
    int best = 7;
    e.redo_ref = '0;
    e.redo_zqcs = '0;
    e.train = '0;
    e.drift = '0;
    e.init_redo = 0;
    e.init_index = 0;
    e.involved = '0;
    e.owner_cmd = 0;
    for (int r = 0; r < RANKS; r++) begin
      power[r] = 0;
      mr3_doubt[r] = 0;
      mr1_doubt[r] = 0;
      mr6_doubt[r] = 0;
      pda_doubt[r] = 0;
      train_cmd[r] = 0;
      drift_cmd[r] = 0;
      sim_mpr[r] = 0;
      sim_pda[r] = 0;
      sim_wlev[r] = 0;
      sim_vref[r] = 0;
      reenter3[r] = 0;
      gear_open[r] = 0;
      gear_due[r] = 0;
      gear_doubt[r] = 0;
      for (int m = 0; m < 7; m++) sw_copy[r][m] = '0;
    end

    // Replay the history for the mode bits before each MRS, and mark the
    // events of the window.
    foreach (hist[i]) begin
      cmd_t c = hist[i];
      int r = c.rank;
      bit in_window = (c.clock >= since) && (c.src != `SCD_SRC_ERR);
      if (in_window) begin
        if (c.cmd == `SCD_CMD_REF) e.redo_ref[r] = 1;
        if (c.cmd == `SCD_CMD_ZQCS) e.redo_zqcs[r] = 1;
        if (c.cmd inside {`SCD_CMD_SRE, `SCD_CMD_SRX, `SCD_CMD_PDE, `SCD_CMD_PDX}) power[r] = 1;
        if (c.src == `SCD_SRC_TRAIN) train_cmd[r] = 1;
        if (c.src == `SCD_SRC_DRIFT) drift_cmd[r] = 1;
        if (c.cmd == `SCD_CMD_MRS && c.mr == 3 && (c.addr[2] != sim_mpr[r] || c.addr[4] != sim_pda[r]))
          mr3_doubt[r] = 1;
        if (c.cmd == `SCD_CMD_MRS && c.mr == 3 && c.addr[4] != sim_pda[r]) pda_doubt[r] = 1;
        if (c.cmd == `SCD_CMD_MRS && c.mr == 1 && c.addr[7] != sim_wlev[r]) mr1_doubt[r] = 1;
        if (c.cmd == `SCD_CMD_MRS && c.mr == 6 && c.addr[7] != sim_vref[r]) mr6_doubt[r] = 1;
        if (c.src == `SCD_SRC_INIT && c.init_busy && (c.cmd == `SCD_CMD_MRS)) begin
          if (step_of(c.mr) < best) best = step_of(c.mr);
        end
        if (c.src == `SCD_SRC_INIT && c.init_busy && (c.cmd == `SCD_CMD_ZQCL)) begin
          if (6 < best) best = 6;
        end
        if (c.src == `SCD_SRC_INIT && !c.init_busy && c.cmd == `SCD_CMD_MRS && !c.tag[1]) begin
          sw = 1;
          sw_cmd = c;
        end
        if (c.cmd == `SCD_CMD_MRS && c.tag[1]) gear_doubt[r] = 1;
      end
      if (c.cmd == `SCD_CMD_MRS && c.src == `SCD_SRC_INIT && !c.init_busy && !c.tag[0] && !c.tag[1])
        sw_copy[r][c.mr] = c.addr;
      // Gear-down entry: a self-refresh exit or a gear-down MR3 opens it, and
      // its sync pulse closes it.
      if (c.cmd == `SCD_CMD_SRX && c.clock >= gear_since) gear_open[r] = 1;
      if (c.cmd == `SCD_CMD_MRS && c.tag[1]) begin
        gear_open[r] = 1;
        gear_due[r] = 1;
      end
      if (c.cmd == `SCD_CMD_NOP) begin
        gear_open[r] = 0;
        gear_due[r] = 0;
      end
      if (c.cmd == `SCD_CMD_MRS) begin
        if (c.mr == 3) begin
          sim_mpr[r] = c.addr[2];
          sim_pda[r] = c.addr[4];
        end
        if (c.mr == 1) sim_wlev[r] = c.addr[7];
        if (c.mr == 6) sim_vref[r] = c.addr[7];
      end
    end
    if (best < 7 && init_busy) begin
      int order[7] = '{3, 6, 5, 4, 2, 1, 0};
      e.init_redo = 1;
      e.init_index = order[best];
    end

    for (int r = 0; r < RANKS; r++) begin
      bit enabled = (r == 0) || two_ranks;
      bit awake = cke[r] && !rank_sr[r] && !rank_pd[r];
      bit restore3 = mode_mpr[r] || mode_pda[r] || mr3_doubt[r];
      bit restore1 = mode_wlev[r] || mr1_doubt[r];
      bit restore6 = mode_vref[r] || mr6_doubt[r];
      if (!enabled) begin
        e.redo_ref[r] = 0;
        e.redo_zqcs[r] = 0;
        continue;
      end
      e.owner_cmd |= train_cmd[r] || drift_cmd[r];
      if (!(awake || power[r])) continue;
      e.involved[r] = 1;
      // With CKE high the wake follows the restores, because no device takes
      // a power-down entry in MPR, write leveling or VREFDQ training mode.
      wake_late = power[r] && cke[r] && (restore3 || restore1 || restore6);
      if (power[r] && !wake_late) begin
        if (cke[r]) begin
          e.list.push_back(make(`SCD_CMD_PDE, r, `SCD_SRC_ERR, 0, 0, 0));
          e.list.push_back(make(`SCD_CMD_PDX, r, `SCD_SRC_ERR, 0, 0, 0));
        end else begin
          e.list.push_back(make(in_sr[r] ? `SCD_CMD_SRX : `SCD_CMD_PDX, r, `SCD_SRC_ERR, 0, 0, 0));
          if (in_sr[r]) gear_open[r] = 1;
        end
      end
      // With gear-down, a rank whose entry is unfinished or whose gear-down
      // MR3 is in the window first gets the sync pulse that is due, then the
      // MR3 again in 1N form (the gear-down tag) and a new sync pulse.
      if (cfg_feat[`SCD_FEAT_GEAR_DOWN]) begin
        if (gear_due[r]) e.list.push_back(make(`SCD_CMD_NOP, r, `SCD_SRC_ERR, 0, 0, 0));
        if (gear_doubt[r] || (gear_open[r] && !gear_due[r])) begin
          e.list.push_back(make(`SCD_CMD_MRS, r, `SCD_SRC_ERR, 3, mr_value(r, 3), 7'b0000010));
          e.list.push_back(make(`SCD_CMD_NOP, r, `SCD_SRC_ERR, 0, 0, 0));
        end
      end
      // A rank in VREFDQ training alone can hold open rows, so it is closed
      // before and after its MR6 restore.
      // In PDA mode, or after a change of it, the MR3 restore reaches every
      // device through PDA
      if (restore3)
        e.list.push_back(make(`SCD_CMD_MRS, r, `SCD_SRC_ERR, 3, mr_value(r, 3),
                              {6'd0, mode_pda[r] || pda_doubt[r]}));
      if (restore1) e.list.push_back(make(`SCD_CMD_MRS, r, `SCD_SRC_ERR, 1, mr_value(r, 1), 0));
      if (restore6 && (restore3 || restore1))
        e.list.push_back(make(`SCD_CMD_MRS, r, `SCD_SRC_ERR, 6, mr_value(r, 6), 0));
      if (restore6 && !(restore3 || restore1)) begin
        e.list.push_back(make(`SCD_CMD_PREA, r, `SCD_SRC_ERR, 0, 18'h400, 0));
        e.list.push_back(make(`SCD_CMD_MRS, r, `SCD_SRC_ERR, 6, mr_value(r, 6), 0));
      end
      if (wake_late) begin
        e.list.push_back(make(`SCD_CMD_PDE, r, `SCD_SRC_ERR, 0, 0, 0));
        e.list.push_back(make(`SCD_CMD_PDX, r, `SCD_SRC_ERR, 0, 0, 0));
      end
      e.list.push_back(make(`SCD_CMD_PREA, r, `SCD_SRC_ERR, 0, 18'h400, 0));
      e.list.push_back(make(`SCD_CMD_MRS, r, `SCD_SRC_ERR, 5, mr_value(r, 5) & ~18'h10, 0));
      if (power[r]) e.list.push_back(make(`SCD_CMD_REF, r, `SCD_SRC_ERR, 0, 0, 0));
      e.train[r] = train_cmd[r] || ((restore3 || restore1 || restore6) && owner[r] == `SCD_SRC_TRAIN);
      e.drift[r] = drift_cmd[r] || ((restore3 || restore1 || restore6) && owner[r] == `SCD_SRC_DRIFT);
      // A software mode that the restore ends is entered again by the
      // initialization unit with the last software opcode.
      // A software PDA write that left PDA mode is sent again after PDA mode
      // that software entered is entered again.
      if ((restore3 || restore1 || restore6) &&
          ((owner[r] == `SCD_SRC_INIT) || (sw && sw_cmd.tag[0] && sw_cmd.rank == r))) begin
        bit own = owner[r] == `SCD_SRC_INIT;
        bit pda_left = sw && sw_cmd.tag[0] && sw_cmd.rank == r && sw_cmd.mr == 3 && !sw_cmd.addr[4] &&
            sw_copy[r][3][4];
        if ((own && (mode_mpr[r] || mode_pda[r])) || pda_left) begin
          e.redos.push_back(make(`SCD_CMD_MRS, r, `SCD_SRC_INIT, 3, sw_copy[r][3], 0));
          reenter3[r] = 1;
        end
        if (own && mode_wlev[r]) e.redos.push_back(make(`SCD_CMD_MRS, r, `SCD_SRC_INIT, 1, sw_copy[r][1], 0));
        if (own && mode_vref[r]) e.redos.push_back(make(`SCD_CMD_MRS, r, `SCD_SRC_INIT, 6, sw_copy[r][6], 0));
      end
    end
    for (int r = 0; r < RANKS; r++)
      if (e.involved[r]) e.close.push_back(make(`SCD_CMD_PREA, r, `SCD_SRC_ERR, 0, 18'h400, 0));
    // A software MRS that enters a mode is covered by the mode re-entry, and
    // a PDA MRS follows the re-entry of PDA mode with its device mask.
    if (sw && !sw_cmd.tag[0] && e.involved[sw_cmd.rank] && !enters_mode(sw_cmd))
      e.close.push_back(make(`SCD_CMD_MRS, sw_cmd.rank, `SCD_SRC_ERR, sw_cmd.mr, sw_cmd.addr, 0));
    if (sw && sw_cmd.tag[0] && e.involved[sw_cmd.rank] && reenter3[sw_cmd.rank] &&
        sw_copy[sw_cmd.rank][3][4]) begin
      cmd_t c = make(`SCD_CMD_MRS, sw_cmd.rank, `SCD_SRC_INIT, sw_cmd.mr, sw_cmd.addr, 1);
      c.mask = sw_cmd.mask;
      e.redos.push_back(c);
    end
    return e;
  endfunction

  // The clock in which the filter sees the glitch width of low samples, plus
  // the synchronizer and filter register.
  function automatic longint expected_freeze(input pulse_t p);
    int g = (glitch_ck < 4) ? 4 : glitch_ck;
    return (p.start + g - 1) / 4 + 3;
  endfunction

  // Compares the placed commands with the model and checks the waits.
  function automatic void check_commands(input expect_t e, input int skip);
    cmd_t want[$];
    cmd_t got;
    longint last_at[RANKS];
    logic [3:0] last_cmd[RANKS];
    cmd_t last_got[RANKS];
    foreach (e.list[i]) want.push_back(e.list[i]);
    foreach (e.close[i]) want.push_back(e.close[i]);
    if (err_placed.size() != want.size() + skip) begin
      fail($sformatf("%0d commands placed, expected %0d", err_placed.size(), want.size() + skip));
      foreach (err_placed[i]) $display("  placed %s", show(err_placed[i]));
      foreach (want[i]) $display("  expected %s", show(want[i]));
      return;
    end
    for (int r = 0; r < RANKS; r++) begin
      last_at[r] = -1;
      last_cmd[r] = 0;
    end
    foreach (want[i]) begin
      got = err_placed[i+skip];
      if (got.cmd != want[i].cmd || got.rank != want[i].rank ||
          (got.cmd == `SCD_CMD_MRS && (got.mr != want[i].mr || got.addr != want[i].addr ||
                                       got.tag[1:0] != want[i].tag[1:0])) ||
          (got.cmd == `SCD_CMD_PREA && !got.addr[10]))
        fail($sformatf("command %0d: %s, expected %s", i, show(got), show(want[i])));
      if (discard_at < 0 || got.clock <= discard_at) fail("recovery command before the discard");
      if (i >= e.list.size() && got.cmd == `SCD_CMD_PREA) begin
        if (discard_at < 0 || got.clock <= discard_at) fail("second PRE-all before the discard");
        if (rd_inflight_on_discard && got.clock <= inflight_drop_at)
          fail("second PRE-all while reads were in flight");
      end
      // Waits in CK: the unit does not know the phase, so the worst phases
      // are assumed
      if (last_at[got.rank] >= 0) begin
        longint gap = 4 * (got.clock - last_at[got.rank]) - 3;
        int need = 0;
        if (last_cmd[got.rank] == `SCD_CMD_PREA && got.cmd == `SCD_CMD_MRS) need = T_RP;
        if (last_cmd[got.rank] == `SCD_CMD_MRS && got.cmd != `SCD_CMD_MRS) need = T_MOD;
        // tSYNC_GEAR from a gear-down MR3 to its sync pulse
        if (last_cmd[got.rank] == `SCD_CMD_MRS && last_got[got.rank].tag[1] &&
            got.cmd == `SCD_CMD_NOP)
          need = T_MOD + 4;
        // the restore of MR6 can end VREFDQ training
        if (last_cmd[got.rank] == `SCD_CMD_MRS && last_got[got.rank].mr == 6 && got.cmd != `SCD_CMD_MRS)
          need = T_VREFDQX;
        // a PDA MRS takes effect after its burst
        if (last_cmd[got.rank] == `SCD_CMD_MRS && last_got[got.rank].tag[0]) need = T_PDA;
        if (last_cmd[got.rank] == `SCD_CMD_PDE) need = T_CKESR;
        if (last_cmd[got.rank] inside {`SCD_CMD_PDX, `SCD_CMD_SRX}) need = T_XSDLL;
        if (gap < need)
          fail($sformatf("%s %0d CK after command %0d, expected %0d", show(got), gap,
                         last_cmd[got.rank], need));
      end
      last_at[got.rank] = got.clock;
      last_cmd[got.rank] = got.cmd;
      last_got[got.rank] = got;
    end
  endfunction

  // ==========================================================================
  // Scenario helpers
  // ==========================================================================
  task automatic wait_clocks(input int n);
    repeat (n) step();
  endtask

  task automatic wait_idle(input int limit);
    int n = 0;
    while ((err_busy[B_FULL] || err_busy[B_PAR] || pulses_active()) && n < limit) begin
      step();
      n++;
    end
    if (n >= limit) fail("recovery did not end");
    wait_clocks(8);
  endtask

  function automatic bit pulses_active();
    foreach (pulses[i]) if (4 * cyc < pulses[i].start + pulses[i].width + 16) return 1;
    return 0;
  endfunction

  function automatic pulse_t add_pulse(input longint start_ck, input int width);
    pulse_t p;
    p.start = start_ck;
    p.width = width;
    pulses.push_back(p);
    if (width >= ((glitch_ck < 4) ? 4 : glitch_ck)) filtered_pulses++;
    return p;
  endfunction

  task automatic issue(input cmd_t c);
    pending.push_back(c);
  endtask

  // An MRS still waiting for the slot bus can change the mode of its rank
  function automatic bit mrs_pending(input int rank);
    foreach (pending[i]) if (pending[i].cmd == `SCD_CMD_MRS && pending[i].rank == rank[0]) return 1;
    return 0;
  endfunction

  // Traffic of other sources: reads, writes and activates to awake ranks
  task automatic traffic(input int clocks, input bit two_ranks);
    repeat (clocks) begin
      if ($urandom_range(3) != 0) begin
        int r = two_ranks ? $urandom_range(1) : 0;
        if (cke[r] && !rank_sr[r] && !rank_pd[r] && !mrs_pending(r) &&
            !(mode_mpr[r] || mode_pda[r] || mode_wlev[r] || mode_vref[r])) begin
          logic [3:0] kind;
          case ($urandom_range(3))
            0: kind = `SCD_CMD_ACT;
            1: kind = `SCD_CMD_RD;
            2: kind = `SCD_CMD_WR;
            default: kind = `SCD_CMD_PRE;
          endcase
          issue(make(kind, r, `SCD_SRC_SCHED, $urandom_range(3), 18'($urandom), 7'($urandom)));
        end
      end
      step();
    end
  endtask

  // Commands queued to fill every phase, for awake ranks in normal mode
  task automatic dense_traffic(input int count);
    repeat (count) begin
      int r = $urandom_range(1);
      if (!(cke[r] && !rank_sr[r] && !rank_pd[r])) r = 1 - r;
      issue(make(`SCD_CMD_RD, r, `SCD_SRC_SCHED, $urandom_range(3), 18'($urandom), 7'($urandom)));
    end
  endtask

  // Runs a parity pulse and checks the recovery against the model.
  task automatic parity_case(input int width, input bit two_ranks, input int hold_reads,
                             input int restart_width = 0, input int restart_after = 0,
                             input longint at_ck = -1);
    pulse_t p, p2;
    expect_t e;
    longint start_ck;
    longint rise_ck;
    int skip;
    clear_observation();
    rd_inflight_on_discard = (hold_reads != 0);
    start_ck = 4 * cyc + 4 + $urandom_range(3);
    if (at_ck >= 0) start_ck = at_ck;
    if (start_ck < 4 * cyc + 4) fail($sformatf("pulse start CK %0d already driven", start_ck));
    p = add_pulse(start_ck, width);
    rise_ck = start_ck + width;
    while (freeze_rise < 0 && 4 * cyc < start_ck + width + 200) step();
    if (freeze_rise != expected_freeze(p))
      fail($sformatf("freeze at clock %0d, expected %0d", freeze_rise, expected_freeze(p)));
    e = model_parity(freeze_rise, two_ranks);
    if (e.owner_cmd) begin
      crc_escalations++;
      crc_escalate_ok = 1;
    end
    if (restart_width != 0) begin
      wait_clocks(restart_after);
      p2 = add_pulse(4 * cyc + 2, restart_width);
      rise_ck = p2.start + restart_width;
    end
    wait_idle(20000);
    skip = err_placed.size() - e.list.size() - e.close.size();
    if (restart_width == 0) skip = 0;
    if (skip < 0) skip = 0;
    check_commands(e, skip);
    if (err_placed.size() != 0) begin
      // The first command waits for ALERT_n high, the synchronizer, and the
      // maximum pulse width from the falling edge.
      if (4 * err_placed[0].clock < start_ck + par_pw)
        fail($sformatf("first command %0d CK after the falling edge", 4 * err_placed[0].clock - start_ck));
      if (restart_width == 0 && err_placed[0].clock < rise_ck / 4 + 3)
        fail("first command before ALERT_n was seen high");
    end
    if (rb_at < 0) fail("no rollback");
    else begin
      if (!seen_wr_en) fail("parity rollback without writes");
      if (seen_rd_all || seen_rd_count) fail("parity rollback with rd_all or rd_count");
      if (seen_rd_since != now_of(first_t0 - par_win))
        fail($sformatf("rb_rd_since %0d, expected %0d", seen_rd_since, now_of(first_t0 - par_win)));
      if (seen_wr_since != now_of(first_t0 - ((crc_win > par_win) ? crc_win : par_win)))
        fail($sformatf("rb_wr_since %0d, expected %0d", seen_wr_since,
                       now_of(first_t0 - ((crc_win > par_win) ? crc_win : par_win))));
      if (freeze_fall < rb_at || freeze_fall > rb_at + 1) fail("freeze not dropped after the rollback");
    end
    // The discard must come with the freeze, because the oldest read of the
    // window is released in that clock.
    if (discards != 1) fail($sformatf("%0d discards", discards));
    else begin
      if (seen_discard_since != now_of(first_t0 - par_win)) fail("discard since");
      if (discard_at != first_t0)
        fail($sformatf("discard at clock %0d, the alert at %0d", discard_at, first_t0));
    end
    if (seen_redo_ref != e.redo_ref)
      fail($sformatf("redo_ref %b, expected %b", seen_redo_ref, e.redo_ref));
    if (seen_redo_zqcs != e.redo_zqcs)
      fail($sformatf("redo_zqcs %b, expected %b", seen_redo_zqcs, e.redo_zqcs));
    if (seen_train != e.train) fail($sformatf("train_restart %b, expected %b", seen_train, e.train));
    if (seen_drift != e.drift) fail($sformatf("drift_restart %b, expected %b", seen_drift, e.drift));
    if (seen_sw_redos.size() != e.redos.size()) begin
      fail($sformatf("%0d software MRS redos, expected %0d", seen_sw_redos.size(), e.redos.size()));
      foreach (seen_sw_redos[i]) $display("  handed over %s", show(seen_sw_redos[i]));
      foreach (e.redos[i]) $display("  expected %s", show(e.redos[i]));
    end else begin
      foreach (e.redos[i])
        if (seen_sw_redos[i].rank != e.redos[i].rank || seen_sw_redos[i].mr != e.redos[i].mr ||
            seen_sw_redos[i].addr != e.redos[i].addr || seen_sw_redos[i].tag[0] != e.redos[i].tag[0] ||
            seen_sw_redos[i].mask != e.redos[i].mask)
          fail($sformatf("software MRS redo %s, expected %s", show(seen_sw_redos[i]), show(e.redos[i])));
    end
    if (seen_init_redo != e.init_redo || (e.init_redo && seen_init_index != e.init_index))
      fail($sformatf("init redo %0d index %0d, expected %0d index %0d", seen_init_redo,
                     seen_init_index, e.init_redo, e.init_index));
    crc_escalate_ok = 0;
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  task automatic reset_all(input bit two_ranks);
    rst_n = 0;
    hist.delete();
    pending.delete();
    pulses.delete();
    err_slot_valid = 0;
    freeze_prev = 0;
    inflight_hold = 0;
    inflight_drop_at = -1;
    rd_inflight_on_discard = 0;
    rd_hold_expected = 0;
    filtered_pulses = 0;
    crc_escalations = 0;
    crc_escalate_ok = 0;
    foreach (par_replays[i]) begin
      par_replays[i] = 0;
      crc_replays[i] = 0;
      alerts[i] = 0;
      stucks[i] = 0;
    end
    for (int r = 0; r < RANKS; r++) begin
      cke[r] = 1;
      in_sr[r] = 0;
      mode_mpr[r] = 0;
      mode_pda[r] = 0;
      mode_wlev[r] = 0;
      mode_vref[r] = 0;
      owner[r] = 0;
    end
    rank_sr = '0;
    rank_pd = '0;
    init_busy = 0;
    init_done = 1;
    dram_reset_n = 1;
    queues_empty = 1;
    train_idle = 1;
    abandon = 0;
    init_start = 0;
    init_pda_mask = '0;
    rd_fault_valid = 0;
    fault_next = 0;
    rd_fail_valid = 0;
    err_reg_wr = 0;
    cfg_feat = '0;
    cfg_feat[`SCD_FEAT_CAPAR] = 1;
    cfg_feat[`SCD_FEAT_WCRC] = 1;
    cfg_feat[`SCD_FEAT_TWO_RANKS] = two_ranks;
    repeat (3) @(posedge clk);
    #0.5;
    rst_n = 1;
    cyc = 0;
    step();
    clear_observation();
  endtask

  task automatic check_defaults();
    logic [31:0] v;
    logic [11:0] status_regs[9] = '{REG_STATUS, REG_ALERT_CNT, REG_REPLAY_CNT, REG_RD_CNT,
                                    REG_STUCK_CNT, REG_LOG0, REG_LOG1, REG_LOG2, REG_RD_LOG};
    section = "register defaults";
    reg_read(REG_FILTER, v);
    if (v[5:0] != 4 || v[13:8] != 10) fail($sformatf("FILTER %h", v));
    reg_read(REG_PARITY, v);
    if (v[9:0] != 192 || v[25:16] != 200) fail($sformatf("PARITY %h", v));
    reg_read(REG_WINDOW, v);
    if (v[7:0] != 11 || v[15:8] != 21 || v[19:16] != 3) fail($sformatf("WINDOW %h", v));
    if (cfg_err[31:0] != v) fail("cfg_err differs from WINDOW");
    reg_read(REG_LIMIT, v);
    if (v[7:0] != 8 || v[15:8] != 4) fail($sformatf("LIMIT %h", v));
    reg_read(REG_QUIET, v);
    if (v[15:0] != 16) fail($sformatf("QUIET %h", v));
    foreach (status_regs[i]) begin
      logic [11:0] a = status_regs[i];
      reg_read(a, v);
      if (v != 0) fail($sformatf("register %h reads %h after reset", a, v));
      if (!err_reg_hit[B_FULL]) fail($sformatf("register %h not decoded", a));
    end
    reg_read(12'h2F0, v);
    if (err_reg_hit[B_FULL]) fail("unmapped offset 0x2F0 decoded");
    reg_read(12'h300, v);
    if (err_reg_hit[B_FULL]) fail("address outside the window decoded");
  endtask

  // Programs the registers for the test: shorter maximum pulse width and
  // stuck limit to keep the run short.
  task automatic setup_registers(input int g, input int crc, input int ppw, input int stuck);
    logic [31:0] v;
    glitch_ck = g;
    crc_pw = crc;
    par_pw = ppw;
    stuck_ck = stuck;
    par_win = 11;
    crc_win = 21;
    replay_limit = 3;
    fatal_limit = 4;
    quiet = 16;
    reg_write(REG_FILTER, {18'd0, crc[5:0], 2'd0, g[5:0]});
    reg_write(REG_PARITY, {6'd0, stuck[9:0], 6'd0, ppw[9:0]});
    reg_write(REG_LIMIT, {16'd0, fatal_limit[7:0], replay_limit[7:0]});
    reg_read(REG_FILTER, v);
    if (v != {18'd0, crc[5:0], 2'd0, g[5:0]}) fail("FILTER write");
    reg_read(REG_PARITY, v);
    if (v != {6'd0, stuck[9:0], 6'd0, ppw[9:0]}) fail("PARITY write");
  endtask

  task automatic run_alerts();
    pulse_t p;
    expect_t e;
    int placed_before;
    logic [31:0] v;

    // Glitches shorter than the filter
    section = "glitch";
    clear_observation();
    traffic(20, 1);
    p = add_pulse(4 * cyc + 9, glitch_ck - 1);
    traffic(20, 1);
    if (freeze_rise >= 0 || alerts[B_FULL] != 0) fail("glitch started a recovery");
    reg_read(REG_ALERT_CNT, v);
    if (v[31:16] != 1 || v[15:0] != 0) fail($sformatf("ALERT_COUNT %h after a glitch", v));

    // CRC pulse: the writes of the CRC window and the reads of the parity
    // window, discarded at the alert, are rolled back once read data drains
    section = "CRC pulse";
    clear_observation();
    traffic(30, 1);
    rd_inflight_on_discard = 1;
    p = add_pulse(4 * cyc + 6, crc_pw);
    while (freeze_rise < 0 && 4 * cyc < p.start + 100) traffic(1, 1);
    if (freeze_rise != expected_freeze(p))
      fail($sformatf("freeze at clock %0d, expected %0d", freeze_rise, expected_freeze(p)));
    wait_idle(200);
    rd_inflight_on_discard = 0;
    if (err_placed.size() != 0) fail("CRC replay placed commands");
    if (discards != 1 || discard_at != first_t0) fail("CRC alert did not discard reads at the alert");
    else if (seen_discard_since != now_of(first_t0 - par_win)) fail("CRC discard since");
    if (rb_at < 0) fail("no CRC rollback");
    else begin
      if (!seen_wr_en) fail("CRC rollback without writes");
      if (seen_rd_since != now_of(first_t0 - par_win)) fail("CRC rollback read since");
      if (seen_wr_since != now_of(first_t0 - crc_win)) fail("CRC rollback since");
      if (rb_at <= inflight_drop_at) fail("CRC rollback with reads in flight");
      if (rb_at > (p.start + p.width) / 4 + 6 && rb_at > inflight_drop_at + 3) fail("CRC rollback late");
    end
    if (crc_replays[B_FULL] != 1 || par_replays[B_FULL] != 0) fail("CRC interrupt");
    if (crc_replays[B_CRC] != 1) fail("CRC-only build did not replay");
    if (par_replays[B_PAR] != 1) fail("parity-only build did not replay a short pulse");

    // CRC pulse with a drift read in the window: the read is discarded at
    // the alert, so the parity steps run and drift measures again
    section = "CRC pulse with a drift read";
    traffic(20, 1);
    begin
      int par_before = par_replays[B_FULL];
      int crc_before = crc_replays[B_FULL];
      clear_observation();
      issue(make(`SCD_CMD_RD, 1, `SCD_SRC_DRIFT, 0, 0, 0));
      traffic(2, 1);
      p = add_pulse(4 * cyc + 6, crc_pw);
      while (freeze_rise < 0 && 4 * cyc < p.start + 100) step();
      e = model_parity(freeze_rise, 1);
      crc_escalations++;
      crc_escalate_ok = 1;
      wait_idle(20000);
      crc_escalate_ok = 0;
      check_commands(e, 0);
      if (e.drift != 2'b10) fail("model: drift read not in the window");
      if (seen_drift != e.drift) fail($sformatf("drift_restart %b, expected %b", seen_drift, e.drift));
      if (rb_at < 0) fail("no rollback of the reads");
      if (par_replays[B_FULL] != par_before + 1 || crc_replays[B_FULL] != crc_before)
        fail("CRC pulse with a drift read not recovered as a parity error");
    end

    // Parity pulse with traffic, REF, ZQCS and an init MRS sequence in the
    // window
    section = "parity pulse";
    traffic(40, 1);
    init_busy = 1;
    issue(make(`SCD_CMD_PREA, 0, `SCD_SRC_REF, 0, 18'h400, 0));
    issue(make(`SCD_CMD_PREA, 1, `SCD_SRC_REF, 0, 18'h400, 0));
    issue(make(`SCD_CMD_REF, 0, `SCD_SRC_REF, 0, 0, 0));
    issue(make(`SCD_CMD_ZQCS, 1, `SCD_SRC_REF, 0, 0, 0));
    issue(make(`SCD_CMD_MRS, 0, `SCD_SRC_INIT, 4, 18'h00800, 0));
    wait_clocks(2);
    issue(make(`SCD_CMD_MRS, 1, `SCD_SRC_INIT, 6, 18'h00419, 0));
    issue(make(`SCD_CMD_MRS, 0, `SCD_SRC_INIT, 2, 18'h00000, 0));
    traffic(3, 1);
    parity_case(40, 1, 1);
    init_busy = 0;
    reg_read(REG_LOG0, v);
    if (!v[0] || !v[1]) fail($sformatf("LOG0 %h: no parity entry", v));
    check_log();

    // The longest parity window with a command in every phase: the log
    // still names the oldest command of the window
    section = "dense window";
    reg_write(REG_WINDOW, {12'd0, 4'd3, 8'd21, 8'd15});
    par_win = 15;
    traffic(20, 1);
    dense_traffic(160);
    wait_clocks(20);
    parity_case(30, 1, 0);
    check_log();
    reg_write(REG_WINDOW, {12'd0, 4'd3, 8'd21, 8'd11});
    par_win = 11;

    // Stuck: nothing is placed while low, then the parity recovery
    section = "stuck";
    traffic(20, 1);
    clear_observation();
    begin
      int count_before = stucks[B_FULL];
      parity_case(stuck_ck + 40, 1, 0);
      if (stucks[B_FULL] != count_before + 1) fail("no stuck interrupt");
    end

    // Back to back: a second pulse during the wait, then one during the
    // rank sequence
    section = "back to back in wait";
    traffic(20, 1);
    parity_case(20, 1, 0, 24, 4);
    section = "back to back in sequence";
    traffic(20, 1);
    bank_delay = 6;
    begin
      longint second_at;
      clear_observation();
      p = add_pulse(4 * cyc + 3, 30);
      while (err_placed.size() < 2) step();
      second_at = cyc;
      p = add_pulse(4 * cyc + 1, 20);
      wait_idle(20000);
      if (rb_count[B_FULL] != 1) fail("back-to-back alerts gave more than one rollback");
      if (seen_rd_since != now_of(first_t0 - par_win)) fail("window not kept from the first alert");
      check_tail(second_at);
    end

    // A pulse of CRC width after a parity alert keeps the parity class, in
    // the wait and in the rank sequence. The phases of the current clock
    // are already driven, so the first pulse shows 7 CK of its 9.
    section = "CRC width in parity wait";
    traffic(20, 1);
    parity_case(20, 1, 0, 9, 4);
    section = "CRC width in sequence";
    traffic(20, 1);
    begin
      longint second_at;
      int crc_before = crc_replays[B_FULL];
      clear_observation();
      p = add_pulse(4 * cyc + 3, 30);
      while (err_placed.size() < 2) step();
      second_at = cyc;
      p = add_pulse(4 * cyc + 5, 7);
      wait_idle(20000);
      if (rb_count[B_FULL] != 1) fail("back-to-back alerts gave more than one rollback");
      if (crc_replays[B_FULL] != crc_before) fail("parity series rolled back as a CRC replay");
      check_tail(second_at);
    end
    bank_delay = 3;

    // Consecutive replays reach the limit
    section = "replay limit";
    wait_clocks(crc_win + 4);
    begin
      int limits = 0;
      for (int i = 0; i < replay_limit; i++) begin
        clear_observation();
        p = add_pulse(4 * cyc + 2, 30);
        wait_idle(20000);
        limits += limit_events;
      end
      if (limits != 1) fail($sformatf("%0d replay limit interrupts", limits));
      reg_read(REG_STATUS, v);
      if (v[15:8] != replay_limit) fail($sformatf("consecutive replays %0d", v[15:8]));
      wait_clocks(crc_win + 4);
      reg_read(REG_STATUS, v);
      if (v[15:8] != 0) fail("consecutive replays not cleared");
    end
  endtask

  // Log names the oldest command of the parity window of the last alert.
  // The window includes the alert clock, and the log is read once the
  // commands of that clock are in the ring of 64.
  task automatic check_log();
    logic [31:0] v0, v1, v2;
    cmd_t oldest;
    bit found = 0;
    longint since = freeze_rise - par_win;
    int start = (hist_mark > 64) ? hist_mark - 64 : 0;
    for (int i = start; i < hist_mark; i++) begin
      if (hist[i].clock >= since && !found) begin
        oldest = hist[i];
        found = 1;
      end
    end
    reg_read(REG_LOG0, v0);
    reg_read(REG_LOG1, v1);
    reg_read(REG_LOG2, v2);
    if (v0[0] != found) begin
      fail($sformatf("log valid %0d, expected %0d", v0[0], found));
      return;
    end
    if (!found) return;
    if (v0[7:4] != oldest.cmd || v0[8] != oldest.rank || v0[14:12] != oldest.src ||
        v0[17:16] != {1'b0, oldest.mr[2]} || v0[19:18] != oldest.mr[1:0] || v1[17:0] != oldest.addr)
      fail($sformatf("log %h %h, expected %s src %0d", v0, v1, show(oldest), oldest.src));
    if (v2[13:0] != 14'(4 * oldest.clock + oldest.phase))
      fail($sformatf("log time %0d, expected CK %0d of clock %0d", v2[13:0], oldest.phase,
                     oldest.clock));
  endtask

  // After a restart in the middle of the sequence, every involved rank gets
  // PRE-all then MR5 again, and the sequence ends with the second PRE-all.
  function automatic void check_tail(input longint after);
    int seen_prea[RANKS], seen_mr5[RANKS];
    for (int r = 0; r < RANKS; r++) begin
      seen_prea[r] = 0;
      seen_mr5[r] = 0;
    end
    foreach (err_placed[i]) begin
      cmd_t c = err_placed[i];
      if (c.clock <= after) continue;
      if (c.cmd == `SCD_CMD_PREA) seen_prea[c.rank]++;
      if (c.cmd == `SCD_CMD_MRS && c.mr == 5) begin
        if (seen_prea[c.rank] == 0) fail("MR5 before PRE-all after the restart");
        seen_mr5[c.rank]++;
      end
    end
    for (int r = 0; r < RANKS; r++)
      if (seen_prea[r] < 2 || seen_mr5[r] < 1) fail($sformatf("rank %0d not recovered after the restart", r));
    if (err_placed[err_placed.size()-1].cmd != `SCD_CMD_PREA) fail("sequence does not end with PRE-all");
  endfunction

  // Gear-down entry of a rank in a parity recovery (JESD79-4, Gear-down
  // Mode). A device that dropped the gear-down MR3 is still in 1N mode, so
  // the recovery sends the sync pulse that is due, the MR3 again in 1N form
  // and a new sync pulse before any other command of the rank.
  // Rank 0 through self-refresh, then 20 clocks after its exit
  task automatic self_refresh_rank0();
    issue(make(`SCD_CMD_PREA, 0, `SCD_SRC_REF, 0, 18'h400, 0));
    issue(make(`SCD_CMD_SRE, 0, `SCD_SRC_REF, 0, 0, 0));
    wait_clocks(10);
    issue(make(`SCD_CMD_SRX, 0, `SCD_SRC_REF, 0, 0, 0));
    wait_clocks(20);
  endtask

  task automatic run_gear();
    longint mr3_at;
    cfg_feat[`SCD_FEAT_GEAR_DOWN] = 1;
    gear_since = cyc + 1;

    // The gear-down MR3 after a self-refresh exit in the window, its sync
    // pulse still to come
    section = "gear-down MR3 in the window";
    traffic(20, 1);
    self_refresh_rank0();
    issue(make(`SCD_CMD_RD, 1, `SCD_SRC_SCHED, 1, 18'h00123, 7'h05));
    issue(make(`SCD_CMD_MRS, 0, `SCD_SRC_INIT, 3, mr_value(0, 3), 7'b0000010));
    wait_clocks(1);
    mr3_at = hist[$].clock;
    parity_case(40, 1, 0);
    if (err_placed.size() < 3 || err_placed[0].rank != 0 || err_placed[0].cmd != `SCD_CMD_NOP)
      fail("rank 0 did not get its sync pulse first");
    else if (4 * (err_placed[0].clock - mr3_at) - 3 < T_MOD + 4)
      fail($sformatf("sync pulse %0d CK after the gear-down MR3", 4 * (err_placed[0].clock - mr3_at) - 3));

    // A self-refresh exit whose gear-down MR3 has not been sent, with an
    // alert of the other rank
    section = "gear-down entry not started";
    traffic(20, 1);
    self_refresh_rank0();
    issue(make(`SCD_CMD_ACT, 1, `SCD_SRC_SCHED, 2, 18'h00456, 0));
    wait_clocks(1);
    parity_case(40, 1, 0);
    if (err_placed.size() < 2 || err_placed[0].rank != 0 || err_placed[0].cmd != `SCD_CMD_MRS)
      fail("rank 0 did not get its gear-down MR3 first");

    // Self-refresh entry of rank 1 in the window: the recovery's own exit
    // leaves the rank in 1N mode
    section = "gear-down after the recovery's exit";
    traffic(20, 1);
    issue(make(`SCD_CMD_PREA, 1, `SCD_SRC_REF, 0, 18'h400, 0));
    wait_clocks(1);
    issue(make(`SCD_CMD_SRE, 1, `SCD_SRC_REF, 0, 0, 0));
    wait_clocks(1);
    rank_sr[1] = 1;
    traffic(3, 0);
    parity_case(30, 1, 0);
    rank_sr[1] = 0;

    cfg_feat[`SCD_FEAT_GEAR_DOWN] = 0;
  endtask

  task automatic run_ranks();
    // Rank 1 asleep before the window is left out
    section = "asleep rank";
    issue(make(`SCD_CMD_PREA, 1, `SCD_SRC_REF, 0, 18'h400, 0));
    issue(make(`SCD_CMD_SRE, 1, `SCD_SRC_REF, 0, 0, 0));
    traffic(4, 0);
    rank_sr[1] = 1;
    traffic(40, 0);
    parity_case(30, 1, 0);
    if (err_placed.size() != 0 && err_placed[0].rank == 1) fail("asleep rank touched");

    // SRX of rank 1 in the window: the rank is woken again
    section = "SRX in window";
    issue(make(`SCD_CMD_SRX, 1, `SCD_SRC_REF, 0, 0, 0));
    traffic(2, 0);
    rank_sr[1] = 0;
    traffic(3, 1);
    parity_case(30, 1, 0);

    // SRE of rank 1 in the window
    section = "SRE in window";
    traffic(20, 1);
    issue(make(`SCD_CMD_PREA, 1, `SCD_SRC_REF, 0, 18'h400, 0));
    traffic(1, 0);
    issue(make(`SCD_CMD_SRE, 1, `SCD_SRC_REF, 0, 0, 0));
    traffic(1, 0);
    rank_sr[1] = 1;
    traffic(3, 0);
    parity_case(30, 1, 0);
    rank_sr[1] = 0;

    // Power-down entry of rank 0 in the window
    section = "PDE in window";
    traffic(20, 1);
    issue(make(`SCD_CMD_PDE, 0, `SCD_SRC_REF, 0, 0, 0));
    traffic(1, 1);
    rank_pd[0] = 1;
    traffic(4, 1);
    parity_case(30, 1, 0);
    rank_pd[0] = 0;

    // Rank 1 in MPR mode for drift, and training in write leveling on rank 0
    // with its entry in the window
    section = "mode restore";
    traffic(20, 1);
    issue(make(`SCD_CMD_PREA, 1, `SCD_SRC_DRIFT, 0, 18'h400, 0));
    issue(make(`SCD_CMD_MRS, 1, `SCD_SRC_DRIFT, 3, 18'h00004, 0));
    traffic(30, 0);
    issue(make(`SCD_CMD_PREA, 0, `SCD_SRC_TRAIN, 0, 18'h400, 0));
    issue(make(`SCD_CMD_MRS, 0, `SCD_SRC_TRAIN, 1, 18'h00081, 0));
    traffic(2, 0);
    parity_case(30, 1, 0);
    if (mode_mpr[1] || mode_wlev[0]) fail("mode not restored");

    // Rank 1 leaves power-down and drift enters MPR mode on it, with the exit
    // in the window: MR3 is restored before the wake
    section = "power-down exit and MPR mode";
    traffic(20, 1);
    issue(make(`SCD_CMD_PDE, 1, `SCD_SRC_REF, 0, 0, 0));
    traffic(1, 0);
    rank_pd[1] = 1;
    traffic(40, 0);
    issue(make(`SCD_CMD_PDX, 1, `SCD_SRC_REF, 0, 0, 0));
    traffic(1, 0);
    rank_pd[1] = 0;
    traffic(2, 0);
    issue(make(`SCD_CMD_PREA, 1, `SCD_SRC_DRIFT, 0, 18'h400, 0));
    issue(make(`SCD_CMD_MRS, 1, `SCD_SRC_DRIFT, 3, 18'h00004, 0));
    traffic(2, 0);
    parity_case(30, 1, 0);
    if (mode_mpr[1]) fail("MPR mode not restored");

    // Training in VREFDQ training mode on rank 0 with a row open
    section = "VREFDQ training with a row open";
    traffic(20, 1);
    issue(make(`SCD_CMD_PREA, 0, `SCD_SRC_TRAIN, 0, 18'h400, 0));
    issue(make(`SCD_CMD_MRS, 0, `SCD_SRC_TRAIN, 6, 18'h00080, 0));
    issue(make(`SCD_CMD_ACT, 0, `SCD_SRC_TRAIN, 0, 18'h00010, 0));
    traffic(30, 0);
    parity_case(30, 1, 0);
    if (mode_vref[0]) fail("VREFDQ training mode not restored");

    // A software MRS in the window is sent again
    section = "software MRS";
    traffic(20, 1);
    issue(make(`SCD_CMD_PREA, 1, `SCD_SRC_INIT, 0, 18'h400, 0));
    issue(make(`SCD_CMD_MRS, 1, `SCD_SRC_INIT, 2, 18'h01234, 0));
    traffic(3, 1);
    parity_case(30, 1, 0);

    // Software MRS entering a mode in the window: the mode is restored, and
    // the MRS goes back to the initialization unit, so software still owns
    // the mode and can leave it
    software_mode(1, 3, 18'h00004);
    software_mode(0, 1, 18'h00081);
    software_mode(1, 6, 18'h00080);
    software_mode(0, 3, 18'h00010);
    software_pda();
  endtask

  // A software PDA MRS in the window, with PDA mode entered before it: MR3
  // restored through PDA, then PDA mode entered again and the PDA MRS sent
  // again with the device mask it had
  task automatic software_pda();
    section = "software PDA MRS";
    traffic(20, 1);
    issue(make(`SCD_CMD_PREA, 0, `SCD_SRC_INIT, 0, 18'h400, 0));
    issue(make(`SCD_CMD_MRS, 0, `SCD_SRC_INIT, 3, 18'h00010, 0));
    traffic(40, 1);
    if (!mode_pda[0] || owner[0] != `SCD_SRC_INIT) fail("software did not enter PDA mode");
    init_pda_mask = 9'h0A5;
    issue(make(`SCD_CMD_PREA, 0, `SCD_SRC_INIT, 0, 18'h400, 0));
    issue(make(`SCD_CMD_MRS, 0, `SCD_SRC_INIT, 6, 18'h00419, 1));
    traffic(3, 1);
    init_pda_mask = 9'h1FF;
    parity_case(30, 1, 0);
    if (mode_pda[0]) fail("PDA mode not restored");

    // the initialization unit's redos, then software leaves PDA mode
    issue(make(`SCD_CMD_PREA, 0, `SCD_SRC_INIT, 0, 18'h400, 0));
    issue(make(`SCD_CMD_MRS, 0, `SCD_SRC_INIT, 3, 18'h00010, 0));
    issue(make(`SCD_CMD_MRS, 0, `SCD_SRC_INIT, 6, 18'h00419, 1));
    issue(make(`SCD_CMD_MRS, 0, `SCD_SRC_INIT, 3, 18'h00000, 1));
    traffic(30, 1);
    if (mode_pda[0]) fail("software did not leave PDA mode");

    // A PDA write that leaves PDA mode in the window: MR3 restored through
    // PDA, then PDA mode entered again and the PDA write sent again
    section = "software PDA exit";
    issue(make(`SCD_CMD_PREA, 0, `SCD_SRC_INIT, 0, 18'h400, 0));
    issue(make(`SCD_CMD_MRS, 0, `SCD_SRC_INIT, 3, 18'h00010, 0));
    traffic(40, 1);
    init_pda_mask = 9'h13C;
    issue(make(`SCD_CMD_PREA, 0, `SCD_SRC_INIT, 0, 18'h400, 0));
    issue(make(`SCD_CMD_MRS, 0, `SCD_SRC_INIT, 3, 18'h00020, 1));
    wait_clocks(3);
    init_pda_mask = 9'h1FF;
    parity_case(30, 1, 0);
    if (mode_pda[0]) fail("PDA mode left in force by the recovery");

    issue(make(`SCD_CMD_PREA, 0, `SCD_SRC_INIT, 0, 18'h400, 0));
    issue(make(`SCD_CMD_MRS, 0, `SCD_SRC_INIT, 3, 18'h00010, 0));
    issue(make(`SCD_CMD_MRS, 0, `SCD_SRC_INIT, 3, 18'h00020, 1));
    traffic(30, 1);
    if (mode_pda[0]) fail("software did not leave PDA mode");
  endtask

  task automatic software_mode(input int rank, input int mr, input logic [17:0] opcode);
    logic [17:0] leave = opcode & ~18'h00094;
    section = $sformatf("software MR%0d mode", mr);
    traffic(20, 1);
    issue(make(`SCD_CMD_PREA, rank, `SCD_SRC_INIT, 0, 18'h400, 0));
    issue(make(`SCD_CMD_MRS, rank, `SCD_SRC_INIT, mr, opcode, 0));
    traffic(3, 1);
    parity_case(30, 1, 0);
    foreach (err_placed[i])
      if (err_placed[i].cmd == `SCD_CMD_MRS && enters_mode(err_placed[i]))
        fail($sformatf("error unit entered a mode with %s", show(err_placed[i])));
    if (mode_mpr[rank] || mode_pda[rank] || mode_wlev[rank] || mode_vref[rank])
      fail($sformatf("rank %0d left in a mode owned by source %0d", rank, owner[rank]));

    // the initialization unit's redo, then software leaves the mode
    issue(make(`SCD_CMD_PREA, rank, `SCD_SRC_INIT, 0, 18'h400, 0));
    issue(make(`SCD_CMD_MRS, rank, `SCD_SRC_INIT, mr, opcode, 0));
    traffic(2, 1);
    if (owner[rank] != `SCD_SRC_INIT) fail("software MRS not the owner of its mode");
    issue(make(`SCD_CMD_MRS, rank, `SCD_SRC_INIT, mr, leave, 0));
    traffic(30, 1);
    if (mode_mpr[rank] || mode_pda[rank] || mode_wlev[rank] || mode_vref[rank])
      fail("software did not leave its mode");
  endtask

  // Read recovery: quiet time, rollback of every read, consecutive count
  task automatic read_fault(input int rank, input logic [6:0] tag, input logic [1:0] kind);
    fault_next = 1;
    rd_fault_rank = rank[0];
    rd_fault_tag = tag;
    rd_fault_kind = kind;
    inflight_hold = quiet + 4;
    step();
  endtask

  task automatic check_read_recovery(input longint fault_at, input int rbs_before);
    int n = 0;
    step();
    while (err_busy[B_FULL] && n < 2000) begin
      step();
      n++;
    end
    if (rd_rbs != rbs_before + 1) fail($sformatf("%0d read rollbacks", rd_rbs - rbs_before));
    else begin
      if (rb_rd_at < fault_at + quiet) fail($sformatf("read rollback %0d clocks after the fault", rb_rd_at - fault_at));
      if (rb_rd_at <= inflight_drop_at - 1) fail("read rollback with reads in flight");
      if (!rd_rb_all || !rd_rb_count) fail("read rollback without rd_all and rd_count");
    end
    if (quiet_rise < 0 || quiet_rise > fault_at + 1) fail("rd_quiet not raised");
    if (err_rd_hold[B_FULL]) fail("read hold kept");
  endtask

  task automatic run_reads();
    longint at;
    logic [31:0] v;
    int count_before;
    section = "read recovery";
    clear_observation();
    issue(make(`SCD_CMD_RD, 1, `SCD_SRC_TRAIN, 0, 0, 0));
    traffic(3, 1);
    at = cyc + 1;
    read_fault(1, 7'h25, `SCD_RDF_MISSING);
    if (hold_rise != at) fail("read hold not raised in the fault clock");
    check_read_recovery(at, 0);
    if (seen_train != 2'b10) fail($sformatf("train_restart %b after a read fault", seen_train));
    if (seen_drift != 2'b00) fail($sformatf("drift_restart %b with no drift read outstanding", seen_drift));
    reg_read(REG_RD_LOG, v);
    if (!v[31] || v[1:0] != `SCD_RDF_MISSING || v[4] != 1 || v[14:8] != 7'h25)
      fail($sformatf("RD_LOG %h", v));

    // Retries until the fatal count, with no read between them
    section = "read fatal count";
    for (int i = 1; i < fatal_limit; i++) begin
      at = cyc + 1;
      count_before = rd_rbs;
      read_fault(0, 7'(i), `SCD_RDF_LATE);
      check_read_recovery(at, count_before);
    end
    if (fatal_events != 1) fail($sformatf("%0d fatal interrupts", fatal_events));
    if (recover_events != fatal_limit) fail($sformatf("%0d recover interrupts", recover_events));
    reg_read(REG_STATUS, v);
    if (v[23:16] != fatal_limit) fail($sformatf("consecutive read failures %0d", v[23:16]));

    // A clean read ends the run
    issue(make(`SCD_CMD_RD, 0, `SCD_SRC_SCHED, 0, 0, 0));
    traffic(quiet + 4, 1);
    reg_read(REG_STATUS, v);
    if (v[23:16] != 0) fail("consecutive read failures not cleared by a clean read");
    reg_read(REG_RD_CNT, v);
    if (v[15:0] != fatal_limit) fail($sformatf("RD_COUNT %h", v));

    // A fault in the quiet time extends it
    section = "fault in quiet time";
    clear_observation();
    at = cyc + 1;
    read_fault(0, 7'h11, `SCD_RDF_SPURIOUS);
    wait_clocks(5);
    at = cyc + 1;
    read_fault(0, 7'h12, `SCD_RDF_GAP);
    check_read_recovery(at, 0);

    // Alert and read fault in the same window: two rollbacks, both holds
    section = "alert and read fault";
    clear_observation();
    traffic(20, 1);
    begin
      pulse_t p;
      expect_t e;
      p = add_pulse(4 * cyc + 5, 40);
      while (freeze_rise < 0) step();
      e = model_parity(freeze_rise, 1);
      wait_clocks(3);
      rd_hold_expected = 1;
      read_fault(0, 7'h05, `SCD_RDF_MISSING);
      while ((err_busy[B_FULL] || pulses_active()) && cyc < freeze_rise + 20000) begin
        if (rd_rbs == 0 && !err_rd_hold[B_FULL]) fail("read hold dropped before the read rollback");
        if (rb_at < 0 && !err_freeze[B_FULL]) fail("freeze dropped before the alert rollback");
        step();
      end
      rd_hold_expected = 0;
      if (rd_rbs != 1 || rb_at < 0) fail("alert and read rollbacks not both issued");
      if (rb_at == rb_rd_at) fail("two rollbacks in one clock");
      check_commands(e, 0);
    end
  endtask

  // ==========================================================================
  // Window edges
  // ==========================================================================
  // A command placed PAR_WIN clocks before the alert clock is in the parity
  // window, and one placed a clock earlier is not. Each case places a
  // command of one kind at each edge and checks the recovery step it
  // decides, besides the model.
  typedef struct {
    longint clock;
    logic [3:0] cmd;
    bit rank;
  } edge_t;
  edge_t edge_want[$];

  // A pulse whose alert clock is t0
  function automatic pulse_t pulse_at(input longint t0, input int width);
    pulse_t p;
    int g = (glitch_ck < 4) ? 4 : glitch_ck;
    p.start = 4 * (t0 - 3) - (g - 1);
    p.width = width;
    if (expected_freeze(p) != t0) fail($sformatf("pulse at CK %0d has its alert in %0d", p.start, t0));
    return p;
  endfunction

  // Queues c so that it is on the slot bus exactly `back` clocks before t0
  task automatic place_before(input longint t0, input int back, input cmd_t c);
    edge_t w;
    if (cyc > t0 - back - 1) fail($sformatf("clock %0d already passed", t0 - back));
    while (cyc < t0 - back - 1) step();
    issue(c);
    w.clock = t0 - back;
    w.cmd   = c.cmd;
    w.rank  = c.rank;
    edge_want.push_back(w);
  endtask

  function automatic void check_edges();
    foreach (edge_want[i]) begin
      bit hit = 0;
      foreach (hist[j])
        if (hist[j].clock == edge_want[i].clock && hist[j].cmd == edge_want[i].cmd &&
            hist[j].rank == edge_want[i].rank && hist[j].src != `SCD_SRC_ERR)
          hit = 1;
      if (!hit)
        fail($sformatf("command %0d of rank %0d not placed in clock %0d", edge_want[i].cmd,
                       edge_want[i].rank, edge_want[i].clock));
    end
    edge_want.delete();
  endfunction

  function automatic int placed_count(input int rank, input logic [3:0] cmd, input int mr,
                                      input bit gear);
    int n = 0;
    foreach (err_placed[i])
      if (err_placed[i].rank == rank[0] && err_placed[i].cmd == cmd &&
          (cmd != `SCD_CMD_MRS || (err_placed[i].mr == mr[2:0] && err_placed[i].tag[1] == gear)))
        n++;
    return n;
  endfunction

  // A CRC pulse with a drift read at an edge of the parity window
  task automatic crc_edge(input int back);
    pulse_t p;
    expect_t e;
    longint t0;
    int par_before = par_replays[B_FULL];
    int crc_before = crc_replays[B_FULL];
    bit in_window = (back <= par_win);
    clear_observation();
    t0 = cyc + par_win + 20;
    p = pulse_at(t0, crc_pw);
    place_before(t0, back, make(`SCD_CMD_RD, 1, `SCD_SRC_DRIFT, 0, 0, 0));
    p = add_pulse(p.start, p.width);
    while (freeze_rise < 0 && cyc < t0 + 10) step();
    if (freeze_rise != t0) fail($sformatf("alert in clock %0d, expected %0d", freeze_rise, t0));
    e = model_parity(freeze_rise, 1);
    if (in_window) begin
      crc_escalations++;
      crc_escalate_ok = 1;
    end
    wait_idle(20000);
    crc_escalate_ok = 0;
    check_edges();
    if (e.owner_cmd != in_window) fail($sformatf("model: drift read %0d clocks before the alert", back));
    if (in_window) begin
      check_commands(e, 0);
      if (seen_drift != 2'b10) fail($sformatf("drift_restart %b, expected 10", seen_drift));
      if (par_replays[B_FULL] != par_before + 1 || crc_replays[B_FULL] != crc_before)
        fail("CRC pulse with a drift read in the window not recovered as a parity error");
    end else begin
      if (err_placed.size() != 0) fail($sformatf("%0d recovery commands", err_placed.size()));
      if (seen_drift != 2'b00) fail($sformatf("drift_restart %b, expected 00", seen_drift));
      if (par_replays[B_FULL] != par_before || crc_replays[B_FULL] != crc_before + 1)
        fail("CRC pulse with a drift read before the window not replayed as a CRC error");
    end
    if (rb_at < 0) fail("no rollback");
  endtask

  task automatic run_windows();
    pulse_t p;
    longint t0;
    wait_idle(20000);
    wait_clocks(crc_win + 4);

    // Drift read one clock before the window, then at its first clock
    section = "window edge, drift read";
    crc_edge(par_win + 1);
    wait_clocks(crc_win + 4);
    crc_edge(par_win);
    wait_clocks(crc_win + 4);

    // REF, ZQCS and the MPR exit of drift on rank 0 and a power-up MRS one
    // clock before the window, the same kinds on rank 1 and a later power-up
    // MRS at its first clock. The earlier power-up MRS goes to rank 1,
    // because two MRS to one rank in one clock would break tMRD.
    section = "window edge, marks";
    for (int r = 0; r < RANKS; r++) begin
      issue(make(`SCD_CMD_PREA, r, `SCD_SRC_DRIFT, 0, 18'h400, 0));
      issue(make(`SCD_CMD_MRS, r, `SCD_SRC_DRIFT, 3, 18'h00004, 0));
    end
    wait_clocks(par_win + 20);
    init_busy = 1;
    t0 = cyc + par_win + 20;
    p = pulse_at(t0, 30);
    place_before(t0, par_win + 1, make(`SCD_CMD_REF, 0, `SCD_SRC_REF, 0, 0, 0));
    place_before(t0, par_win + 1, make(`SCD_CMD_ZQCS, 0, `SCD_SRC_REF, 0, 0, 0));
    place_before(t0, par_win + 1, make(`SCD_CMD_MRS, 0, `SCD_SRC_DRIFT, 3, 18'h00000, 0));
    place_before(t0, par_win + 1, make(`SCD_CMD_MRS, 1, `SCD_SRC_INIT, 4, 18'h00800, 0));
    place_before(t0, par_win, make(`SCD_CMD_REF, 1, `SCD_SRC_REF, 0, 0, 0));
    place_before(t0, par_win, make(`SCD_CMD_ZQCS, 1, `SCD_SRC_REF, 0, 0, 0));
    place_before(t0, par_win, make(`SCD_CMD_MRS, 1, `SCD_SRC_DRIFT, 3, 18'h00000, 0));
    place_before(t0, par_win, make(`SCD_CMD_MRS, 0, `SCD_SRC_INIT, 2, 18'h00000, 0));
    parity_case(30, 1, 0, 0, 0, p.start);
    init_busy = 0;
    check_edges();
    if (seen_redo_ref != 2'b10) fail($sformatf("redo_ref %b, expected 10", seen_redo_ref));
    if (seen_redo_zqcs != 2'b10) fail($sformatf("redo_zqcs %b, expected 10", seen_redo_zqcs));
    if (seen_drift != 2'b10) fail($sformatf("drift_restart %b, expected 10", seen_drift));
    if (!seen_init_redo || seen_init_index != 2)
      fail($sformatf("init redo %0d index %0d, expected MR2", seen_init_redo, seen_init_index));
    if (placed_count(0, `SCD_CMD_MRS, 3, 0) != 0 || placed_count(1, `SCD_CMD_MRS, 3, 0) != 1)
      fail($sformatf("MR3 restores %0d on rank 0 and %0d on rank 1, expected 0 and 1",
                     placed_count(0, `SCD_CMD_MRS, 3, 0), placed_count(1, `SCD_CMD_MRS, 3, 0)));
    wait_clocks(crc_win + 4);

    // Power-down entry of rank 1 one clock before the window and of rank 0
    // at its first clock: only rank 0 is woken, and rank 1 is left out
    section = "window edge, power-down";
    t0 = cyc + par_win + 20;
    p = pulse_at(t0, 30);
    place_before(t0, par_win + 1, make(`SCD_CMD_PDE, 1, `SCD_SRC_REF, 0, 0, 0));
    place_before(t0, par_win, make(`SCD_CMD_PDE, 0, `SCD_SRC_REF, 0, 0, 0));
    rank_pd = 2'b11;
    parity_case(30, 1, 0, 0, 0, p.start);
    check_edges();
    if (placed_count(1, `SCD_CMD_PREA, 0, 0) != 0 || placed_count(1, `SCD_CMD_PDX, 0, 0) != 0)
      fail("rank 1, asleep before the window, taken into the recovery");
    if (placed_count(0, `SCD_CMD_PDX, 0, 0) != 1) fail("rank 0 not woken");
    rank_pd = 2'b00;
    issue(make(`SCD_CMD_PDX, 1, `SCD_SRC_REF, 0, 0, 0));
    wait_clocks(crc_win + 4);

    // Gear-down MR3 and its sync pulse: the MR3 of rank 0 one clock before
    // the window and that of rank 1 at its first clock. Only rank 1 gets the
    // MR3 again.
    section = "window edge, gear-down";
    cfg_feat[`SCD_FEAT_GEAR_DOWN] = 1;
    t0 = cyc + par_win + 20;
    p = pulse_at(t0, 30);
    place_before(t0, par_win + 1, make(`SCD_CMD_MRS, 0, `SCD_SRC_INIT, 3, mr_value(0, 3), 7'b0000010));
    place_before(t0, par_win, make(`SCD_CMD_MRS, 1, `SCD_SRC_INIT, 3, mr_value(1, 3), 7'b0000010));
    place_before(t0, par_win - 1, make(`SCD_CMD_NOP, 0, `SCD_SRC_INIT, 0, 0, 0));
    place_before(t0, par_win - 2, make(`SCD_CMD_NOP, 1, `SCD_SRC_INIT, 0, 0, 0));
    parity_case(30, 1, 0, 0, 0, p.start);
    check_edges();
    if (placed_count(0, `SCD_CMD_MRS, 3, 1) != 0 || placed_count(1, `SCD_CMD_MRS, 3, 1) != 1)
      fail($sformatf("gear-down MR3 sent %0d times to rank 0 and %0d to rank 1, expected 0 and 1",
                     placed_count(0, `SCD_CMD_MRS, 3, 1), placed_count(1, `SCD_CMD_MRS, 3, 1)));
    cfg_feat[`SCD_FEAT_GEAR_DOWN] = 0;
    wait_clocks(crc_win + 4);
  endtask

  // History log at the edges of the parity window. A command placed in T0
  // is in the window, so it is logged when it is the only one there.
  task automatic log_case(input int back_old, input int back_new);
    pulse_t p;
    longint t0;
    clear_observation();
    t0 = cyc + par_win + 20;
    p = pulse_at(t0, crc_pw);
    p = add_pulse(p.start, p.width);
    place_before(t0, back_old, make(`SCD_CMD_ACT, 0, `SCD_SRC_SCHED, 5, 18'h01234, 0));
    place_before(t0, back_new, make(`SCD_CMD_PRE, 1, `SCD_SRC_REF, 6, 18'h00000, 0));
    while (freeze_rise < 0 && cyc < t0 + 10) step();
    if (freeze_rise != t0) fail($sformatf("alert in clock %0d, expected %0d", freeze_rise, t0));
    wait_idle(20000);
    check_edges();
    check_log();
    wait_clocks(crc_win + 4);
  endtask

  task automatic run_log_window();
    section = "log, first clock of the window";
    log_case(par_win + 1, par_win);
    section = "log, alert clock";
    log_case(par_win + 1, 0);
  endtask

  // An alert CRC_WIN clocks after the rollback continues the series of
  // consecutive replays, and one a clock later starts a new series.
  task automatic run_replay_edge();
    pulse_t p;
    longint t0;
    logic [31:0] v;
    wait_clocks(crc_win + 4);
    section = "consecutive replay edge";
    clear_observation();
    p = add_pulse(4 * cyc + 6, crc_pw);
    while (rb_at < 0 && cyc < p.start / 4 + 200) step();
    step();
    reg_read(REG_STATUS, v);
    if (v[15:8] != 1) fail($sformatf("REPLAY_RUN %0d after the first replay", v[15:8]));
    for (int i = 0; i < 2; i++) begin
      t0 = rb_at + crc_win + i;
      p = pulse_at(t0, crc_pw);
      if (p.start <= 4 * cyc + 3) fail("pulse of the consecutive replay edge too late");
      p = add_pulse(p.start, p.width);
      clear_observation();
      while (rb_at < 0 && cyc < t0 + 200) step();
      if (first_t0 != t0) fail($sformatf("alert in clock %0d, expected %0d", first_t0, t0));
      step();
      reg_read(REG_STATUS, v);
      if (i == 0 && v[15:8] != 2)
        fail($sformatf("REPLAY_RUN %0d for an alert CRC_WIN clocks after the rollback, expected 2", v[15:8]));
      if (i == 1 && v[15:8] != 1)
        fail($sformatf("REPLAY_RUN %0d for an alert CRC_WIN + 1 clocks after the rollback, expected 1",
                       v[15:8]));
    end
    wait_idle(20000);
  endtask

  // Minimal and single-feature builds under the same pulses
  function automatic void check_builds();
    if (alerts[B_MIN] != filtered_pulses || alerts[B_FULL] != filtered_pulses)
      fail($sformatf("int_alert %0d / %0d, filtered pulses %0d", alerts[B_FULL], alerts[B_MIN],
                     filtered_pulses));
    if (par_replays[B_MIN] != 0 || crc_replays[B_MIN] != 0) fail("minimal build replayed");
    if (par_replays[B_CRC] != crc_escalations) fail("CRC-only build ran a parity replay");
    if (crc_replays[B_PAR] != 0) fail("parity-only build ran a CRC replay");
  endfunction

  task automatic check_alert_counts();
    logic [31:0] full, minimal;
    reg_read(REG_ALERT_CNT, full, B_FULL);
    reg_read(REG_ALERT_CNT, minimal, B_MIN);
    if (full != minimal) fail("minimal build counts alerts differently");
  endtask

  // ==========================================================================
  // Halt and re-initialization
  // ==========================================================================
  // ALERT_n is held low past the stuck width. ABANDON must end the freeze of
  // the recovery in every build by taking the channel to the halt: the flush
  // waits for the reads in flight, and no recovery command or rollback
  // follows. INIT_START then closes, restarts the initialization once the
  // queues are empty and training and drift are idle, and ends the halt. A pulse that ends after the restart
  // starts no recovery.
  task automatic pulse_ctrl(input bit is_abandon);
    if (is_abandon) abandon = 1;
    else init_start = 1;
    step();
    abandon = 0;
    init_start = 0;
  endtask

  task automatic run_halt();
    int n;
    int rb_before;
    section = "halt";
    wait_idle(20000);
    traffic(20, 1);
    clear_observation();
    pulses.push_back('{start: 4 * cyc + 2, width: 1 << 30});
    filtered_pulses++;
    n = 0;
    while (!err_freeze[B_FULL] && n < 100) begin
      step();
      n++;
    end
    wait_clocks(stuck_ck / 4 + 20);
    if (!err_freeze[B_FULL] || !err_busy[B_FULL]) fail("stuck alert without the freeze");
    if (halted != '0) fail("halted before ABANDON");
    inflight_hold = 1 << 30;
    rb_before = rb_count[B_FULL];
    pulse_ctrl(1);
    wait_clocks(4);
    if (halted != '1) fail($sformatf("halted %b after ABANDON, every build halts", halted));
    if (err_flush != '0) fail("flush with a read in flight");
    if (!err_freeze[B_MIN]) fail("no freeze in the halt of the minimal build");
    inflight_hold = 1;
    wait_clocks(3);
    if (err_flush != '1) fail($sformatf("flush %b once no read is in flight", err_flush));
    if (err_busy[B_FULL]) fail("alert recovery still busy in the halt");
    if (m_mnt_valid != '0) fail("recovery command in the halt");
    wait_clocks(50);
    if (rb_count[B_FULL] != rb_before) fail("rollback in the halt");
    if (err_flush != '1 || err_close != '0) fail("halt left without INIT_START");
    queues_empty = 0;
    pulse_ctrl(0);
    wait_clocks(12);
    if (err_close != '1) fail("grants not closed after INIT_START");
    if (init_restart != '0) fail("restart with queued requests");
    // training still writing the taps of its ended step back
    train_idle = 0;
    queues_empty = 1;
    wait_clocks(30);
    if (init_restart != '0 || halted != '1) fail("restart before training and drift were idle");
    train_idle = 1;
    n = 0;
    while (!init_restart[B_FULL] && n < 20) begin
      step();
      n++;
    end
    if (init_restart != '1) fail($sformatf("restart %b, expected in every build together", init_restart));
    step();
    init_done = 0;
    if (halted != '0 || err_freeze[B_FULL]) fail("halt or freeze kept after the restart");
    dram_reset_n = 0;
    wait_clocks(10);
    foreach (pulses[i]) if (pulses[i].width == 1 << 30) pulses[i].width = int'(4 * cyc - pulses[i].start);
    wait_clocks(20);
    dram_reset_n = 1;
    init_done = 1;
    wait_clocks(20);
    if (err_busy[B_FULL] || err_freeze[B_FULL]) fail("a recovery started for the pulse that ended after the restart");
    pulse_ctrl(1);
    wait_clocks(20);
    if (halted != '1) fail("second ABANDON not taken");
    pulse_ctrl(0);
    n = 0;
    while (halted[B_FULL] && n < 40) begin
      step();
      n++;
    end
    if (halted != '0) fail("second halt not ended by INIT_START");
    wait_idle(20000);
    parity_case(30, 1, 0);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    logic [31:0] v;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    cfg_tim = '0;
    cfg_tim[`SCD_TIM_RP] = 8'(T_RP);
    cfg_tim[`SCD_TIM_MOD] = 8'(T_MOD);
    cfg_tim[`SCD_TIM_WL] = 8'(T_WL);
    cfg_tim[`SCD_TIM_CKESR] = 8'(T_CKESR);
    cfg_tim[`SCD_TIM_XS] = 16'(T_XS);
    cfg_tim[`SCD_TIM_XSDLL] = 16'(T_XSDLL);
    for (int i = 0; i < 14; i++) cfg_mr[i*32+:32] = $urandom;
    for (int r = 0; r < 2; r++) begin
      cfg_mr[(r*7+5)*32+4] = 1'b1;  // error status set in the active copy
      cfg_mr[(r*7+3)*32+2] = 1'b0;  // active copies in normal mode
      cfg_mr[(r*7+3)*32+4] = 1'b0;
      cfg_mr[(r*7+1)*32+7] = 1'b0;
      cfg_mr[(r*7+6)*32+7] = 1'b0;
    end
    alert_n = '1;
    bus_idle = 1;
    rd_fault_kind = 0;
    rd_fault_rank = 0;
    rd_fault_tag = 0;
    rd_fail_tag = 0;
    xreg_addr = 0;
    xreg_wdata = 0;
    m_mnt_ready = 0;
    bank_delay = 3;
    glitch_ck = 4;
    #1;

    reset_all(1);
    check_defaults();
    setup_registers(5, 10, 64, 120);
    run_alerts();
    run_ranks();
    run_gear();
    run_reads();
    run_windows();
    run_log_window();
    run_replay_edge();
    section = "builds";
    check_builds();
    check_alert_counts();
    reg_read(REG_REPLAY_CNT, v);
    if (v[15:0] != par_replays[B_FULL] || v[31:16] != crc_replays[B_FULL])
      fail($sformatf("REPLAY_COUNT %h, counted %0d parity %0d CRC", v, par_replays[B_FULL],
                     crc_replays[B_FULL]));
    reg_write(REG_REPLAY_CNT, 0);
    reg_read(REG_REPLAY_CNT, v);
    if (v != 0) fail("REPLAY_COUNT not cleared by a write");

    run_halt();

    // Reset in the middle of a recovery, then an alert in the first clocks
    section = "reset in recovery";
    begin
      pulse_t p;
      p = add_pulse(4 * cyc + 3, 30);
      while (err_placed.size() == 0 && cyc < 5000) step();
    end
    reset_all(0);
    if (err_freeze[B_FULL] || err_busy[B_FULL]) fail("busy after reset");
    setup_registers(4, 10, 64, 120);
    parity_case(30, 0, 0);

    if (errors != 0) begin
      $display("TEST tb_err FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST tb_err PASS");
    $finish;
  end

endmodule

bind scd_err scd_err_checker #(.RANKS(RANKS)) u_scd_err_checker (.*);
