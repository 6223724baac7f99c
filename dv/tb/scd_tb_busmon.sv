// ============================================================================
// scd_tb_busmon.sv : data bus idle time by cause
// ============================================================================
`include "scd_defs.vh"

module scd_tb_busmon #(
    parameter int RANKS = 2
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [`SCD_PHASES*`SCD_DRAM_ADDR_W-1:0] dfi_address,
    input logic [       `SCD_PHASES*`SCD_BA_W-1:0] dfi_bank,
    input logic [       `SCD_PHASES*`SCD_BG_W-1:0] dfi_bg,
    input logic [                 `SCD_PHASES-1:0] dfi_act_n,
    input logic [                 `SCD_PHASES-1:0] dfi_ras_n,
    input logic [                 `SCD_PHASES-1:0] dfi_cas_n,
    input logic [                 `SCD_PHASES-1:0] dfi_we_n,
    input logic [           `SCD_PHASES*RANKS-1:0] dfi_cs_n,
    input logic [                 `SCD_PHASES-1:0] dfi_reset_n,
    input logic                                    arvalid    [4],
    input logic                                    arready    [4],
    input logic                                    awvalid    [4],
    input logic                                    awready    [4]
);
  import scd_tb_pkg::*;

  localparam int PH = `SCD_PHASES;

  // ==========================================================================
  // Command and request log
  // ==========================================================================
  typedef enum int {
    CMD_ACT,
    CMD_RD,
    CMD_WR,
    CMD_PRE,
    CMD_PREA,
    CMD_REF,
    CMD_OTHER
  } cmd_kind_e;

  typedef struct {
    longint    ck;
    cmd_kind_e kind;
    int        rank;
    int        bank;
    bit        auto_pre;
  } cmd_t;

  typedef enum int {
    CAUSE_BUSY,
    CAUSE_RTW,
    CAUSE_WTR,
    CAUSE_ACT,
    CAUSE_CONFLICT,
    CAUSE_REFRESH,
    CAUSE_NO_REQUEST,
    CAUSE_OTHER,
    CAUSE_COUNT
  } cause_e;

  // Detail of the other cause, printed under the table
  typedef enum int {
    LATE_ACT,
    LATE_COLUMN,
    LATE_CCD,
    LATE_COUNT
  } late_e;

  scd_tb_env env;
  cmd_t      cmds           [$];
  longint    log_start;
  longint    accepted       [$];
  longint    accepted_total;
  bit        log_en;

  initial env = scd_tb_env::get();

  always @(posedge clk) begin
    cmd_t c;
    bit [2:0] code;
    if (!rst_n) begin
      cmds.delete();
      accepted.delete();
      accepted_total = 0;
      log_en = 0;
    end else begin
      if (!log_en) begin
        log_en    = 1;
        log_start = env.cycle;
      end

      // column and row commands
      for (int p = 0; p < PH; p++) begin
        for (int r = 0; r < RANKS; r++) begin
          if (dfi_cs_n[p*RANKS+r] || !dfi_reset_n[p]) continue;
          code       = {dfi_ras_n[p], dfi_cas_n[p], dfi_we_n[p]};
          c.ck       = 4 * env.cycle + p;
          c.rank     = r;
          c.bank     = {dfi_bg[p*`SCD_BG_W+:`SCD_BG_W], dfi_bank[p*`SCD_BA_W+:`SCD_BA_W]};
          c.auto_pre = dfi_address[p*`SCD_DRAM_ADDR_W+10];
          if (!dfi_act_n[p]) c.kind = CMD_ACT;
          else
            case (code)
              3'b101:  c.kind = CMD_RD;
              3'b100:  c.kind = CMD_WR;
              3'b010:  c.kind = c.auto_pre ? CMD_PREA : CMD_PRE;
              3'b001:  c.kind = CMD_REF;
              3'b111:  continue;
              default: c.kind = CMD_OTHER;
            endcase
          cmds.push_back(c);
        end
      end

      // lines accepted at the AXI ports
      for (int port = 0; port < 4; port++) begin
        if (arvalid[port] && arready[port]) accepted_total++;
        if (awvalid[port] && awready[port]) accepted_total++;
      end
      accepted.push_back(accepted_total);
    end
  end

  // ==========================================================================
  // Timing helpers
  // ==========================================================================
  function automatic int bank_group(int bank);
    return bank >> `SCD_BA_W;
  endfunction

  function automatic bit same_group(int bank_a, int bank_b);
    return bank_group(bank_a) == bank_group(bank_b);
  endfunction

  function automatic int burst_ck(cmd_t c);
    return (c.kind == CMD_WR) ? env.cfg.wburst_ck() : 4;
  endfunction

  function automatic int data_latency(cmd_t c);
    return (c.kind == CMD_WR) ? env.cfg.wl() : env.cfg.rl();
  endfunction

  function automatic longint burst_start(int index);
    return cmds[index].ck + data_latency(cmds[index]);
  endfunction

  function automatic int refresh_ck();
    case (env.cfg.fgr)
      1:       return env.cfg.trfc2;
      2:       return env.cfg.trfc4;
      default: return env.cfg.trfc1;
    endcase
  endfunction

  // Earliest CK at which the bank's row is closed after a column command
  // with auto-precharge
  function automatic longint auto_pre_ck(cmd_t c, longint act_ck);
    longint t;
    if (c.kind == CMD_RD) t = c.ck + env.cfg.al + env.cfg.trtp;
    else t = c.ck + env.cfg.wl() + burst_ck(c) + env.cfg.twr;
    if (t < act_ck + env.cfg.tras) t = act_ck + env.cfg.tras;
    return t;
  endfunction

  // ==========================================================================
  // Bounds on one column command
  // ==========================================================================
  // Each bound is the earliest CK the command could have been placed if only
  // that constraint held, tagged with the cause it stands for.
  typedef struct {
    longint ck;
    int     cause;
    int     late;
  } bound_t;

  function automatic void add_bound(ref bound_t list[$], input longint ck, input int cause,
                                    input int late);
    bound_t b;
    b.ck    = ck;
    b.cause = cause;
    b.late  = late;
    list.push_back(b);
  endfunction

  // Bounds on one ACT: tRRD and tFAW from the ACT history, the precharge and
  // tRC of its bank, and tRFC of the last REF
  function automatic void act_bounds(
      input int act_index, output longint faw_ck, output longint rrd_ck, output longint pre_ck,
      output longint rc_ck, output longint ref_ck, output bit pre_for_ref);
    cmd_t a;
    int   seen_act;
    a           = cmds[act_index];
    faw_ck      = NEVER;
    rrd_ck      = NEVER;
    pre_ck      = NEVER;
    rc_ck       = NEVER;
    ref_ck      = NEVER;
    pre_for_ref = 0;
    seen_act    = 0;
    for (int i = act_index - 1; i >= 0; i--) begin
      cmd_t c;
      c = cmds[i];
      if (a.ck - c.ck >= 4 * refresh_ck()) break;
      if (c.rank != a.rank) continue;
      case (c.kind)
        CMD_ACT: begin
          seen_act++;
          if (seen_act == 1)
            rrd_ck = c.ck + (same_group(c.bank, a.bank) ? env.cfg.trrd_l : env.cfg.trrd_s);
          if (seen_act == 4) faw_ck = c.ck + env.cfg.tfaw;
          if (c.bank == a.bank && rc_ck == NEVER) begin
            rc_ck = c.ck + env.cfg.trc;
            // that row closed by auto-precharge of its last access
            if (pre_ck == NEVER) begin
              for (int j = act_index - 1; j > i; j--) begin
                if (cmds[j].bank != a.bank || cmds[j].rank != a.rank) continue;
                if (!(cmds[j].kind inside {CMD_RD, CMD_WR})) continue;
                if (cmds[j].auto_pre) pre_ck = auto_pre_ck(cmds[j], c.ck) + env.cfg.trp;
                break;
              end
            end
          end
        end
        CMD_PRE: begin
          if (c.bank == a.bank && pre_ck == NEVER && rc_ck == NEVER) begin
            pre_ck      = c.ck + env.cfg.trp;
            pre_for_ref = ref_ck != NEVER;
          end
        end
        CMD_PREA: begin
          if (pre_ck == NEVER && rc_ck == NEVER) begin
            pre_ck = c.ck + env.cfg.trp;
            pre_for_ref = ref_ck != NEVER;
          end
        end
        CMD_REF: if (ref_ck == NEVER) ref_ck = c.ck + refresh_ck();
        default: ;
      endcase
      if (seen_act >= 4 && rc_ck != NEVER && ref_ck != NEVER) break;
    end
  endfunction

  function automatic void column_bounds(int index, ref bound_t list[$]);
    cmd_t n;
    int   act_index;
    int   seen_column;
    longint faw_ck, rrd_ck, pre_ck, rc_ck, ref_ck;
    bit pre_for_ref;
    n = cmds[index];
    list.delete();

    // turnaround and tCCD from earlier column commands of the rank
    seen_column = 0;
    for (int i = index - 1; i >= 0 && seen_column < 24; i--) begin
      cmd_t c;
      c = cmds[i];
      if (c.rank != n.rank || !(c.kind inside {CMD_RD, CMD_WR})) continue;
      seen_column++;
      if (n.kind == CMD_RD && c.kind == CMD_WR)
        add_bound(list, c.ck + env.cfg.wl() + burst_ck(c) + (same_group(c.bank, n.bank
                  ) ? env.cfg.twtr_l : env.cfg.twtr_s), CAUSE_WTR, 0);
      if (n.kind == CMD_WR && c.kind == CMD_RD) add_bound(list, c.ck + env.cfg.trtw, CAUSE_RTW, 0);
      if (seen_column <= 2)
        add_bound(list, c.ck + (same_group(c.bank, n.bank) ? env.cfg.tccd_l : env.cfg.tccd_s),
                  CAUSE_OTHER, LATE_CCD);
    end

    // the ACT that opened the row
    act_index = -1;
    for (int i = index - 1; i >= 0; i--) begin
      if (cmds[i].rank == n.rank && cmds[i].kind == CMD_ACT && cmds[i].bank == n.bank) begin
        act_index = i;
        break;
      end
    end
    if (act_index < 0) return;
    add_bound(list, cmds[act_index].ck + env.cfg.trcd - env.cfg.al, CAUSE_OTHER, LATE_ACT);

    // bounds on that ACT from the ACT history, the bank's precharge and refresh
    act_bounds(act_index, faw_ck, rrd_ck, pre_ck, rc_ck, ref_ck, pre_for_ref);
    if (faw_ck != NEVER) add_bound(list, faw_ck + env.cfg.trcd, CAUSE_ACT, 0);
    if (rrd_ck != NEVER) add_bound(list, rrd_ck + env.cfg.trcd, CAUSE_ACT, 0);
    if (rc_ck != NEVER) add_bound(list, rc_ck + env.cfg.trcd, CAUSE_CONFLICT, 0);
    if (pre_ck != NEVER)
      add_bound(list, pre_ck + env.cfg.trcd, pre_for_ref ? CAUSE_REFRESH : CAUSE_CONFLICT, 0);
    if (ref_ck != NEVER) add_bound(list, ref_ck + env.cfg.trcd, CAUSE_REFRESH, 0);
  endfunction

  // ==========================================================================
  // Report
  // ==========================================================================
  // Every CK of the window is placed on the DRAM data bus as the device sees
  // it (command CK plus RL or WL), so the busy share can differ from the PHY
  // count by the bursts that straddle the window edges. An idle CK with no
  // request open at the ports is charged to the lack of requests. Any other
  // idle CK goes to the first of refresh, turnaround, tFAW and tRRD, and row
  // conflict whose bound still forbids the next burst on the bus there.
  longint tally[CAUSE_COUNT];
  longint late_tally[LATE_COUNT];
  longint act_first[CAUSE_COUNT];
  longint act_delay[CAUSE_COUNT];
  longint act_count;
  longint hit_count;
  longint column_count;
  longint switch_count;

  function automatic void report(input longint first_clock, input longint clocks,
                                 input string label);
    longint from_ck, to_ck;
    bit     busy         [];
    int     burst_index  [$          ];
    int     next;
    bound_t list         [$          ];
    int     list_for;
    longint issued_before[$          ];
    longint issued;
    int     last_kind;
    real    total;
    string  names        [CAUSE_COUNT];
    string  late_names   [LATE_COUNT ];

    from_ck = 4 * first_clock;
    to_ck   = 4 * (first_clock + clocks);
    busy    = new[to_ck - from_ck];
    foreach (tally[i]) tally[i] = 0;
    foreach (late_tally[i]) late_tally[i] = 0;
    foreach (act_first[i]) act_first[i] = 0;
    act_count    = 0;
    hit_count    = 0;
    column_count = 0;
    switch_count = 0;

    // bursts on the data bus
    issued    = 0;
    last_kind = -1;
    foreach (cmds[i]) begin
      longint start;
      if (cmds[i].kind inside {CMD_RD, CMD_WR}) issued++;
      issued_before.push_back(issued);
      if (cmds[i].kind == CMD_ACT && cmds[i].ck >= from_ck && cmds[i].ck < to_ck) act_count++;
      if (!(cmds[i].kind inside {CMD_RD, CMD_WR})) continue;
      start = cmds[i].ck + data_latency(cmds[i]);
      if (start + burst_ck(cmds[i]) <= from_ck) continue;
      burst_index.push_back(i);
      if (start >= to_ck) continue;
      column_count++;
      if (last_kind >= 0 && last_kind != cmds[i].kind) switch_count++;
      last_kind = cmds[i].kind;
      for (longint t = start; t < start + burst_ck(cmds[i]); t++) begin
        if (t >= from_ck && t < to_ck) busy[t-from_ck] = 1;
      end
    end

    // row hits: column commands with no ACT to their bank since the last one
    foreach (burst_index[k]) begin
      int i;
      i = burst_index[k];
      if (cmds[i].ck + data_latency(cmds[i]) >= to_ck) continue;
      for (int j = i - 1; j >= 0; j--) begin
        if (cmds[j].rank != cmds[i].rank) continue;
        if (cmds[j].kind inside {CMD_PREA, CMD_REF}) break;
        if (cmds[j].bank != cmds[i].bank) continue;
        if (cmds[j].kind inside {CMD_RD, CMD_WR} && !cmds[j].auto_pre) hit_count++;
        if (cmds[j].kind inside {CMD_RD, CMD_WR, CMD_ACT, CMD_PRE}) break;
      end
    end

    // idle CK by cause
    next     = 0;
    list_for = -1;
    for (longint t = from_ck; t < to_ck; t++) begin
      int     i;
      longint c_t;
      longint clock, open;
      bit forbid     [CAUSE_COUNT];
      bit late_forbid[ LATE_COUNT];
      int late;
      if (busy[t-from_ck]) begin
        tally[CAUSE_BUSY]++;
        act_first[CAUSE_BUSY]++;
        continue;
      end
      while (next < burst_index.size() && burst_start(burst_index[next]) <= t) next++;
      if (next >= burst_index.size()) begin
        tally[CAUSE_OTHER]++;
        act_first[CAUSE_OTHER]++;
        late_tally[LATE_COLUMN]++;
        continue;
      end
      i = burst_index[next];
      c_t = t - data_latency(cmds[i]);

      // requests open at the ports, less the column commands placed
      clock = c_t / 4 - log_start;
      if (clock < 0) clock = 0;
      if (clock >= accepted.size()) clock = accepted.size() - 1;
      open = accepted[clock];
      for (int j = i; j >= 0; j--) begin
        if (cmds[j].ck <= c_t) begin
          open -= issued_before[j];
          break;
        end
      end
      if (open <= 0) begin
        tally[CAUSE_NO_REQUEST]++;
        act_first[CAUSE_NO_REQUEST]++;
        continue;
      end

      // constraints that still forbid the next burst at this CK
      if (list_for != i) begin
        column_bounds(i, list);
        list_for = i;
      end
      foreach (forbid[k]) forbid[k] = 0;
      foreach (late_forbid[k]) late_forbid[k] = 0;
      foreach (list[k]) begin
        if (list[k].ck <= c_t) continue;
        forbid[list[k].cause] = 1;
        if (list[k].cause == CAUSE_OTHER) late_forbid[list[k].late] = 1;
      end
      late = late_forbid[LATE_CCD] ? LATE_CCD : late_forbid[LATE_ACT] ? LATE_ACT : LATE_COLUMN;

      if (forbid[CAUSE_REFRESH]) tally[CAUSE_REFRESH]++;
      else if (forbid[CAUSE_RTW]) tally[CAUSE_RTW]++;
      else if (forbid[CAUSE_WTR]) tally[CAUSE_WTR]++;
      else if (forbid[CAUSE_ACT]) tally[CAUSE_ACT]++;
      else if (forbid[CAUSE_CONFLICT]) tally[CAUSE_CONFLICT]++;
      else begin
        tally[CAUSE_OTHER]++;
        late_tally[late]++;
      end

      if (forbid[CAUSE_REFRESH]) act_first[CAUSE_REFRESH]++;
      else if (forbid[CAUSE_ACT]) act_first[CAUSE_ACT]++;
      else if (forbid[CAUSE_RTW]) act_first[CAUSE_RTW]++;
      else if (forbid[CAUSE_WTR]) act_first[CAUSE_WTR]++;
      else if (forbid[CAUSE_CONFLICT]) act_first[CAUSE_CONFLICT]++;
      else act_first[CAUSE_OTHER]++;
    end

    // ACT delay past the tFAW and tRRD rhythm
    foreach (act_delay[k]) act_delay[k] = 0;
    foreach (cmds[i]) begin
      longint faw_ck, rrd_ck, pre_ck, rc_ck, ref_ck;
      longint rhythm, bank_ready, refresh_ready, excess, share;
      bit pre_for_ref;
      if (cmds[i].kind != CMD_ACT || cmds[i].ck < from_ck || cmds[i].ck >= to_ck) continue;
      act_bounds(i, faw_ck, rrd_ck, pre_ck, rc_ck, ref_ck, pre_for_ref);
      rhythm = (faw_ck > rrd_ck) ? faw_ck : rrd_ck;
      if (rhythm == NEVER) continue;
      excess = cmds[i].ck - rhythm;
      if (excess <= 0) continue;
      refresh_ready = ref_ck;
      bank_ready    = rc_ck;
      if (pre_for_ref && pre_ck > refresh_ready) refresh_ready = pre_ck;
      if (!pre_for_ref && pre_ck > bank_ready) bank_ready = pre_ck;
      share = refresh_ready - rhythm;
      if (share < 0) share = 0;
      if (share > excess) share = excess;
      act_delay[CAUSE_REFRESH] += share;
      excess -= share;
      share = bank_ready - rhythm;
      if (share < 0) share = 0;
      if (share > excess) share = excess;
      act_delay[CAUSE_CONFLICT] += share;
      act_delay[CAUSE_OTHER] += excess - share;
    end

    // table
    names[CAUSE_BUSY]       = "data transfer";
    names[CAUSE_RTW]        = "read-to-write turnaround";
    names[CAUSE_WTR]        = "write-to-read turnaround";
    names[CAUSE_ACT]        = "activate-limited, tFAW or tRRD";
    names[CAUSE_CONFLICT]   = "row conflict, precharge and activate";
    names[CAUSE_REFRESH]    = "refresh";
    names[CAUSE_NO_REQUEST] = "no request open at the ports";
    names[CAUSE_OTHER]      = "other";
    late_names[LATE_ACT]    = "ACT placed after its timing allowed";
    late_names[LATE_COLUMN] = "column command placed after its timing allowed";
    late_names[LATE_CCD]    = "tCCD between column commands";
    total                   = real'(to_ck - from_ck);
    $display("BUSMON %s: data bus time over clocks %0d to %0d", label, first_clock,
             first_clock + clocks);
    $display("BUSMON %s: %-40s %10s %8s", label, "cause", "clocks", "percent");
    for (int k = 0; k < CAUSE_COUNT; k++) begin
      $display("BUSMON %s: %-40s %10.2f %8.1f", label, names[k], real'(tally[k]) / 4.0,
               100.0 * real'(tally[k]) / total);
      if (k == CAUSE_BUSY)
        $display(
            "BUSMON %s: %-40s %10.2f %8.1f",
            label,
            "idle total",
            real'(to_ck - from_ck - tally[k]) / 4.0,
            100.0 - 100.0 * real'(tally[k]) / total
        );
    end
    for (int k = 0; k < LATE_COUNT; k++) begin
      $display("BUSMON %s: other, %-33s %10.2f %8.1f", label, late_names[k],
               real'(late_tally[k]) / 4.0, 100.0 * real'(late_tally[k]) / total);
    end
    $display(
        "BUSMON %s: with tFAW and tRRD charged ahead of turnaround: activate %0.1f, read-to-write %0.1f, write-to-read %0.1f, row conflict %0.1f, other %0.1f percent",
        label, 100.0 * real'(act_first[CAUSE_ACT]) / total,
        100.0 * real'(act_first[CAUSE_RTW]) / total, 100.0 * real'(act_first[CAUSE_WTR]) / total,
        100.0 * real'(act_first[CAUSE_CONFLICT]) / total,
        100.0 * real'(act_first[CAUSE_OTHER]) / total);
    $display(
        "BUSMON %s: %0d bursts, %0d row hits, %0d direction switches, %0d ACT (%0.1f percent of the tFAW limit)",
        label, column_count, hit_count, switch_count, act_count,
        100.0 * real'(act_count) * real'(env.cfg.tfaw) / (4.0 * total));
    if (act_count > 0)
      $display(
          "BUSMON %s: ACT past the tFAW and tRRD rhythm by %0.2f CK per ACT: bank within tRP or tRC %0.2f, refresh %0.2f, no visible bound %0.2f",
          label,
          real'(act_delay[CAUSE_CONFLICT] + act_delay[CAUSE_REFRESH] + act_delay[CAUSE_OTHER]) / real'(act_count),
          real'(act_delay[CAUSE_CONFLICT]) / real'(act_count),
          real'(act_delay[CAUSE_REFRESH]) / real'(act_count),
          real'(act_delay[CAUSE_OTHER]) / real'(act_count)
      );
  endfunction

endmodule
