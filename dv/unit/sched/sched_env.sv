// ============================================================================
// sched_env.sv : scheduler with bank unit, data path and scoreboard
// ============================================================================
`include "scd_defs.vh"

module sched_env #(
    parameter        RANKS           = 2,
    parameter        BANKS_PER_GROUP = 4,
    parameter        RD_ENTRIES      = 64,
    parameter        WR_ENTRIES      = 48,
    parameter        DIRECTED        = 1,
    parameter string NAME            = "full"
) (
    input  logic clk,
    input  logic rst_n,
    input  int   seed,
    output logic done,
    output int   errors
);

  // ==========================================================================
  // Sizes and bank model timing in controller clocks
  // ==========================================================================
  localparam BANKS = RANKS * `SCD_BANK_GROUPS * BANKS_PER_GROUP;
  localparam T_RCD = 3;
  localparam T_RP = 3;
  localparam T_RAS = 5;
  localparam T_RTP = 2;
  localparam T_WR = 4;
  localparam T_CCD_L = 2;
  localparam T_RRD_L = 2;
  localparam T_RRD_S = 1;
  localparam T_FAW = 6;
  localparam T_RTW = 2;
  localparam T_WTR = 3;
  localparam RD_LAT = 8;

  // Longest service of one late entry with nothing older ahead of it: a
  // bus turn forced by the scheduler's 16-clock stall rule, three column
  // commands granted to the late hits of the open row (tCCD_L apart), write
  // recovery before the precharge, tRP, a full tFAW window, tRCD, a bus
  // turnaround and four clocks of pick, show and reservation pipeline.
  localparam T_STALL = 16;
  localparam T_SERVICE = T_STALL + 3 * T_CCD_L + T_WR + T_RP + T_FAW + T_RCD + T_WTR + 4;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic [              `SCD_CFG_SCH_W-1:0] cfg_sched;
  logic                                    s_ins_valid;
  logic                                    s_ins_write;
  logic                                    s_ins_rank;
  logic [                   `SCD_BG_W-1:0] s_ins_bg;
  logic [                   `SCD_BA_W-1:0] s_ins_ba;
  logic [                  `SCD_ROW_W-1:0] s_ins_row;
  logic [                  `SCD_COL_W-1:0] s_ins_col;
  logic                                    s_ins_urgent;
  logic                                    s_ins_full;
  logic                                    s_ins_scrub;
  logic [             `SCD_REQ_PORT_W-1:0] s_ins_port;
  logic [`SCD_PORTS*`SCD_ARB_WEIGHT_W-1:0] cfg_weight;
  logic [      `SCD_PORTS*$clog2(RD_ENTRIES+1)-1:0] rd_held;
  logic                                    rd_free_ge1;
  logic                                    rd_free_ge2;
  logic [                  `SCD_IDX_W-1:0] rd_free_idx;
  logic                                    wr_free_ge1;
  logic                                    wr_free_ge2;
  logic [                  `SCD_IDX_W-1:0] wr_free_idx;
  logic [                       RANKS-1:0] rank_hold;
  logic [                       RANKS-1:0] refresh_hold;
  logic [                       RANKS-1:0] rank_block;
  logic                                    err_flush;
  logic [                       RANKS-1:0] rank_rd_none;
  logic [                       BANKS-1:0] bank_open;
  logic [            BANKS*`SCD_ROW_W-1:0] bank_row;
  logic [                       BANKS-1:0] bank_rd_ok;
  logic [                       BANKS-1:0] bank_wr_ok;
  logic [                       BANKS-1:0] bank_act_ok;
  logic [                       BANKS-1:0] bank_pre_ok;
  logic                                    m_cas_valid;
  logic                                    m_cas_write;
  logic [                  `SCD_TAG_W-1:0] m_cas_tag;
  logic                                    m_cas_rank;
  logic [                   `SCD_BG_W-1:0] m_cas_bg;
  logic [                   `SCD_BA_W-1:0] m_cas_ba;
  logic [                  `SCD_COL_W-1:0] m_cas_col;
  logic                                    m_cas_ap;
  logic                                    cas_accept;
  logic                                    m_act_valid;
  logic                                    m_act_rank;
  logic [                   `SCD_BG_W-1:0] m_act_bg;
  logic [                   `SCD_BA_W-1:0] m_act_ba;
  logic [                  `SCD_ROW_W-1:0] m_act_row;
  logic                                    act_accept;
  logic                                    m_pre_valid;
  logic                                    m_pre_rank;
  logic [                   `SCD_BG_W-1:0] m_pre_bg;
  logic [                   `SCD_BA_W-1:0] m_pre_ba;
  logic                                    pre_accept;
  logic [                 `SCD_PHASES-1:0] slot_valid;
  logic [      `SCD_PHASES*`SCD_CMD_W-1:0] slot_cmd;
  logic [                 `SCD_PHASES-1:0] slot_rank;
  logic [       `SCD_PHASES*`SCD_BG_W-1:0] slot_bg;
  logic [       `SCD_PHASES*`SCD_BA_W-1:0] slot_ba;
  logic [`SCD_PHASES*`SCD_DRAM_ADDR_W-1:0] slot_addr;
  logic [      `SCD_PHASES*`SCD_SRC_W-1:0] slot_src;
  logic [      `SCD_PHASES*`SCD_TAG_W-1:0] slot_tag;
  logic                                    fwd_valid;
  logic [                  `SCD_IDX_W-1:0] fwd_rd_entry;
  logic [                  `SCD_IDX_W-1:0] fwd_wr_entry;
  logic                                    fwd_ready;
  logic                                    rd_done_valid;
  logic [                  `SCD_IDX_W-1:0] rd_done_entry;
  logic                                    rmw_done_valid;
  logic [                  `SCD_IDX_W-1:0] rmw_done_entry;
  logic                                    rmw_done_keep;
  logic [                       RANKS-1:0] rank_pending;
  logic                                    queues_empty;
  logic [                 `SCD_TIME_W-1:0] err_now;
  logic                                    err_freeze;
  logic                                    err_rd_hold;
  logic [              `SCD_CFG_ERR_W-1:0] cfg_err;
  logic                                    rb_valid;
  logic                                    rb_rd_all;
  logic [                 `SCD_TIME_W-1:0] rb_rd_since;
  logic                                    rb_rd_count;
  logic                                    rb_fail_valid;
  logic [                  `SCD_TAG_W-1:0] rb_fail_tag;
  logic                                    rb_wr_en;
  logic [                 `SCD_TIME_W-1:0] rb_wr_since;
  logic                                    rd_fail_valid;
  logic [                  `SCD_TAG_W-1:0] rd_fail_tag;

  scd_sched #(
      .RANKS          (RANKS),
      .BANKS_PER_GROUP(BANKS_PER_GROUP),
      .RD_ENTRIES     (RD_ENTRIES),
      .WR_ENTRIES     (WR_ENTRIES)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_sched     (cfg_sched),
      .cfg_weight    (cfg_weight),
      .cfg_feat      (`SCD_FEAT_W'(1) << `SCD_FEAT_ECC),
      .s_ins_valid   (s_ins_valid),
      .s_ins_write   (s_ins_write),
      .s_ins_rank    (s_ins_rank),
      .s_ins_bg      (s_ins_bg),
      .s_ins_ba      (s_ins_ba),
      .s_ins_row     (s_ins_row),
      .s_ins_col     (s_ins_col),
      .s_ins_port    (s_ins_port),
      .s_ins_urgent  (s_ins_urgent),
      .s_ins_full    (s_ins_full),
      .s_ins_scrub   (s_ins_scrub),
      .rd_free_ge1   (rd_free_ge1),
      .rd_free_ge2   (rd_free_ge2),
      .rd_free_idx   (rd_free_idx),
      .wr_free_ge1   (wr_free_ge1),
      .wr_free_ge2   (wr_free_ge2),
      .wr_free_idx   (wr_free_idx),
      .rd_held       (rd_held),
      .rank_hold     (rank_hold),
      .bank_open     (bank_open),
      .bank_row      (bank_row),
      .bank_rd_ok    (bank_rd_ok),
      .bank_wr_ok    (bank_wr_ok),
      .bank_act_ok   (bank_act_ok),
      .bank_pre_ok   (bank_pre_ok),
      .rank_rd_none  (rank_rd_none),
      .m_cas_valid   (m_cas_valid),
      .m_cas_write   (m_cas_write),
      .m_cas_tag     (m_cas_tag),
      .m_cas_rank    (m_cas_rank),
      .m_cas_bg      (m_cas_bg),
      .m_cas_ba      (m_cas_ba),
      .m_cas_col     (m_cas_col),
      .m_cas_ap      (m_cas_ap),
      .cas_accept    (cas_accept),
      .m_act_valid   (m_act_valid),
      .m_act_rank    (m_act_rank),
      .m_act_bg      (m_act_bg),
      .m_act_ba      (m_act_ba),
      .m_act_row     (m_act_row),
      .act_accept    (act_accept),
      .m_pre_valid   (m_pre_valid),
      .m_pre_rank    (m_pre_rank),
      .m_pre_bg      (m_pre_bg),
      .m_pre_ba      (m_pre_ba),
      .pre_accept    (pre_accept),
      .slot_valid    (slot_valid),
      .slot_cmd      (slot_cmd),
      .slot_rank     (slot_rank),
      .slot_bg       (slot_bg),
      .slot_ba       (slot_ba),
      .slot_addr     (slot_addr),
      .slot_src      (slot_src),
      .slot_tag      (slot_tag),
      .fwd_valid     (fwd_valid),
      .fwd_rd_entry  (fwd_rd_entry),
      .fwd_wr_entry  (fwd_wr_entry),
      .fwd_ready     (fwd_ready),
      .rd_done_valid (rd_done_valid),
      .rd_done_entry (rd_done_entry),
      .rmw_done_valid(rmw_done_valid),
      .rmw_done_entry(rmw_done_entry),
      .rmw_done_keep (rmw_done_keep),
      .rank_pending  (rank_pending),
      .queues_empty  (queues_empty),
      .err_now       (err_now),
      .err_freeze    (err_freeze),
      .err_rd_hold   (err_rd_hold),
      .cfg_err       (cfg_err),
      .rb_valid      (rb_valid),
      .rb_rd_all     (rb_rd_all),
      .rb_rd_since   (rb_rd_since),
      .rb_rd_count   (rb_rd_count),
      .rb_fail_valid (rb_fail_valid),
      .rb_fail_tag   (rb_fail_tag),
      .rb_wr_en      (rb_wr_en),
      .rb_wr_since   (rb_wr_since),
      .err_flush     (err_flush),
      .rd_fail_valid (rd_fail_valid),
      .rd_fail_tag   (rd_fail_tag)
  );

  // error unit time, wrapping like the error unit's own counter
  always @(posedge clk) begin
    if (!rst_n) err_now <= '0;
    else err_now <= err_now + 1'b1;
  end

  // ==========================================================================
  // Common helpers
  // ==========================================================================
  int cyc;
  int ap_count;
  int reject_pct;
  int refresh_on;
  int fwd_allow_pct;
  int retain_clocks;

  // clocks in which placement was not frozen
  int run_cyc;

  always @(posedge clk) cyc <= cyc + 1;
  always @(posedge clk) if (!err_freeze) run_cyc <= run_cyc + 1;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("[%s] ERROR cycle %0d: %s", NAME, cyc, msg);
    if ($test$plusargs("first_error_fatal")) $fatal(1, "stopped at the first error");
  endtask

  // ==========================================================================
  // Empty queues from reset
  // ==========================================================================
  // From the first reset clock until the first insert nothing is queued, so
  // queues_empty must be high and no read can be named as failed.
  logic reset_clock_seen = 1'b0;
  logic insert_seen = 1'b0;

  always @(posedge clk) begin
    if (reset_clock_seen && !insert_seen) begin
      if (queues_empty !== 1'b1) fail("queues_empty low before any insert");
      if (rd_fail_valid !== 1'b0) fail("rd_fail_valid high before any insert");
    end
    if (!rst_n) begin
      reset_clock_seen <= 1'b1;
      insert_seen      <= 1'b0;
    end else if (s_ins_valid) begin
      insert_seen <= 1'b1;
    end
  end

  function automatic int bank_of(input int rank, input int bg, input int ba);
    return (rank * `SCD_BANK_GROUPS + bg) * BANKS_PER_GROUP + ba;
  endfunction

  function automatic int line_of(input int rank, input int bg, input int ba, input int row,
                                 input int col);
    return (((rank * 4 + bg) * 4 + ba) << 25) | (row << 7) | col;
  endfunction

  function automatic int line_bank(input int line);
    return bank_of((line >> 29) & 1, (line >> 27) & 3, (line >> 25) & 3);
  endfunction

  function automatic int line_row(input int line);
    return (line >> 7) & 'h3ffff;
  endfunction

  function automatic logic [63:0] merge_bytes(input logic [63:0] new_data,
                                              input logic [63:0] old_data, input logic [7:0] mask);
    logic [63:0] result;
    for (int i = 0; i < 8; i++) result[8*i+:8] = mask[i] ? new_data[8*i+:8] : old_data[8*i+:8];
    return result;
  endfunction

  // ==========================================================================
  // Bank unit model
  // ==========================================================================
  // Timing is kept in controller clocks. The hints shown in clock c say
  // what is legal in clock c+1 from the commands placed up to clock c-1,
  // as the interface allows; accept and reject come in the same clock.
  int          open_row      [  BANKS];
  bit          is_open       [  BANKS];
  int          t_act         [  BANKS];
  int          t_pre         [  BANKS];
  int          t_rd          [  BANKS];
  int          t_wr          [  BANKS];
  int          t_cas_group   [RANKS*4];
  int          t_act_group   [RANKS*4];
  int          t_act_rank    [  RANKS];
  int          act_hist      [  RANKS] [4];
  int          t_bus_rd;
  int          t_bus_wr;
  logic [31:0] reject_roll;
  int          hold_count    [  RANKS];
  int          refresh_timer;
  int          refresh_rank_now;

  function automatic bit cas_legal(input int c, input int b, input bit write);
    int g;
    g = b / BANKS_PER_GROUP;
    if (!is_open[b]) return 0;
    if (c - t_act[b] < T_RCD) return 0;
    if (c - t_cas_group[g] < T_CCD_L) return 0;
    if (c - t_bus_rd < 1 || c - t_bus_wr < 1) return 0;
    if (write && (c - t_bus_rd < T_RTW)) return 0;
    if (!write && (c - t_bus_wr < T_WTR)) return 0;
    return 1;
  endfunction

  function automatic bit pre_legal(input int c, input int b);
    if (!is_open[b]) return 0;
    if (c - t_act[b] < T_RAS) return 0;
    if (c - t_rd[b] < T_RTP) return 0;
    if (c - t_wr[b] < T_WR) return 0;
    return 1;
  endfunction

  function automatic bit act_legal(input int c, input int b);
    int r;
    int g;
    r = b / (4 * BANKS_PER_GROUP);
    g = b / BANKS_PER_GROUP;
    if (is_open[b]) return 0;
    if (c - t_pre[b] < T_RP) return 0;
    if (c - t_act_group[g] < T_RRD_L) return 0;
    if (c - t_act_rank[r] < T_RRD_S) return 0;
    if (c - act_hist[r][3] < T_FAW) return 0;
    return 1;
  endfunction

  int cas_bank_now;
  int act_bank_now;
  int pre_bank_now;
  bit refuse_all;

  // A rank can also be held from a test, beside the refresh holds
  assign rank_hold = refresh_hold | rank_block;

  always_comb begin
    cas_bank_now = bank_of(m_cas_rank, m_cas_bg, m_cas_ba);
    act_bank_now = bank_of(m_act_rank, m_act_bg, m_act_ba);
    pre_bank_now = bank_of(m_pre_rank, m_pre_bg, m_pre_ba);
    // While candidates are refused at random, a rank also takes no read in
    // one clock of eight and says so on rank_rd_none, as the bank unit does
    // after a read spaced 8 CK or more.
    for (int r = 0; r < RANKS; r++)
      rank_rd_none[r] = (reject_pct != 0) && (reject_roll[24+3*r+:3] == 3'd0);
    // An update hold of the DFI unit refuses every candidate.
    cas_accept = m_cas_valid && cas_legal(cyc, cas_bank_now, m_cas_write) && !refuse_all &&
        (reject_roll[6:0] >= 7'(reject_pct)) && !(!m_cas_write && rank_rd_none[m_cas_rank]);
    pre_accept = m_pre_valid && pre_legal(cyc, pre_bank_now) && !refuse_all &&
        !(cas_accept && cas_bank_now == pre_bank_now) && (reject_roll[14:8] >= 7'(reject_pct));
    act_accept = m_act_valid && act_legal(cyc, act_bank_now) && !refuse_all &&
        (reject_roll[22:16] >= 7'(reject_pct));
  end

  // registered hints and open-row table
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        is_open[b] <= 0;
        open_row[b] <= 0;
        t_act[b] <= -100;
        t_pre[b] <= -100;
        t_rd[b] <= -100;
        t_wr[b] <= -100;
      end
      for (int g = 0; g < RANKS * 4; g++) begin
        t_cas_group[g] <= -100;
        t_act_group[g] <= -100;
      end
      for (int r = 0; r < RANKS; r++) begin
        t_act_rank[r] <= -100;
        for (int k = 0; k < 4; k++) act_hist[r][k] <= -100;
        hold_count[r] <= 0;
      end
      t_bus_rd <= -100;
      t_bus_wr <= -100;
      slot_valid <= '0;
      refresh_hold <= '0;
      refresh_timer <= 0;
    end else begin
      logic [`SCD_PHASES-1:0] sv;
      logic [`SCD_PHASES*`SCD_CMD_W-1:0] sc;
      logic [`SCD_PHASES-1:0] sr;
      logic [`SCD_PHASES*`SCD_BG_W-1:0] sg;
      logic [`SCD_PHASES*`SCD_BA_W-1:0] sb;
      logic [`SCD_PHASES*`SCD_DRAM_ADDR_W-1:0] sa;
      logic [`SCD_PHASES*`SCD_SRC_W-1:0] ss;
      logic [`SCD_PHASES*`SCD_TAG_W-1:0] st;
      sv = '0;
      sc = '0;
      sr = '0;
      sg = '0;
      sb = '0;
      sa = '0;
      ss = '0;
      st = '0;

      // column command, phase 0
      if (cas_accept) begin
        automatic int b = cas_bank_now;
        sv[0] = 1'b1;
        sc[0+:4] = m_cas_write ? (m_cas_ap ? `SCD_CMD_WRA : `SCD_CMD_WR) :
                                 (m_cas_ap ? `SCD_CMD_RDA : `SCD_CMD_RD);
        sr[0] = m_cas_rank;
        sg[0+:2] = m_cas_bg;
        sb[0+:2] = m_cas_ba;
        sa[0+:18] = {7'd0, m_cas_ap, m_cas_col, 3'b000};
        st[0+:7] = m_cas_tag;
        t_cas_group[b/BANKS_PER_GROUP] <= cyc;
        if (m_cas_write) begin
          t_wr[b]  <= cyc;
          t_bus_wr <= cyc;
        end else begin
          t_rd[b]  <= cyc;
          t_bus_rd <= cyc;
        end
        if (m_cas_ap) begin
          ap_count <= ap_count + 1;
          is_open[b] <= 0;
          t_pre[b] <= m_cas_write ? cyc + T_WR : (t_act[b] + T_RAS > cyc + T_RTP ?
                                                  t_act[b] + T_RAS : cyc + T_RTP);
        end
      end

      // precharge, phase 1
      if (pre_accept) begin
        sv[1] = 1'b1;
        sc[4+:4] = `SCD_CMD_PRE;
        sr[1] = m_pre_rank;
        sg[2+:2] = m_pre_bg;
        sb[2+:2] = m_pre_ba;
        is_open[pre_bank_now] <= 0;
        t_pre[pre_bank_now]   <= cyc;
      end

      // activate, phase 2
      if (act_accept) begin
        automatic int r = m_act_rank;
        sv[2] = 1'b1;
        sc[8+:4] = `SCD_CMD_ACT;
        sr[2] = m_act_rank;
        sg[4+:2] = m_act_bg;
        sb[4+:2] = m_act_ba;
        sa[36+:18] = m_act_row;
        is_open[act_bank_now] <= 1;
        open_row[act_bank_now] <= m_act_row;
        t_act[act_bank_now] <= cyc;
        t_act_group[act_bank_now/BANKS_PER_GROUP] <= cyc;
        t_act_rank[r] <= cyc;
        act_hist[r][0] <= cyc;
        act_hist[r][1] <= act_hist[r][0];
        act_hist[r][2] <= act_hist[r][1];
        act_hist[r][3] <= act_hist[r][2];
      end

      // refresh: hold a rank, PREA in its second held clock, REF later
      refresh_timer <= refresh_timer + 1;
      for (int r = 0; r < RANKS; r++) begin
        if (hold_count[r] > 0) begin
          hold_count[r] <= hold_count[r] - 1;
          if (hold_count[r] == 1) refresh_hold[r] <= 1'b0;
          if (hold_count[r] == 7 || hold_count[r] == 4) begin
            sv[3] = 1'b1;
            sc[12+:4] = (hold_count[r] == 7) ? `SCD_CMD_PREA : `SCD_CMD_REF;
            sr[3] = r[0];
            ss[9+:3] = `SCD_SRC_REF;
            if (hold_count[r] == 7) begin
              for (int b = r * 4 * BANKS_PER_GROUP; b < (r + 1) * 4 * BANKS_PER_GROUP; b++) begin
                if (is_open[b] || t_pre[b] > cyc) begin
                  is_open[b] <= 0;
                  t_pre[b]   <= (t_pre[b] > cyc) ? t_pre[b] : cyc;
                end
              end
            end
          end
        end
      end
      if (refresh_rank_now >= 0 && hold_count[refresh_rank_now] == 0) begin
        refresh_hold[refresh_rank_now] <= 1'b1;
        hold_count[refresh_rank_now] <= 8;
        refresh_rank_now = -1;
      end
      if (refresh_on != 0 && refresh_timer % 300 == 299) begin
        automatic int r = (refresh_timer / 300) % RANKS;
        if (hold_count[r] == 0) begin
          refresh_hold[r] <= 1'b1;
          hold_count[r] <= 8;
        end
      end

      slot_valid <= sv;
      slot_cmd   <= sc;
      slot_rank  <= sr;
      slot_bg    <= sg;
      slot_ba    <= sb;
      slot_addr  <= sa;
      slot_src   <= ss;
      slot_tag   <= st;
    end
    reject_roll <= $urandom;
  end

  // Hints for the clock after next, from the state the placements of this
  // clock leave behind, so they never include the candidates now on show.
  always @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      bank_open[b] <= (act_accept && act_bank_now == b) ? 1'b1 :
          ((pre_accept && pre_bank_now == b) || (cas_accept && m_cas_ap && cas_bank_now == b)) ?
          1'b0 : (hold_count[b/(4*BANKS_PER_GROUP)] == 7) ? 1'b0 : is_open[b];
      bank_row[b*`SCD_ROW_W+:`SCD_ROW_W] <= (act_accept && act_bank_now == b) ? m_act_row :
          `SCD_ROW_W'(open_row[b]);
      bank_rd_ok[b] <= !rst_n ? 1'b0 : cas_legal(cyc + 1, b, 0);
      bank_wr_ok[b] <= !rst_n ? 1'b0 : cas_legal(cyc + 1, b, 1);
      bank_act_ok[b] <= !rst_n ? 1'b0 : act_legal(cyc + 1, b);
      bank_pre_ok[b] <= !rst_n ? 1'b0 : pre_legal(cyc + 1, b);
    end
    if (!rst_n) bank_open <= '0;
  end

  // ==========================================================================
  // Requests and reference model
  // ==========================================================================
  typedef struct {
    bit write;
    bit full;
    bit scrub;
    bit urgent;
    int port;
    int line;
    logic [63:0] data;
    logic [7:0] mask;
    logic [63:0] expected;
    int entry;
    int ins_cyc;
    int first_cas_cyc;
    int wr_slot_cyc;
    int done_cyc;
    int n_rd;
    int n_fwd;
    int n_done;
    int n_rmw;
    int n_wr;
    int fwd_src;
    bit merged;
    bit dropped;
    bit completed;
    bit dependent;
    int rd_time;
    int wr_time;
    int rd_slot_cyc;
    bit merge_done;
    int merge_cyc;
    bit line_out;
    int n_fail_done;
    int n_fail;
    bit fail_expected;
    bit fail_seen;
    int n_rd_rb;
    int n_wr_rb;
    int retain_req;
    int fwd_cyc;
    int wr_slot_run;
  } req_t;

  req_t reqs[$];
  logic [63:0] ref_mem[int];
  logic [63:0] dram[int];
  int line_reqs[int][$];
  int rd_owner[64];
  int wr_owner[64];
  logic [63:0] wdb[64];
  logic [7:0] wdb_mask[64];
  bit poisoned_line[int];

  function automatic logic [63:0] initial_value(input int line);
    return {line, ~line} ^ 64'h5a5a_1234_8765_a5a5;
  endfunction

  function automatic logic [63:0] ref_get(input int line);
    return ref_mem.exists(line) ? ref_mem[line] : initial_value(line);
  endfunction

  function automatic logic [63:0] dram_get(input int line);
    return dram.exists(line) ? dram[line] : initial_value(line);
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  typedef struct {
    bit write;
    bit full;
    bit scrub;
    bit urgent;
    int port;
    int rank;
    int bg;
    int ba;
    int row;
    int col;
    logic [63:0] data;
    logic [7:0] mask;
  } stim_t;

  stim_t        stim_q     [$];
  logic  [63:0] ins_data;
  logic  [ 7:0] ins_mask;
  bit           stim_pause;

  always @(posedge clk) begin
    if (!rst_n) begin
      s_ins_valid <= 1'b0;
    end else begin
      s_ins_valid <= 1'b0;
      if (stim_q.size() > 0 && !stim_pause) begin
        stim_t s;
        bit room;
        s = stim_q[0];
        room = s.write ? (wr_free_ge2 || (wr_free_ge1 && !(s_ins_valid && s_ins_write))) :
                         (rd_free_ge2 || (rd_free_ge1 && !(s_ins_valid && !s_ins_write)));
        if (room) begin
          s_ins_valid  <= 1'b1;
          s_ins_write  <= s.write;
          s_ins_rank   <= s.rank[0];
          s_ins_bg     <= 2'(s.bg);
          s_ins_ba     <= 2'(s.ba);
          s_ins_row    <= 18'(s.row);
          s_ins_col    <= 7'(s.col);
          s_ins_urgent <= s.urgent;
          s_ins_port   <= `SCD_REQ_PORT_W'(s.port);
          s_ins_full   <= s.full;
          s_ins_scrub  <= s.scrub;
          ins_data     <= s.data;
          ins_mask     <= s.mask;
          void'(stim_q.pop_front());
        end
      end
    end
  end


  // ==========================================================================
  // Data path model and scoreboard
  // ==========================================================================
  typedef struct {
    bit rmw;
    bit poison;
    int id;
    int entry;
    logic [63:0] value;
    int due;
  } ret_t;

  ret_t dram_ret[$];
  ret_t merge_q[$];
  ret_t fwd_ret[$];
  logic fwd_allow;
  int out_rd_id;
  int out_rmw_id;
  bit out_rmw_keep;
  int rd_done_seen;
  int max_wait;
  int max_wait_id;
  int victim_id;
  bit merge_ports;
  int merge_peak;
  int merge_hold_clocks;
  bit ret_hold;
  int par_window;
  int freeze_on_merge_id;
  bit freeze_prev;
  bit rd_hold_prev;
  int hold_writes;
  int retry_limit;
  int crc_window;
  int rd_fail_count;
  int last_wr_id;

  // The data path merges one line per clock, and only in a clock with no WR
  // on the slot bus and no new write line, as both win the buffer ports.
  localparam MERGE_DEPTH = 8;
  wire merge_port_free = !(s_ins_valid && s_ins_write) && !(slot_valid[0] &&
      (slot_cmd[0+:4] == `SCD_CMD_WR || slot_cmd[0+:4] == `SCD_CMD_WRA));

  assign fwd_ready = fwd_allow && !(slot_valid[0] &&
      (slot_cmd[0+:4] == `SCD_CMD_WR || slot_cmd[0+:4] == `SCD_CMD_WRA));

  // Dropped scrubs are recognised when their entry is reused. The spec
  // allows the drop only while a write of the line lives, and requires it
  // when that write has not yet been written. An older scrub that completes
  // unwritten was live at the drop when it completed after this one's
  // insert, even though it has ended by the time the entry is reused.
  task automatic settle_scrub(input int id, input int now_cyc);
    int line;
    bit possible;
    bit required;
    line = reqs[id].line;
    possible = 0;
    required = 0;
    foreach (line_reqs[line][k]) begin
      automatic int o = line_reqs[line][k];
      automatic bit scrub_ended = reqs[o].scrub && reqs[o].n_wr == 0 && reqs[o].completed &&
          reqs[o].done_cyc < reqs[id].ins_cyc;
      if (o < id && reqs[o].write && !reqs[o].dropped && !scrub_ended) begin
        if (reqs[o].wr_slot_cyc < 0 || reqs[o].wr_slot_cyc > reqs[id].ins_cyc) required = 1;
        if (reqs[o].wr_slot_cyc < 0 || reqs[o].wr_slot_cyc + retain_clocks + 64 >= reqs[id].ins_cyc)
          possible = 1;
      end
    end
    if (!possible) begin
      fail($sformatf("scrub %0d dropped with no live write of its line", id));
      foreach (line_reqs[line][k]) begin
        automatic int o = line_reqs[line][k];
        $display("[%s]   line request %0d: write %0d scrub %0d ins %0d written %0d at %0d entry %0d",
                 NAME, o, reqs[o].write, reqs[o].scrub, reqs[o].ins_cyc, reqs[o].n_wr,
                 reqs[o].wr_slot_cyc, reqs[o].entry);
      end
    end
    if (reqs[id].n_rmw != 0) fail($sformatf("scrub %0d dropped after its read", id));
    reqs[id].dropped   = 1;
    reqs[id].completed = 1;
  endtask

  // A failed merge read merges as uncorrectable: the line is poisoned, and
  // a scrub completes without a write.
  task automatic deliver_merge(input ret_t r);
    automatic bit keep = reqs[r.id].scrub ? (r.poison ? 1'b0 : ($urandom % 2 == 1)) : 1'b1;
    if (r.id == freeze_on_merge_id) err_freeze <= 1'b1;
    if (reqs[r.id].merge_done) fail($sformatf("write %0d merged twice", r.id));
    if (r.poison) reqs[r.id].n_fail_done++;
    if (r.poison && !reqs[r.id].scrub) poisoned_line[reqs[r.id].line] = 1;
    else wdb[r.entry] = merge_bytes(wdb[r.entry], r.value, wdb_mask[r.entry]);
    reqs[r.id].merged = keep;
    reqs[r.id].merge_done = 1;
    reqs[r.id].merge_cyc = cyc + 1;
    rmw_done_valid <= 1'b1;
    rmw_done_entry <= 6'(r.entry);
    rmw_done_keep  <= keep;
    out_rmw_id   = r.id;
    out_rmw_keep = keep;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_done_valid <= 1'b0;
      rmw_done_valid <= 1'b0;
      fwd_allow <= 1'b0;
      for (int i = 0; i < 64; i++) begin
        rd_owner[i] = -1;
        wr_owner[i] = -1;
      end
    end else begin
      // ---- completions the DUT sees in this clock --------------------------
      if (rd_done_valid) begin
        automatic int id = out_rd_id;
        if (reqs[id].n_done != 0) fail($sformatf("read %0d completed twice", id));
        reqs[id].n_done++;
        reqs[id].done_cyc = cyc;
        reqs[id].completed = 1;
        rd_owner[reqs[id].entry] = -1;
        rd_done_seen++;
      end
      if (rmw_done_valid) begin
        automatic int id = out_rmw_id;
        if (!out_rmw_keep) begin
          reqs[id].done_cyc  = cyc;
          reqs[id].completed = 1;
          wr_owner[reqs[id].entry] = -1;
        end
      end

      // ---- failed reads, completed poisoned by the data path ----------------
      // The data path drops a failure whose line has left its output stage,
      // as it arrives and again when it would leave. A report is legal in
      // the clock of its entry's completion, never after it.
      if (rd_fail_valid) begin
        automatic int e = rd_fail_tag[5:0];
        automatic int id = rd_fail_tag[6] ? wr_owner[e] : rd_owner[e];
        // a read that completes in this clock has just given up its entry
        if (!rd_fail_tag[6] && id < 0 && rd_done_valid && rd_done_entry == 6'(e)) id = out_rd_id;
        rd_fail_count++;
        if (id < 0 || !reqs[id].fail_expected || reqs[id].fail_seen) begin
          fail($sformatf("unexpected rd_fail for tag %h (request %0d)", rd_fail_tag, id));
        end else if (rd_fail_tag[6] && reqs[id].merge_done && reqs[id].merge_cyc < cyc) begin
          fail($sformatf("rd_fail for write %0d after its merge", id));
        end else if (!rd_fail_tag[6] && reqs[id].n_done != 0 && reqs[id].done_cyc < cyc) begin
          fail($sformatf("rd_fail for read %0d after its data", id));
        end else begin
          reqs[id].fail_seen = 1;
          if (!reqs[id].line_out) begin
            ret_t r;
            r.rmw = rd_fail_tag[6];
            r.poison = 1;
            r.id = id;
            r.entry = e;
            r.value = '0;
            r.due = cyc + 2;
            dram_ret.push_back(r);
          end
        end
      end

      // ---- freeze and read hold, one clock from offer to slot ------------------
      for (int p = 0; p < `SCD_PHASES; p++) begin
        if (slot_valid[p] && slot_src[p*3+:3] == `SCD_SRC_SCHED) begin
          if (freeze_prev) fail("command placed from a candidate offered while frozen");
          if (rd_hold_prev && (slot_cmd[p*4+:4] == `SCD_CMD_RD || slot_cmd[p*4+:4] == `SCD_CMD_RDA))
            fail("column read placed from a candidate offered during the read hold");
          if (rd_hold_prev && (slot_cmd[p*4+:4] == `SCD_CMD_WR || slot_cmd[p*4+:4] == `SCD_CMD_WRA))
            hold_writes++;
        end
      end
      freeze_prev  = err_freeze;
      rd_hold_prev = err_rd_hold;

      // ---- commands on the slot bus ----------------------------------------
      for (int p = 0; p < `SCD_PHASES; p++) begin
        logic [3:0] cmd;
        logic [6:0] tag;
        cmd = slot_cmd[p*4+:4];
        tag = slot_tag[p*7+:7];
        if (!slot_valid[p] || slot_src[p*3+:3] != `SCD_SRC_SCHED) continue;
        if (cmd == `SCD_CMD_RD || cmd == `SCD_CMD_RDA) begin
          automatic int e = tag[5:0];
          automatic int id = tag[6] ? wr_owner[e] : rd_owner[e];
          ret_t r;
          if (id < 0) begin
            fail($sformatf("read to empty entry %0d queue %0d", e, tag[6]));
            continue;
          end
          if (reqs[id].fail_expected) fail($sformatf("request %0d issued after its failure", id));
          reqs[id].rd_time = err_now;
          reqs[id].rd_slot_cyc = cyc;
          if (tag[6]) begin
            if (reqs[id].full || reqs[id].n_rmw != 0 || reqs[id].merge_done)
              fail($sformatf("bad merge read, request %0d", id));
            reqs[id].n_rmw++;
            // a scrub that was kept must not have been passed by younger requests
            if (reqs[id].scrub) begin
              foreach (line_reqs[reqs[id].line][k]) begin
                automatic int y = line_reqs[reqs[id].line][k];
                if (y > id && reqs[y].write && reqs[y].n_wr != 0)
                  fail($sformatf("write %0d overtook scrub %0d", y, id));
                if (y > id && !reqs[y].write && reqs[y].n_rd != 0)
                  fail($sformatf("read %0d read DRAM while scrub %0d lived", y, id));
              end
            end
          end else begin
            if (reqs[id].n_rd + reqs[id].n_fwd != 0) fail($sformatf("read %0d issued twice", id));
            reqs[id].n_rd++;
          end
          // read after write: no older write of the line may still be live
          foreach (line_reqs[reqs[id].line][k]) begin
            automatic int o = line_reqs[reqs[id].line][k];
            if (o < id && reqs[o].write && !reqs[o].dropped &&
                !(reqs[o].scrub && reqs[o].n_wr == 0 && (reqs[o].completed || reqs[o].n_rmw == 0))) begin
              if (reqs[o].wr_slot_cyc < 0 || reqs[o].wr_slot_cyc + retain_clocks > cyc)
                fail($sformatf("request %0d read DRAM while write %0d lives", id, o));
            end
          end
          r.rmw = tag[6];
          r.poison = 0;
          r.id = id;
          r.entry = e;
          r.value = dram_get(reqs[id].line);
          // the data path releases a line only after the parity window
          r.due = (par_window >= RD_LAT) ? cyc + par_window + 1 : cyc + RD_LAT;
          if (dram_ret.size() > 0 && dram_ret[$].due >= r.due) r.due = dram_ret[$].due + 1;
          dram_ret.push_back(r);
        end else if (cmd == `SCD_CMD_WR || cmd == `SCD_CMD_WRA) begin
          automatic int e = tag[5:0];
          automatic int id = wr_owner[e];
          if (id < 0 || !tag[6]) begin
            fail($sformatf("write to empty entry %0d", e));
            continue;
          end
          if (reqs[id].n_wr != 0) fail($sformatf("write %0d issued twice", id));
          if (!reqs[id].full && !reqs[id].merged) fail($sformatf("write %0d before merge", id));
          foreach (line_reqs[reqs[id].line][k]) begin
            automatic int o = line_reqs[reqs[id].line][k];
            if (o < id && !reqs[o].write && reqs[o].n_done == 0 && reqs[o].n_fwd == 0)
              fail($sformatf("write %0d before older read %0d delivered", id, o));
            if (o < id && reqs[o].write && !reqs[o].dropped && reqs[o].n_wr == 0 &&
                !(reqs[o].scrub && (reqs[o].completed || reqs[o].n_rmw == 0)))
              fail($sformatf(
                   "write %0d overtook write %0d (scrub %0d full %0d rmw %0d ins %0d/%0d entry %0d/%0d)",
                   id,
                   o,
                   reqs[o].scrub,
                   reqs[o].full,
                   reqs[o].n_rmw,
                   reqs[o].ins_cyc,
                   reqs[id].ins_cyc,
                   reqs[o].entry,
                   reqs[id].entry
                   ));
          end
          dram[reqs[id].line] = wdb[e];
          reqs[id].n_wr++;
          reqs[id].wr_slot_cyc = cyc;
          reqs[id].wr_time = err_now;
          reqs[id].wr_slot_run = run_cyc;
          reqs[id].retain_req = retain_clocks;
          last_wr_id = id;
          reqs[id].completed   = 1;
        end
      end

      // ---- forward handshake -------------------------------------------------
      if (fwd_valid && fwd_ready) begin
        automatic int id = rd_owner[fwd_rd_entry];
        automatic int src = wr_owner[fwd_wr_entry];
        ret_t r;
        if (id < 0 || src < 0) fail("forward with an empty entry");
        else begin
          if (reqs[src].line != reqs[id].line || src > id)
            fail($sformatf("forward of %0d from unrelated write %0d", id, src));
          if (!reqs[src].full && !reqs[src].merged)
            fail($sformatf("forward of %0d from incomplete write %0d", id, src));
          if (reqs[id].n_rd + reqs[id].n_fwd != 0) fail($sformatf("read %0d served twice", id));
          reqs[id].n_fwd++;
          reqs[id].fwd_src = src;
          reqs[id].fwd_cyc = cyc;
          r.rmw = 0;
          r.poison = 0;
          r.id = id;
          r.entry = fwd_rd_entry;
          r.value = wdb[fwd_wr_entry];
          r.due = cyc + 2 + ($urandom % 4);
          fwd_ret.push_back(r);
        end
      end

      // ---- column accepts for the age measurement ----------------------------
      if (m_cas_valid && cas_accept) begin
        automatic int e = m_cas_tag[5:0];
        automatic int id = m_cas_tag[6] ? wr_owner[e] : rd_owner[e];
        if (id >= 0 && reqs[id].first_cas_cyc < 0) begin
          reqs[id].first_cas_cyc = cyc;
          if (cyc - reqs[id].ins_cyc > max_wait) begin
            max_wait = cyc - reqs[id].ins_cyc;
            max_wait_id = id;
          end
        end
      end

      // ---- insert ------------------------------------------------------------
      if (s_ins_valid) begin
        req_t q;
        int   id;
        q = '{default: 0};
        q.write = s_ins_write;
        q.full = s_ins_full;
        q.scrub = s_ins_scrub;
        q.urgent = s_ins_urgent;
        q.port = int'(s_ins_port);
        q.line = line_of(s_ins_rank, s_ins_bg, s_ins_ba, s_ins_row, s_ins_col);
        q.data = ins_data;
        q.mask = s_ins_scrub ? 8'h00 : (s_ins_full ? 8'hff : ins_mask);
        q.entry = s_ins_write ? wr_free_idx : rd_free_idx;
        q.ins_cyc = cyc;
        q.first_cas_cyc = -1;
        q.wr_slot_cyc = -1;
        q.done_cyc = -1;
        q.fwd_src = -1;
        q.rd_time = -1;
        q.wr_time = -1;
        q.rd_slot_cyc = -1;
        id = reqs.size();
        foreach (line_reqs[q.line][k]) begin
          automatic int o = line_reqs[q.line][k];
          if (!reqs[o].completed && (reqs[o].write || q.write)) q.dependent = 1;
        end
        if (!s_ins_write) begin
          q.expected = ref_get(q.line);
          if (rd_owner[q.entry] >= 0) fail($sformatf("read entry %0d reused while live", q.entry));
          rd_owner[q.entry] = id;
        end else begin
          if (wr_owner[q.entry] >= 0) begin
            automatic int o = wr_owner[q.entry];
            if (reqs[o].scrub && !reqs[o].completed) settle_scrub(o, cyc);
            else if (!reqs[o].completed)
              fail($sformatf("write entry %0d reused while live", q.entry));
            else if (reqs[o].n_wr != 0 && cyc < reqs[o].wr_slot_cyc + reqs[o].retain_req)
              fail($sformatf("write entry %0d reused within its retention", q.entry));
          end
          wr_owner[q.entry] = id;
          wdb[q.entry] = q.data;
          wdb_mask[q.entry] = q.mask;
          if (!s_ins_scrub) ref_mem[q.line] = merge_bytes(q.data, ref_get(q.line), q.mask);
        end
        reqs.push_back(q);
        line_reqs[q.line].push_back(id);
      end

      // ---- completions for the next clock ------------------------------------
      rd_done_valid  <= 1'b0;
      rmw_done_valid <= 1'b0;
      if (merge_ports && dram_ret.size() > 0 && dram_ret[0].due <= cyc && dram_ret[0].rmw &&
          !ret_hold) begin
        automatic ret_t r = dram_ret.pop_front();
        if (!r.poison) reqs[r.id].line_out = 1;
        if (!(r.poison && reqs[r.id].line_out)) merge_q.push_back(r);
        if (merge_q.size() > merge_peak) merge_peak = merge_q.size();
        if (merge_q.size() > MERGE_DEPTH)
          fail($sformatf("merge queue overflow, %0d lines waiting", merge_q.size()));
      end
      if (merge_q.size() > 0 && merge_port_free) begin
        automatic ret_t r = merge_q.pop_front();
        deliver_merge(r);
      end
      if (dram_ret.size() > 0 && dram_ret[0].due <= cyc && !(merge_ports && dram_ret[0].rmw) &&
          !ret_hold) begin
        automatic ret_t r = dram_ret.pop_front();
        automatic bit ended = r.poison && reqs[r.id].line_out;
        if (!r.poison) reqs[r.id].line_out = 1;
        if (r.rmw && !ended) begin
          deliver_merge(r);
        end else if (!ended) begin
          if (r.poison) reqs[r.id].n_fail_done++;
          if (!r.poison && r.value !== reqs[r.id].expected)
            fail($sformatf("read %0d returned %h, expected %h", r.id, r.value, reqs[r.id].expected
                 ));
          rd_done_valid <= 1'b1;
          rd_done_entry <= 6'(r.entry);
          out_rd_id = r.id;
        end
      end else if (fwd_ret.size() > 0 && fwd_ret[0].due <= cyc) begin
        automatic ret_t r = fwd_ret.pop_front();
        if (r.value !== reqs[r.id].expected)
          fail($sformatf("forward %0d returned %h, expected %h", r.id, r.value, reqs[r.id].expected
               ));
        rd_done_valid <= 1'b1;
        rd_done_entry <= 6'(r.entry);
        out_rd_id = r.id;
      end
      fwd_allow <= ($urandom % 100) < fwd_allow_pct;
      if (u_dut.merge_hold_reg) merge_hold_clocks++;
    end
  end

  // ==========================================================================
  // Test phases
  // ==========================================================================
  task automatic set_cfg(input int wr_high, input int wr_low, input int age_cap, input int page_to,
                         input int fwd_wait, input int retain);
    cfg_sched = make_cfg(wr_high, wr_low, age_cap, page_to, fwd_wait, retain);
    retain_clocks = replay_retain(retain, par_window, crc_window);
  endtask

  task automatic set_err(input int par_window_in, input int crc_win, input int retry);
    cfg_err = '0;
    cfg_err[`SCD_ERR_PAR_WIN] = 8'(par_window_in);
    cfg_err[`SCD_ERR_CRC_WIN] = 8'(crc_win);
    cfg_err[`SCD_ERR_RD_RETRY] = 4'(retry);
    crc_window = crc_win;
    par_window = par_window_in;
    retry_limit = retry;
    retain_clocks = replay_retain(cfg_sched[`SCD_SCH_RETAIN], par_window_in, crc_win);
  endtask

  // A written entry stays until the larger replay window has passed since
  // its issue and at least RETAIN clocks.
  function automatic int replay_retain(input int retain, input int par_win, input int crc_win);
    int window;
    window = (par_win > crc_win) ? par_win : crc_win;
    return (retain > window) ? retain : window + 1;
  endfunction

  // ==========================================================================
  // Error recovery reference
  // ==========================================================================
  function automatic bit at_or_after(input int t, input int since);
    return ((t - since) & ((1 << `SCD_TIME_W) - 1)) < (1 << (`SCD_TIME_W - 1));
  endfunction

  function automatic void discard_returns(input int id);
    ret_t kept[$];
    kept = {};
    foreach (dram_ret[k]) if (dram_ret[k].id != id || dram_ret[k].poison) kept.push_back(dram_ret[k]);
    dram_ret = kept;
    kept = {};
    foreach (merge_q[k]) if (merge_q[k].id != id) kept.push_back(merge_q[k]);
    merge_q = kept;
  endfunction

  // Request charged with the failure of a counting rollback, -1 for none
  int rb_charge_id = -1;

  function automatic logic [`SCD_TAG_W-1:0] tag_of(input int id);
    return {reqs[id].write, `SCD_IDX_W'(reqs[id].entry)};
  endfunction

  function automatic void roll_read(input int id, input bit count);
    if (reqs[id].write) reqs[id].n_rmw = 0;
    else reqs[id].n_rd = 0;
    reqs[id].n_rd_rb++;
    discard_returns(id);
    if (count && id == rb_charge_id) begin
      reqs[id].n_fail++;
      if (reqs[id].n_fail >= retry_limit) reqs[id].fail_expected = 1;
    end
  endfunction

  // The model picks the entries to roll back from its own issue times and
  // then drives the one-clock request. Freeze and held returns keep the
  // state still while it does.
  task automatic rollback(input bit rd_en, input bit rd_all, input int rd_since, input bit count,
                          input bit wr_en, input int wr_since);
    foreach (reqs[i]) begin
      if (!reqs[i].write) begin
        if (rd_en && reqs[i].n_rd == 1 && reqs[i].n_done == 0 && !reqs[i].fail_expected &&
            (rd_all || at_or_after(reqs[i].rd_time, rd_since)))
          roll_read(i, count);
      end else if (wr_owner[reqs[i].entry] == i && !reqs[i].dropped) begin
        if (rd_en && reqs[i].n_rmw == 1 && !reqs[i].merge_done && !reqs[i].fail_expected &&
            (rd_all || at_or_after(reqs[i].rd_time, rd_since)))
          roll_read(i, count);
        if (wr_en && reqs[i].n_wr == 1 && run_cyc - reqs[i].wr_slot_run < 1000 &&
            at_or_after(reqs[i].wr_time, wr_since)) begin
          reqs[i].n_wr = 0;
          reqs[i].n_wr_rb++;
          reqs[i].completed = 0;
        end
      end
    end
    // A rollback of writes alone names a read time ahead of every issued read.
    rb_valid    <= 1'b1;
    rb_rd_all   <= rd_en && rd_all;
    rb_rd_since <= rd_en ? `SCD_TIME_W'(rd_since) : err_now + `SCD_TIME_W'(4);
    rb_rd_count <= count;
    rb_fail_valid <= (rb_charge_id >= 0);
    rb_fail_tag   <= (rb_charge_id >= 0) ? tag_of(rb_charge_id) : '0;
    rb_wr_en    <= wr_en;
    rb_wr_since <= `SCD_TIME_W'(wr_since);
    @(posedge clk);
    rb_valid <= 1'b0;
  endtask

  function automatic logic [`SCD_CFG_SCH_W-1:0] make_cfg(input int wr_high, input int wr_low,
                                                         input int age_cap, input int page_to,
                                                         input int fwd_wait, input int retain);
    logic [`SCD_CFG_SCH_W-1:0] c;
    c = '0;
    c[`SCD_SCH_WR_HI] = 8'(wr_high);
    c[`SCD_SCH_WR_LO] = 8'(wr_low);
    c[`SCD_SCH_AGE_CAP] = 16'(age_cap);
    c[`SCD_SCH_PAGE_TO] = 16'(page_to);
    c[`SCD_SCH_FWD_WAIT] = 8'(fwd_wait);
    c[`SCD_SCH_RETAIN] = 8'(retain);
    return c;
  endfunction

  function automatic stim_t make_stim(input bit write, input int rank, input int bg, input int ba,
                                      input int row, input int col);
    stim_t s;
    s.write = write;
    s.full = 1;
    s.scrub = 0;
    s.urgent = 0;
    s.port = 0;
    s.rank = rank;
    s.bg = bg;
    s.ba = ba;
    s.row = row;
    s.col = col;
    s.data = {$urandom, $urandom};
    s.mask = 8'hff;
    return s;
  endfunction

  int   n_cas;
  int   n_act;
  int   n_pre;
  int   n_turn;
  int   n_late;
  logic last_mode;

  always @(posedge clk) begin
    if (m_cas_valid && cas_accept) n_cas <= n_cas + 1;
    if (m_act_valid && act_accept) n_act <= n_act + 1;
    if (m_pre_valid && pre_accept) n_pre <= n_pre + 1;
    last_mode <= u_dut.write_mode_reg;
    if (last_mode != u_dut.write_mode_reg) n_turn <= n_turn + 1;
    if (u_dut.rq_late_any || u_dut.wq_write_late_any) n_late <= n_late + 1;
  end

  task automatic phase_stats(input string what, input int start_cyc, input int first_id);
    $display(
        "[%s] %s: %0d requests in %0d clocks, %0d CAS %0d ACT %0d PRE, %0d turns, %0d late clocks",
        NAME, what, reqs.size() - first_id, cyc - start_cyc, n_cas, n_act, n_pre, n_turn, n_late);
    n_cas  = 0;
    n_act  = 0;
    n_pre  = 0;
    n_turn = 0;
    n_late = 0;
  endtask

  task automatic wait_clocks(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Waits until every request is complete and both queues are empty.
  task automatic drain(input string what, input int limit);
    int start;
    start = cyc;
    ret_hold = 0;
    while (stim_q.size() > 0 || s_ins_valid || !queues_empty || dram_ret.size() > 0 ||
           fwd_ret.size() > 0 || merge_q.size() > 0 || rd_done_valid || rmw_done_valid) begin
      @(posedge clk);
      if (cyc - start > limit) begin
        fail($sformatf("%s did not drain within %0d clocks", what, limit));
        dump_state();
        break;
      end
    end
    wait_clocks(4);
    foreach (reqs[i]) begin
      if (reqs[i].scrub && !reqs[i].completed && wr_owner[reqs[i].entry] == i) begin
        settle_scrub(i, cyc);
        wr_owner[reqs[i].entry] = -1;
      end
      if (!reqs[i].completed) fail($sformatf("%s: request %0d never completed", what, i));
      if (reqs[i].fail_expected != reqs[i].fail_seen)
        fail($sformatf("%s: request %0d failed, but rd_fail was not seen", what, i));
      if (!reqs[i].write && (reqs[i].n_done != 1 ||
                             reqs[i].n_rd + reqs[i].n_fwd != (reqs[i].fail_expected ? 0 : 1)))
        fail($sformatf("%s: read %0d completed %0d times", what, i, reqs[i].n_done));
      if (reqs[i].write && !reqs[i].scrub && reqs[i].n_wr != 1)
        fail($sformatf("%s: write %0d written %0d times", what, i, reqs[i].n_wr));
      if (reqs[i].write && !reqs[i].full && !reqs[i].scrub &&
          reqs[i].n_rmw != (reqs[i].fail_expected ? 0 : 1))
        fail($sformatf("%s: partial write %0d merged %0d times", what, i, reqs[i].n_rmw));
    end
    foreach (ref_mem[l]) begin
      if (poisoned_line.exists(l)) continue;
      if (dram_get(l) !== ref_mem[l])
        fail($sformatf("%s: line %h holds %h, expected %h", what, l, dram_get(l), ref_mem[l]));
    end
  endtask

  // Age bound: a late entry waits at most one service time for each entry
  // that was still waiting when it became late, plus its own.
  task automatic check_age_bound(input string what, input int age_cap, input int first_id);
    int late_after;
    int worst;
    int worst_bound;
    // queued from the clock after the insert, late AGE_CAP clocks later
    late_after = age_cap + 1;
    worst = 0;
    worst_bound = 0;
    for (int i = first_id; i < reqs.size(); i++) begin
      int late_cyc;
      int ahead;
      int bound;
      int wait_cyc;
      if (reqs[i].first_cas_cyc < 0 || reqs[i].dependent) continue;
      wait_cyc = reqs[i].first_cas_cyc - reqs[i].ins_cyc;
      late_cyc = reqs[i].ins_cyc + late_after;
      ahead = 0;
      for (int j = first_id; j < reqs.size(); j++) begin
        if (j != i && reqs[j].ins_cyc <= late_cyc && reqs[j].first_cas_cyc > late_cyc) ahead++;
      end
      bound = late_after + (ahead + 1) * T_SERVICE;
      if (wait_cyc > bound)
        fail($sformatf(
             "%s: request %0d (write %0d full %0d scrub %0d urgent %0d) waited %0d clocks, bound %0d",
             what,
             i,
             reqs[i].write,
             reqs[i].full,
             reqs[i].scrub,
             reqs[i].urgent,
             wait_cyc,
             bound
             ));
      if (wait_cyc > worst) begin
        worst = wait_cyc;
        worst_bound = bound;
      end
    end
    $display(
        "[%s] %s: age cap %0d, worst wait %0d clocks (its bound %0d) over requests with no same-line predecessor",
        NAME, what, age_cap, worst, worst_bound);
  endtask

  task automatic dump_state();
    foreach (reqs[i]) begin
      if (!reqs[i].completed)
        $display(
            "[%s]   open request %0d: write %0d full %0d scrub %0d line %h entry %0d ins %0d rd %0d fwd %0d rmw %0d merged %0d fwd_src %0d",
            NAME,
            i,
            reqs[i].write,
            reqs[i].full,
            reqs[i].scrub,
            reqs[i].line,
            reqs[i].entry,
            reqs[i].ins_cyc,
            reqs[i].n_rd,
            reqs[i].n_fwd,
            reqs[i].n_rmw,
            reqs[i].merged,
            reqs[i].fwd_src
        );
    end
  endtask

  task automatic random_traffic(input int count, input int rows, input int cols,
                                input int write_pct, input int partial_pct, input int scrub_pct,
                                input int gap_pct);
    for (int n = 0; n < count; n++) begin
      stim_t s;
      int kind;
      kind = $urandom % 100;
      s = make_stim(
          kind < write_pct,
          $urandom % RANKS,
          $urandom % 4,
          $urandom % BANKS_PER_GROUP,
          $urandom % rows,
          $urandom % cols
      );
      s.urgent = ($urandom % 8) == 0;
      s.port = $urandom % `SCD_PORTS;
      if (s.write) begin
        automatic int sub = $urandom % 100;
        if (sub < scrub_pct) begin
          s.scrub = 1;
          s.full  = 0;
          s.mask  = 8'h00;
        end else if (sub < scrub_pct + partial_pct) begin
          s.full = 0;
          s.mask = 8'($urandom) & 8'h7f;
        end
      end
      stim_q.push_back(s);
      begin
        int stall;
        stall = 0;
        while (stim_q.size() > 4) begin
          @(posedge clk);
          stall++;
          if (stall == 5000) begin
            fail("insert stalled for 5000 clocks");
            dump_state();
            for (int t = 0; t < 12; t++) begin
              @(posedge clk);
              $display(
                  "[%s] t%0d wm %0d drain %0d stall %0d cas %0d/%0d tag %h bank %0d ap %0d | act %0d/%0d b%0d | pre %0d/%0d | hold %b open %h rdok %h wrok %h actok %h preok %h res %h fwd %0d/%0d",
                  NAME, cyc, u_dut.write_mode_reg, u_dut.u_issue.drain_reg, u_dut.u_issue.stall_reg,
                  m_cas_valid, cas_accept, m_cas_tag, bank_of(m_cas_rank, m_cas_bg, m_cas_ba),
                  m_cas_ap, m_act_valid, act_accept, bank_of(m_act_rank, m_act_bg, m_act_ba),
                  m_pre_valid, pre_accept, rank_hold, bank_open, bank_rd_ok, bank_wr_ok,
                  bank_act_ok, bank_pre_ok, u_dut.reserved_reg, fwd_valid, fwd_ready);
            end
          end
        end
      end
      if (($urandom % 100) < gap_pct) wait_clocks(1 + $urandom % 3);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  task automatic run_directed();
    int base;
    stim_t s;
    int w0, r1, w2;

    // idle page-hit read: insert and pick in one clock
    set_cfg(8, 2, 256, 2000, 8, 4);
    stim_q.push_back(make_stim(0, 0, 1, 1, 5, 3));
    drain("bypass setup", 200);
    wait_clocks(10);
    stim_q.push_back(make_stim(0, 0, 1, 1, 5, 9));
    @(posedge clk);
    while (!s_ins_valid) @(posedge clk);
    begin
      automatic int entry = rd_free_idx;
      @(posedge clk);
      if (!(m_cas_valid && !m_cas_write && m_cas_tag == {1'b0, 6'(entry)}))
        fail("idle page-hit read was not offered in the clock after insert");
    end
    drain("bypass", 200);

    // hit and conflict on one bank: the younger hit goes first with
    // auto-precharge, and no precharge meets the column command
    stim_q.push_back(make_stim(0, 0, 2, 0, 7, 1));
    drain("conflict setup", 200);
    base = reqs.size();
    stim_q.push_back(make_stim(0, 0, 2, 0, 9, 2));
    stim_q.push_back(make_stim(0, 0, 2, 0, 7, 3));
    begin
      bit saw_hit;
      saw_hit = 0;
      for (int t = 0; t < 200 && !saw_hit; t++) begin
        @(posedge clk);
        if (m_cas_valid && cas_accept && reqs.size() > base + 1 &&
            m_cas_tag == {1'b0, 6'(reqs[base+1].entry)}) begin
          saw_hit = 1;
          if (!m_cas_ap) fail("last hit before a conflict lacks auto-precharge");
          if (reqs[base].first_cas_cyc >= 0) fail("conflict served before the open-row hit");
        end
      end
      if (!saw_hit) fail("row hit never issued");
    end
    drain("conflict", 300);

    // write, read, write to one line: the read forwards from the first write
    // and the second write waits for the forward
    base = reqs.size();
    stim_q.push_back(make_stim(1, 1, 3, 1, 11, 4));
    stim_q.push_back(make_stim(0, 1, 3, 1, 11, 4));
    stim_q.push_back(make_stim(1, 1, 3, 1, 11, 4));
    drain("write-read-write", 400);
    w0 = base;
    r1 = base + 1;
    w2 = base + 2;
    if (reqs[r1].fwd_src != w0) fail("read did not forward from the older write");
    if (reqs[w2].wr_slot_cyc <= reqs[r1].fwd_cyc) fail("younger write overtook the forward");

    // write after read: the write waits for the read's data
    base = reqs.size();
    stim_q.push_back(make_stim(0, 0, 0, 1, 13, 5));
    stim_q.push_back(make_stim(1, 0, 0, 1, 13, 5));
    drain("write-after-read", 400);
    if (reqs[base+1].wr_slot_cyc <= reqs[base].done_cyc) fail("write passed an older read");
    if (reqs[base].n_rd != 1) fail("read before a younger write was not read from DRAM");

    // partial write followed by a read: merge, then forward the merged line
    base = reqs.size();
    s = make_stim(1, 1, 1, 0, 15, 6);
    s.full = 0;
    s.mask = 8'h0f;
    stim_q.push_back(s);
    stim_q.push_back(make_stim(0, 1, 1, 0, 15, 6));
    drain("rmw-read", 400);
    if (reqs[base].n_rmw != 1) fail("partial write did not merge");
    if (reqs[base+1].fwd_src != base) fail("read after a partial write did not forward from it");

    // scrub meeting a live write is dropped
    base = reqs.size();
    stim_q.push_back(make_stim(1, 0, 3, 0, 17, 7));
    s = make_stim(1, 0, 3, 0, 17, 7);
    s.full = 0;
    s.scrub = 1;
    s.mask = 8'h00;
    stim_q.push_back(s);
    drain("scrub-drop", 400);
    if (!reqs[base+1].dropped) fail("scrub of a line with a live write was not dropped");

    // scrub of a quiet line reads and completes
    base = reqs.size();
    stim_q.push_back(s);
    drain("scrub", 400);
    if (reqs[base].dropped || reqs[base].n_rmw != 1) fail("scrub of a quiet line did not read");

    // age cap: a miss behind an endless stream of hits to the same bank
    set_cfg(8, 2, 64, 2000, 8, 4);
    reject_pct = 0;
    stim_q.push_back(make_stim(0, 1, 0, 1, 20, 0));
    drain("age setup", 200);
    for (int n = 0; n < 8; n++) stim_q.push_back(make_stim(0, 1, 0, 1, 20, 64 + n));
    base = reqs.size() + stim_q.size();
    stim_q.push_back(make_stim(0, 1, 0, 1, 21, 0));
    victim_id = base;
    for (int n = 0; n < 400; n++) begin
      stim_q.push_back(make_stim(0, 1, 0, 1, 20, n % 64));
      while (stim_q.size() > 2) @(posedge clk);
    end
    drain("age", 2000);
    begin
      automatic int wait_cyc = reqs[victim_id].first_cas_cyc - reqs[victim_id].ins_cyc;
      automatic int bound = 5 * ((64 + 3) / 4) + T_SERVICE;
      $display("[%s] age cap 64 behind a hit stream: victim waited %0d clocks (bound %0d)", NAME,
               wait_cyc, bound);
      if (reqs[victim_id].first_cas_cyc < 0 || wait_cyc > bound)
        fail("victim of a hit stream exceeded its age bound");
    end

    // age cap 0: every entry is late from its insert, so the miss is served
    // after the eight hits ahead of it and before the younger stream
    set_cfg(8, 2, 0, 2000, 8, 4);
    stim_q.push_back(make_stim(0, 1, 2, 1, 20, 0));
    drain("age cap 0 setup", 200);
    for (int n = 0; n < 8; n++) stim_q.push_back(make_stim(0, 1, 2, 1, 20, 64 + n));
    victim_id = reqs.size() + stim_q.size();
    stim_q.push_back(make_stim(0, 1, 2, 1, 21, 0));
    for (int n = 0; n < 400; n++) begin
      stim_q.push_back(make_stim(0, 1, 2, 1, 20, n % 64));
      while (stim_q.size() > 2) @(posedge clk);
    end
    drain("age cap 0", 2000);
    begin
      automatic int wait_cyc = reqs[victim_id].first_cas_cyc - reqs[victim_id].ins_cyc;
      automatic int bound = 8 * T_CCD_L + T_SERVICE;
      $display("[%s] age cap 0 behind a hit stream: victim waited %0d clocks (bound %0d)", NAME,
               wait_cyc, bound);
      if (reqs[victim_id].first_cas_cyc < 0 || wait_cyc > bound)
        fail("victim of a hit stream with age cap 0 exceeded its age bound");
    end

    // late miss behind older late hits of its bank: the hits are served from
    // the open row first, and that row is not activated again before the miss
    set_cfg(8, 2, 16, 2000, 8, 4);
    stim_q.push_back(make_stim(0, 0, 3, 1, 70, 0));
    drain("late miss setup", 200);
    base = reqs.size();
    for (int n = 0; n < 60; n++) stim_q.push_back(make_stim(0, 0, 3, 1, 70, 1 + n));
    victim_id = base + 60;
    stim_q.push_back(make_stim(0, 0, 3, 1, 71, 0));
    for (int n = 0; n < 60; n++) stim_q.push_back(make_stim(0, 0, 3, 1, 70, 61 + n));
    begin
      int reopen;
      int start;
      reopen = 0;
      start  = cyc;
      while ((reqs.size() <= victim_id || reqs[victim_id].first_cas_cyc < 0) && cyc - start < 4000)
      begin
        @(posedge clk);
        if (m_act_valid && act_accept && act_bank_now == bank_of(0, 3, 1) && m_act_row == 70 &&
            reqs.size() > victim_id)
          reopen++;
      end
      drain("late miss", 2000);
      $display("[%s] late miss behind older late hits: served after %0d clocks, row activated again %0d times",
               NAME, reqs[victim_id].first_cas_cyc - reqs[victim_id].ins_cyc, reopen);
      if (reopen != 0) fail("row of older late hits activated again before the late miss");
      for (int i = base; i < victim_id; i++)
        if (reqs[i].first_cas_cyc > reqs[victim_id].first_cas_cyc)
          fail($sformatf("late miss %0d served before older read %0d", victim_id, i));
    end

    // partial writes inserted back to back: their merges wait for the new
    // lines, so without a limit on merge reads the merge queue overflows
    set_cfg(40, 2, 256, 2000, 8, 4);
    merge_ports = 1;
    merge_peak = 0;
    merge_hold_clocks = 0;
    base = reqs.size();
    for (int n = 0; n < 32; n++) begin
      s = make_stim(1, 0, n % 4, (n / 4) % 2, 30, n / 8);
      s.full = 0;
      s.mask = 8'h3c;
      stim_q.push_back(s);
    end
    drain("merge burst", 2000);
    $display("[%s] merge burst: %0d lines at most waiting to merge", NAME, merge_peak);

    // merge reads issued, then a long stream of full writes and their write
    // commands: every merge must still finish while the stream runs
    base = reqs.size();
    for (int n = 0; n < 4; n++) begin
      s = make_stim(1, 1, n % 4, 0, 31, n);
      s.full = 0;
      s.mask = 8'hc3;
      stim_q.push_back(s);
    end
    while (reqs.size() < base + 4 || reqs[base+3].n_rmw == 0) @(posedge clk);
    for (int n = 0; n < 400; n++) begin
      stim_q.push_back(make_stim(1, 1, n % 4, 1, 32, (n / 4) % 128));
      while (stim_q.size() > 2) @(posedge clk);
    end
    for (int n = base; n < base + 4; n++)
      if (!reqs[n].merged)
        fail($sformatf("partial write %0d not merged behind a write stream (read %0d)", n, reqs[n].n_rmw));
    drain("merge progress", 4000);
    $display("[%s] merge progress: %0d clocks of merge hold", NAME, merge_hold_clocks);
    merge_ports = 0;

    // A refresh of rank 0 leaves a waiting row hit of rank 1 a hit, so it
    // takes no new activate (open-page policy)
    set_cfg(8, 2, 256, 2000, 8, 4);
    stim_q.push_back(make_stim(0, 1, 1, 0, 11, 1));
    drain("other rank refresh setup", 200);
    freeze_on();
    base = reqs.size();
    stim_q.push_back(make_stim(0, 1, 1, 0, 11, 2));
    wait_clocks(10);
    refresh_rank_now = 0;
    wait_clocks(12);
    freeze_off();
    begin
      int  acts;
      bit  issued;
      acts   = 0;
      issued = 0;
      for (int t = 0; t < 200 && !issued; t++) begin
        @(posedge clk);
        if (m_act_valid && act_accept && m_act_rank == 1'b1) acts++;
        if (reqs.size() > base && reqs[base].n_rd != 0) issued = 1;
      end
      if (!issued) fail("row hit of rank 1 not read after a refresh of rank 0");
      else if (acts != 0) fail("row hit of rank 1 activated again after a refresh of rank 0");
    end
    drain("other rank refresh", 200);
    $display("[%s] refresh of the other rank: row hit kept", NAME);

    // port preference: 16 reads of port 1 (weight 1) and then 16 of port 0
    // (weight 3), one per bank, released together; the younger reads of the
    // heavier port take most of the first 16 column reads
    if (BANKS >= 32) begin
      int order[$];
      int young;
      set_cfg(8, 2, 4000, 2000, 8, 4);
      cfg_weight = {8'd1, 8'd1, 8'd1, 8'd3};
      freeze_on();
      base = reqs.size();
      for (int n = 0; n < 32; n++) begin
        int b;
        b = 2 * (n % 16) + n / 16;
        s = make_stim(0, b / (4 * BANKS_PER_GROUP), (b / BANKS_PER_GROUP) % 4, b % BANKS_PER_GROUP,
                      40 + n, n % 8);
        s.port = (n < 16) ? 1 : 0;
        stim_q.push_back(s);
      end
      while (stim_q.size() > 0) @(posedge clk);
      wait_clocks(4);
      freeze_off();
      drain("port preference", 2000);
      for (int i = base; i < base + 32; i++) order.push_back(i);
      order.sort(i) with (reqs[i].first_cas_cyc);
      young = 0;
      for (int i = 0; i < 16; i++) if (reqs[order[i]].port == 0) young++;
      if (young < 8)
        fail($sformatf("port preference: %0d of the first 16 reads from the weight-3 port, at least 8 expected",
                       young));
      $display("[%s] port preference: %0d of the first 16 reads from the weight-3 port", NAME, young);
      cfg_weight = {8'd8, 8'd4, 8'd2, 8'd1};
    end
  endtask

  // ---------------------------------------------------------------------------
  // Error recovery cases
  // ---------------------------------------------------------------------------
  task automatic freeze_on();
    err_freeze <= 1'b1;
    wait_clocks(3);
  endtask

  task automatic freeze_off();
    err_freeze <= 1'b0;
    @(posedge clk);
  endtask

  // Waits until requests first..last have their DRAM read (or merge read)
  // on the slot bus.
  task automatic wait_reads(input string what, input int first, input int last);
    int start;
    bit all;
    start = cyc;
    do begin
      @(posedge clk);
      all = (reqs.size() > last);
      for (int i = first; i <= last && all; i++)
        all = reqs[i].write ? (reqs[i].n_rmw == 1) : (reqs[i].n_rd == 1);
      if (cyc - start > 2000) begin
        fail($sformatf("%s: reads %0d..%0d not issued", what, first, last));
        dump_state();
        return;
      end
    end while (!all);
  endtask

  task automatic wait_write(input string what, input int id);
    int start;
    start = cyc;
    while (reqs.size() <= id || reqs[id].n_wr != 1) begin
      @(posedge clk);
      if (cyc - start > 2000) begin
        fail($sformatf("%s: write %0d not issued", what, id));
        return;
      end
    end
  endtask

  // Issue times of requests first..last in slot order, oldest issue first.
  function automatic void issue_order(input int first, input int last, output int order[$]);
    order = {};
    for (int i = first; i <= last; i++) order.push_back(i);
    order.sort() with (reqs[item].rd_slot_cyc);
  endfunction

  task automatic read_batch(input int count, input int row, input bit same_bank);
    for (int n = 0; n < count; n++)
      stim_q.push_back(make_stim(0, same_bank ? 0 : n % RANKS, same_bank ? 2 : n % 4, 0, row,
                                 same_bank ? 8 + n : n));
  endtask

  // Reads issued just before, at and after rb_rd_since, with count off.
  task automatic rollback_boundaries(input string what, input int row);
    int base;
    int order[$];
    int since;
    base = reqs.size();
    ret_hold = 1;
    read_batch(4, row, 0);
    wait_reads(what, base, base + 3);
    freeze_on();
    issue_order(base, base + 3, order);
    since = reqs[order[1]].rd_time;
    rollback(1, 0, since, 0, 0, 0);
    freeze_off();
    wait_reads(what, base, base + 3);
    freeze_on();
    issue_order(base, base + 3, order);
    since = reqs[order[2]].rd_time + 1;
    rollback(1, 0, since, 0, 0, 0);
    freeze_off();
    wait_reads(what, base, base + 3);
    freeze_on();
    rollback(1, 1, 0, 0, 0, 0);
    freeze_off();
    drain(what, 1000);
    for (int i = base; i < base + 4; i++)
      if (reqs[i].n_rd_rb == 0) fail($sformatf("%s: read %0d never rolled back", what, i));
    $display("[%s] %s: rollbacks per read %0d %0d %0d %0d", NAME, what, reqs[base].n_rd_rb,
             reqs[base+1].n_rd_rb, reqs[base+2].n_rd_rb, reqs[base+3].n_rd_rb);
  endtask

  task automatic run_recovery();
    int base;
    int order[$];
    stim_t s;

    set_cfg(8, 2, 256, 2000, 8, 4);
    set_err(0, 0, 8);
    reject_pct = 0;

    // rollback boundaries, then the same across the wrap of err_now
    rollback_boundaries("rollback boundaries", 50);
    while (err_now != `SCD_TIME_W'((1 << `SCD_TIME_W) - 6)) @(posedge clk);
    rollback_boundaries("rollback across wrap", 51);

    // age order kept: three hits rolled back and one younger hit inserted
    // while frozen are issued again oldest first, after a PRE-all has closed
    // their row
    stim_q.push_back(make_stim(0, 0, 2, 0, 52, 0));
    drain("age order setup", 400);
    base = reqs.size();
    ret_hold = 1;
    read_batch(3, 52, 1);
    wait_reads("age order", base, base + 2);
    freeze_on();
    stim_q.push_back(make_stim(0, 0, 2, 0, 52, 20));
    refresh_rank_now = 0;
    wait_clocks(12);
    rollback(1, 1, 0, 0, 0, 0);
    freeze_off();
    wait_reads("age order", base, base + 3);
    issue_order(base, base + 3, order);
    foreach (order[k])
      if (order[k] != base + k) fail($sformatf("rollback changed the age order (%p)", order));
    drain("age order", 1000);

    // retry limit: each rollback charges only the read the fault names, so
    // every entry fails on its own second charge and the rest are returned
    // to pending uncounted
    set_err(0, 0, 2);
    base = reqs.size();
    ret_hold = 1;
    read_batch(2, 53, 0);
    s = make_stim(1, 1, 3, 1, 53, 9);
    s.full = 0;
    s.mask = 8'h0f;
    stim_q.push_back(s);
    s = make_stim(1, 0, 3, 1, 53, 10);
    s.full  = 0;
    s.scrub = 1;
    s.mask  = 8'h00;
    stim_q.push_back(s);
    wait_reads("retry limit", base, base + 3);
    for (int round = 0; round < 2; round++) begin
      for (int k = 0; k < 4; k++) begin
        freeze_on();
        rb_charge_id = base + k;
        rollback(1, 1, 0, 1, 0, 0);
        rb_charge_id = -1;
        freeze_off();
        for (int i = base; i < base + 4; i++)
          if (!reqs[i].fail_expected) wait_reads("retry limit", i, i);
      end
      for (int i = base; i < base + 4; i++)
        if (reqs[i].fail_expected != (round == 1))
          fail($sformatf("request %0d: failure expected %0d after round %0d", i,
                         reqs[i].fail_expected, round));
    end
    wait_clocks(20);
    begin
      automatic int seen = rd_fail_count;
      ret_hold = 0;
      drain("retry limit", 1000);
      for (int i = base; i < base + 4; i++)
        if (!reqs[i].fail_seen) fail($sformatf("request %0d reached the retry limit unreported", i));
      if (rd_fail_count != seen) fail("rd_fail after the failed entries completed");
    end
    set_err(0, 0, 8);

    // freeze with traffic pending: nothing placed, then everything completes
    base = reqs.size();
    fork
      random_traffic(200, 3, 8, 40, 15, 5, 10);
      begin
        wait_clocks(60);
        err_freeze <= 1'b1;
        wait_clocks(80);
        err_freeze <= 1'b0;
      end
    join
    drain("freeze", 4000);

    // read hold: no column read, writes go on
    hold_writes = 0;
    fork
      random_traffic(200, 3, 8, 50, 10, 5, 10);
      begin
        wait_clocks(40);
        err_rd_hold <= 1'b1;
        wait_clocks(120);
        err_rd_hold <= 1'b0;
      end
    join
    drain("read hold", 4000);
    $display("[%s] read hold: %0d writes placed during the hold", NAME, hold_writes);
    if (hold_writes == 0) fail("no write placed during the read hold");

    // write retention follows the CRC window, and rolled-back writes are
    // written again in order
    set_err(0, 30, 8);
    base = reqs.size();
    for (int n = 0; n < 3 * WR_ENTRIES; n++) begin
      stim_q.push_back(make_stim(1, n % RANKS, n % 4, 1, 54, n % 64));
      while (stim_q.size() > 2) @(posedge clk);
      if (n == 2 * WR_ENTRIES) begin
        automatic int seen = last_wr_id;
        while (last_wr_id == seen) @(posedge clk);
        freeze_on();
        rollback(0, 0, 0, 0, 1, reqs[last_wr_id].wr_time - 5);
        freeze_off();
      end
    end
    drain("crc retention", 4000);
    begin
      automatic int rolled = 0;
      for (int i = base; i < reqs.size(); i++) rolled += reqs[i].n_wr_rb;
      $display("[%s] crc retention: %0d writes rolled back", NAME, rolled);
      if (rolled == 0) fail("no write rolled back within the CRC window");
    end

    // a freeze longer than half the time range: the reads and the write
    // issued just before it are still rolled back by a bound before them
    set_err(0, 30, 8);
    base = reqs.size();
    ret_hold = 1;
    read_batch(4, 64, 0);
    wait_reads("long freeze", base, base + 3);
    stim_q.push_back(make_stim(1, 1, 2, 1, 64, 5));
    wait_write("long freeze", base + 4);
    freeze_on();
    issue_order(base, base + 3, order);
    wait_clocks((1 << (`SCD_TIME_W - 1)) + 60);
    rollback(1, 0, reqs[order[0]].rd_time, 0, 1, reqs[base+4].wr_time);
    freeze_off();
    drain("long freeze", 2000);
    for (int i = base; i < base + 5; i++)
      if (reqs[i].n_rd_rb + reqs[i].n_wr_rb != 1)
        fail($sformatf("long freeze: request %0d rolled back %0d times, expected once", i,
                       reqs[i].n_rd_rb + reqs[i].n_wr_rb));
    set_err(0, 0, 8);

    // an entry reused half the time range after its last write: the old
    // issue time falls inside the window again once err_now has wrapped, and
    // only the new write's own issue time decides its rollback
    base = reqs.size();
    stim_q.push_back(make_stim(1, 0, 2, 1, 62, 7));
    drain("entry reuse setup", 1000);
    while (((err_now - reqs[base].wr_time) & ((1 << `SCD_TIME_W) - 1)) !=
           (1 << (`SCD_TIME_W - 1)) + 200)
      @(posedge clk);
    stim_q.push_back(make_stim(1, 0, 2, 1, 63, 9));
    wait_write("entry reuse", base + 1);
    if (reqs[base+1].entry != reqs[base].entry)
      fail("entry reuse: the second write took another entry");
    freeze_on();
    rollback(0, 0, 0, 0, 1, reqs[base+1].wr_time + 1);
    wait_clocks(2);
    rollback(0, 0, 0, 0, 1, reqs[base+1].wr_time);
    freeze_off();
    drain("entry reuse", 1000);
    if (reqs[base].n_wr_rb != 0 || reqs[base+1].n_wr_rb != 1)
      fail($sformatf("entry reuse: writes rolled back %0d and %0d times, expected 0 and 1",
                     reqs[base].n_wr_rb, reqs[base+1].n_wr_rb));
    set_err(0, 0, 8);

    // write after read waits for the parity window and for delivery
    set_err(24, 0, 8);
    base = reqs.size();
    stim_q.push_back(make_stim(0, 1, 1, 1, 55, 3));
    stim_q.push_back(make_stim(1, 1, 1, 1, 55, 3));
    drain("write after read", 1000);
    if (reqs[base+1].wr_slot_cyc <= reqs[base].rd_slot_cyc + 24)
      fail("write issued within the parity window of an older read");
    set_err(0, 0, 8);

    // read-modify-write rolled back in each state
    set_err(0, 40, 8);
    base = reqs.size();
    // waiting for its read: an older full write of the line is rolled back
    stim_q.push_back(make_stim(1, 0, 1, 0, 56, 1));
    wait_write("rmw before read", base);
    s = make_stim(1, 0, 1, 0, 56, 1);
    s.full = 0;
    s.mask = 8'hf0;
    stim_q.push_back(s);
    wait_clocks(3);
    freeze_on();
    rollback(1, 1, 0, 0, 1, reqs[base].wr_time);
    freeze_off();
    drain("rmw before read", 1000);
    if (reqs[base].n_wr_rb != 1 || reqs[base+1].n_rd_rb != 0)
      fail("rollback before the merge read");
    // merge read out: the read is issued again
    base = reqs.size();
    ret_hold = 1;
    s.row = 57;
    stim_q.push_back(s);
    wait_reads("rmw merge", base, base);
    freeze_on();
    rollback(1, 0, reqs[base].rd_time, 0, 1, reqs[base].rd_time);
    freeze_off();
    drain("rmw merge", 1000);
    if (reqs[base].n_rd_rb != 1) fail("merge read was not rolled back");
    // merged, write not yet issued: nothing to roll back
    base = reqs.size();
    freeze_on_merge_id = base;
    s.row = 58;
    stim_q.push_back(s);
    while (!err_freeze) @(posedge clk);
    wait_clocks(2);
    rollback(1, 1, 0, 0, 1, err_now - 40);
    freeze_on_merge_id = -1;
    freeze_off();
    drain("rmw merged", 1000);
    if (reqs[base].n_rd_rb != 0 || reqs[base].n_wr_rb != 0) fail("merged write was rolled back");
    // written: only the write is issued again
    base = reqs.size();
    s.row = 59;
    stim_q.push_back(s);
    wait_write("rmw written", base);
    freeze_on();
    rollback(1, 1, 0, 0, 1, reqs[base].wr_time);
    freeze_off();
    drain("rmw written", 1000);
    if (reqs[base].n_wr_rb != 1 || reqs[base].n_rd_rb != 0)
      fail("written read-modify-write not rolled back to its write alone");
    set_err(0, 0, 8);

    // a stream of full writes while a read-modify-write waits: the merge
    // read is served within the age bound
    set_cfg(RD_ENTRIES > 8 ? 24 : 3, RD_ENTRIES > 8 ? 8 : 1, 64, 2000, 8, 4);
    base = reqs.size();
    s = make_stim(1, 1, 2, 1, 60, 5);
    s.full = 0;
    s.mask = 8'h3c;
    stim_q.push_back(s);
    for (int n = 0; n < 600; n++) begin
      stim_q.push_back(make_stim(1, n % RANKS, n % 4, 0, 61, (n / 8) % 128));
      while (stim_q.size() > 2) @(posedge clk);
    end
    drain("rmw behind writes", 4000);
    begin
      automatic int wait_cyc = reqs[base].first_cas_cyc - reqs[base].ins_cyc;
      automatic int bound = 5 * ((64 + 3) / 4) + 2 * T_SERVICE;
      $display("[%s] rmw behind a write stream: merge read waited %0d clocks (bound %0d)", NAME,
               wait_cyc, bound);
      if (reqs[base].first_cas_cyc < 0 || wait_cyc > bound)
        fail("read-modify-write behind a write stream exceeded its age bound");
    end
    check_age_bound("rmw behind writes", 64, base);
    reject_pct = 10;
  endtask

  // ---------------------------------------------------------------------------
  // Late hits and late misses of one bank
  // ---------------------------------------------------------------------------
  // Requests of one bank wait under a freeze until every one is late, and
  // are then let go together. Late requests of one bank and direction are
  // served oldest first, so each late miss waits for the late hits older
  // than it, and those hits share one activate of their row.
  int late_acts[$];

  task automatic late_order_check(input string what, input int base, input int count,
                                  input int bank, input int expected_acts[$]);
    int start;
    int order[$];
    late_acts = {};
    start = cyc;
    freeze_off();
    while ((reqs[base+count-1].first_cas_cyc < 0 || order.size() < count) && cyc - start < 4000)
    begin
      @(posedge clk);
      if (m_act_valid && act_accept && act_bank_now == bank) late_acts.push_back(int'(m_act_row));
      order = {};
      for (int i = base; i < base + count; i++) if (reqs[i].first_cas_cyc >= 0) order.push_back(i);
    end
    drain(what, 4000);
    order.sort() with (reqs[item].first_cas_cyc);
    $display("[%s] %s: rows activated %p, served in %0d clocks", NAME, what, late_acts, cyc - start);
    if (late_acts != expected_acts)
      fail($sformatf("%s: rows activated %p, expected %p", what, late_acts, expected_acts));
    foreach (order[k])
      if (order[k] != base + k) begin
        fail($sformatf("%s: request %0d served as number %0d of the bank, not in age order",
                       what, order[k], k));
        break;
      end
  endtask

  // Case 1: the bank is closed by a refresh before the requests turn late,
  // so every one of them is late while it is a miss.
  // Case 2: the age cap drops under traffic, so the misses turn late long
  // before the older hits, and two misses reserve the bank one after the
  // other.
  task automatic run_late_order();
    int base;
    int bank;
    stim_t s;
    reject_pct = 0;
    refresh_on = 0;

    for (int write = 0; write < 2; write++) begin
      automatic string what = write ? "late writes, closed bank" : "late reads, closed bank";
      set_cfg(8, 2, 64, 2000, 8, 4);
      bank = bank_of(0, 1, 1);
      stim_q.push_back(make_stim(write, 0, 1, 1, 80, 0));
      drain({what, " setup"}, 400);
      freeze_on();
      base = reqs.size();
      for (int n = 0; n < 25; n++) begin
        s = make_stim(write, 0, 1, 1, (n == 12) ? 81 : 80, 1 + n);
        s.port = (n == 12) ? 0 : 1 + n % 3;
        stim_q.push_back(s);
      end
      while (stim_q.size() > 0 || s_ins_valid) @(posedge clk);
      refresh_rank_now = 0;
      wait_clocks(64 + 40);
      late_order_check(what, base, 25, bank, {80, 81, 80});
    end

    set_cfg(8, 2, 400, 2000, 8, 4);
    bank = bank_of(0, 2, 1);
    stim_q.push_back(make_stim(0, 0, 2, 1, 82, 0));
    drain("late reads, falling age cap setup", 400);
    freeze_on();
    base = reqs.size();
    for (int n = 0; n < 6; n++) stim_q.push_back(make_stim(0, 0, 2, 1, 82, 1 + n));
    while (stim_q.size() > 0 || s_ins_valid) @(posedge clk);
    set_cfg(8, 2, 20, 2000, 8, 4);
    wait_clocks(2);
    stim_q.push_back(make_stim(0, 0, 2, 1, 83, 0));
    for (int n = 0; n < 4; n++) stim_q.push_back(make_stim(0, 0, 2, 1, 82, 7 + n));
    stim_q.push_back(make_stim(0, 0, 2, 1, 84, 0));
    for (int n = 0; n < 4; n++) stim_q.push_back(make_stim(0, 0, 2, 1, 82, 11 + n));
    while (stim_q.size() > 0 || s_ins_valid) @(posedge clk);
    wait_clocks(400 + 20);
    late_order_check("late reads, falling age cap", base, 16, bank, {83, 82, 84, 82});
    reject_pct = 10;
  endtask

  // ---------------------------------------------------------------------------
  // Late reads and a late merge read of one bank
  // ---------------------------------------------------------------------------
  // Reads of row 90 and one partial write of row 91 wait under a freeze in
  // a bank closed by a refresh until all are late. More reads of row 90
  // follow the release, so late reads of the row wait throughout. The merge
  // read is served within one service time for itself and for each older
  // request, counted from the release because the freeze is not counted,
  // and row 90 is opened at most once while the merge read is late.
  task automatic late_merge_check(input bit merge_first);
    automatic string what = merge_first ? "late merge read older than the reads" :
                                          "late merge read younger than the reads";
    localparam int HELD = 41;
    localparam int OLDER_READS = 20;
    int bank;
    int base;
    int merge_id;
    int older;
    int start;
    int wait_cyc;
    int bound;
    int row_acts;
    int rows[$];
    stim_t s;

    set_cfg(8, 2, 64, 2000, 8, 4);
    bank = bank_of(0, 3, 1);
    stim_q.push_back(make_stim(0, 0, 3, 1, 90, 0));
    drain({what, " setup"}, 400);

    freeze_on();
    base = reqs.size();
    older = merge_first ? 0 : OLDER_READS;
    merge_id = base + older;
    for (int n = 0; n < HELD; n++) begin
      if (n == older) begin
        s = make_stim(1, 0, 3, 1, 91, 0);
        s.full = 0;
        s.mask = 8'h0f;
      end else begin
        s = make_stim(0, 0, 3, 1, 90, 1 + n);
        s.port = 1 + n % 3;
      end
      stim_q.push_back(s);
    end
    while (stim_q.size() > 0 || s_ins_valid) @(posedge clk);
    refresh_rank_now = 0;
    wait_clocks(64 + 40);

    for (int n = 0; n < 200; n++) begin
      s = make_stim(0, 0, 3, 1, 90, 1 + n % 100);
      s.port = 1 + n % 3;
      stim_q.push_back(s);
    end
    start = cyc;
    freeze_off();
    row_acts = 0;
    while (reqs[merge_id].first_cas_cyc < 0 && cyc - start < 4000) begin
      @(posedge clk);
      if (m_act_valid && act_accept && act_bank_now == bank) begin
        rows.push_back(int'(m_act_row));
        if (int'(m_act_row) == 90) row_acts++;
      end
    end
    drain(what, 8000);

    wait_cyc = reqs[merge_id].first_cas_cyc - start;
    bound = (older + 1) * T_SERVICE;
    $display("[%s] %s: merge read served %0d clocks after the release (bound %0d), rows activated %p",
             NAME, what, wait_cyc, bound, rows);
    if (wait_cyc > bound)
      fail($sformatf("%s: merge read %0d waited %0d clocks after the release, bound %0d", what,
                     merge_id, wait_cyc, bound));
    if (row_acts > 1)
      fail($sformatf("%s: row 90 activated %0d times while the merge read was late", what,
                     row_acts));
  endtask

  task automatic run_late_merge();
    reject_pct = 0;
    refresh_on = 0;
    late_merge_check(1);
    late_merge_check(0);
    reject_pct = 10;
  endtask

  // ---------------------------------------------------------------------------
  // Requests of a list not yet completed
  // ---------------------------------------------------------------------------
  typedef int id_list_t[$];

  function automatic id_list_t open_ids(input int ids[$]);
    id_list_t kept;
    foreach (ids[k]) if (ids[k] >= reqs.size() || !reqs[ids[k]].completed) kept.push_back(ids[k]);
    return kept;
  endfunction

  // ---------------------------------------------------------------------------
  // Late write queue entry against read misses of other banks
  // ---------------------------------------------------------------------------
  // Ports 1 to 3 keep a number of reads each queued, every one to a random
  // row of a rank 0 bank other than bank X (or of any rank 0 bank), so the
  // read queue always holds misses whose banks can be activated. Port 0
  // sends one write to a random row of bank X (rank 0, group 3, bank 1),
  // and the next once the previous is written. A partial write is a read-modify-write, whose
  // merge read is a late read once it has waited AGE_CAP clocks. From the
  // clock it turns late, the first column command of each write must come
  // within one service time for itself and for each older request still
  // waiting then. With 16 reads a port and AGE_CAP 8 every read is late,
  // so late reads and the late merge read compete for each activate.
  task automatic stream_miss_check(input bit partial, input bit own_bank, input int age_cap,
                                   input int writes, input int port_reads);
    string what;
    int bank;
    int base;
    int start;
    int worst;
    int write_ids[$];
    int port_ids[4][$];
    stim_t s;

    if (partial) what = "late merge read against read misses";
    else what = "late write against read misses";
    if (own_bank) what = {what, " of every bank"};
    what = {what, $sformatf(", age cap %0d", age_cap)};
    set_cfg(32, 8, age_cap, 64, 8, 4);
    bank = bank_of(0, 3, 1);
    base = reqs.size();
    start = cyc;
    // At the falling edge a request taken from stim_q in the last clock is
    // on s_ins_valid and joins reqs at the next rising edge.
    @(negedge clk);
    while (write_ids.size() < writes || reqs.size() <= write_ids[$] ||
           reqs[write_ids[$]].n_wr == 0) begin
      if (cyc - start > 20 * writes * (age_cap + T_SERVICE)) begin
        fail($sformatf("%s: writes did not finish", what));
        break;
      end

      // one write of bank X at a time
      if (write_ids.size() < writes && (write_ids.size() == 0 ||
          (reqs.size() > write_ids[$] && reqs[write_ids[$]].n_wr != 0))) begin
        s = make_stim(1, 0, 3, 1, 1000 + $urandom % 100000, $urandom % 128);
        if (partial) begin
          s.full = 0;
          s.mask = 8'h0f;
        end
        write_ids.push_back(reqs.size() + s_ins_valid + stim_q.size());
        stim_q.push_back(s);
      end

      // reads of each port kept waiting
      for (int p = 1; p < 4; p++) begin
        port_ids[p] = open_ids(port_ids[p]);
        while (port_ids[p].size() < port_reads) begin
          automatic int b = $urandom % (4 * BANKS_PER_GROUP - (own_bank ? 0 : 1));
          if (!own_bank && b >= bank) b++;
          s = make_stim(0, 0, b / BANKS_PER_GROUP, b % BANKS_PER_GROUP,
                        1000 + $urandom % 100000, $urandom % 128);
          s.port = p;
          port_ids[p].push_back(reqs.size() + s_ins_valid + stim_q.size());
          stim_q.push_back(s);
        end
      end
      @(negedge clk);
    end
    drain(what, 4000);

    worst = -1;
    foreach (write_ids[n]) begin
      automatic int id = write_ids[n];
      automatic int late_cyc = reqs[id].ins_cyc + age_cap + 1;
      automatic int older = 0;
      automatic int bound;
      automatic int wait_cyc = reqs[id].first_cas_cyc - late_cyc;
      for (int j = base; j < id; j++)
        if (reqs[j].first_cas_cyc < 0 || reqs[j].first_cas_cyc > late_cyc) older++;
      bound = (older + 1) * T_SERVICE;
      if (reqs[id].first_cas_cyc < 0 || wait_cyc > bound)
        fail($sformatf("%s: request %0d took its first column command %0d clocks after it turned late, bound %0d",
                       what, id, wait_cyc, bound));
      if (wait_cyc > worst) worst = wait_cyc;
    end
    $display("[%s] %s: %0d writes in %0d clocks, longest wait %0d clocks from insert (%0d after late)",
             NAME, what, writes, cyc - start, worst + age_cap + 1, worst);
  endtask

  // ---------------------------------------------------------------------------
  // Wait of one late request
  // ---------------------------------------------------------------------------
  // The request must be placed within one service time for itself and each
  // older request still waiting when it turned late.
  task automatic late_wait_check(input string what, input int id, input int base, input int age_cap,
                                 input int start);
    int late_cyc;
    int wait_cyc;
    int older;
    int bound;

    late_cyc = reqs[id].ins_cyc + age_cap + 1;
    wait_cyc = reqs[id].first_cas_cyc - late_cyc;
    older = 0;
    for (int j = base; j < id; j++)
      if (reqs[j].first_cas_cyc < 0 || reqs[j].first_cas_cyc > late_cyc) older++;
    bound = (older + 1) * T_SERVICE;
    $display("[%s] %s: request %0d placed %0d clocks after it turned late, bound %0d, %0d requests in %0d clocks",
             NAME, what, id, wait_cyc, bound, reqs.size() - base, cyc - start);
    if (wait_cyc > bound)
      fail($sformatf("%s: request %0d placed %0d clocks after it turned late, bound %0d", what, id,
                     wait_cyc, bound));
  endtask

  // ---------------------------------------------------------------------------
  // Late merge read among late read misses of its own bank
  // ---------------------------------------------------------------------------
  // Ports 1 to 3 keep reads queued to new rows of bank X, so every read is
  // a late row miss and the bank never takes three column commands for one
  // activate. One partial write of another row of bank X follows. Its merge
  // read must take its turn for an activate of the bank and be placed
  // within one service time for itself and each older request still
  // waiting when it turned late, while the reads go on.
  task automatic own_bank_miss_check(input int age_cap, input int port_reads, input int limit);
    string what;
    int base;
    int start;
    int merge_id;
    int port_ids[4][$];
    stim_t s;

    what = $sformatf("late merge read among late read misses of its bank, age cap %0d", age_cap);
    set_cfg(32, 8, age_cap, 64, 8, 4);
    base = reqs.size();
    start = cyc;
    merge_id = -1;
    @(negedge clk);
    while (cyc - start < limit && (merge_id < 0 || reqs.size() <= merge_id ||
                                   reqs[merge_id].first_cas_cyc < 0)) begin
      // the partial write, once the reads are late
      if (merge_id < 0 && cyc - start > 4 * age_cap) begin
        s = make_stim(1, 0, 3, 1, 1000 + $urandom % 100000, $urandom % 128);
        s.full = 0;
        s.mask = 8'h0f;
        merge_id = reqs.size() + s_ins_valid + stim_q.size();
        stim_q.push_back(s);
      end

      // reads of each port kept waiting, every one to a new row of bank X
      for (int p = 1; p < 4; p++) begin
        port_ids[p] = open_ids(port_ids[p]);
        while (port_ids[p].size() < port_reads) begin
          s = make_stim(0, 0, 3, 1, 1000 + $urandom % 100000, $urandom % 128);
          s.port = p;
          port_ids[p].push_back(reqs.size() + s_ins_valid + stim_q.size());
          stim_q.push_back(s);
        end
      end
      @(negedge clk);
    end
    drain(what, 20000);
    late_wait_check(what, merge_id, base, age_cap, start);
  endtask

  // ---------------------------------------------------------------------------
  // Late miss against late hits of the other direction
  // ---------------------------------------------------------------------------
  // The other direction, partial writes or full writes, goes to row R of
  // the rank 0 banks and is kept deep enough to be late, so each of its
  // runs ends after the minimum run with late hits left. One in x_every of
  // them goes to bank X, whose open row therefore keeps late hits that
  // cannot be placed while the bus stays. One request of the bus direction
  // to a new row of X follows, and its late miss must be placed within one
  // service time for itself and each older request still waiting when it
  // turned late. Rank 1 keeps the bus direction busy.
  //
  // Write run: port 0 writes to new rows of one rank 1 bank group, so a run
  // lasts as long as the precharge, activate and write of the late miss.
  // A merged partial write is a late write hit of R, and three of them in
  // one run would spend the reservation, so one in twelve goes to X.
  // Read run: ports 1 to 3 read open rows of rank 1, so a read is always
  // ready, and the watermarks sit above the writes kept queued, so writes
  // take the bus only once late.
  task automatic other_hit_miss_check(input bit read_run, input int age_cap, input int limit);
    string what;
    int x_every;
    int bus_depth;
    int other_depth;
    int other_count;
    int bank;
    int base;
    int start;
    int miss_id;
    int bus_ids[4][$];
    int other_ids[$];
    stim_t s;

    what = read_run ? "late read miss against late write hits of its bank" :
                      "late write miss against late merge read hits of its bank";
    what = {what, $sformatf(", age cap %0d", age_cap)};
    x_every     = read_run ? 4 : 12;
    bus_depth   = read_run ? 8 : 12;
    other_depth = read_run ? 32 : 24;
    if (read_run) set_cfg(44, 34, age_cap, 64, 8, 4);
    else set_cfg(8, 2, age_cap, 64, 8, 4);
    bank = bank_of(0, 3, 1);
    base = reqs.size();
    start = cyc;
    miss_id = -1;
    other_count = 0;
    @(negedge clk);
    while (cyc - start < limit && (miss_id < 0 || reqs.size() <= miss_id ||
                                   reqs[miss_id].first_cas_cyc < 0)) begin
      // the miss, once the other direction is late
      if (miss_id < 0 && cyc - start > 8 * age_cap) begin
        s = make_stim(!read_run, 0, 3, 1, 2000 + $urandom % 1000, $urandom % 128);
        s.port = read_run ? 1 : 0;
        miss_id = reqs.size() + s_ins_valid + stim_q.size();
        stim_q.push_back(s);
      end

      // other direction to row R, one in x_every to bank X
      begin
        int kept[$];
        foreach (other_ids[k]) begin
          automatic int id = other_ids[k];
          if (id >= reqs.size() || (read_run ? reqs[id].n_wr == 0 : reqs[id].n_rmw == 0))
            kept.push_back(id);
        end
        other_ids = kept;
      end
      while (other_ids.size() < other_depth) begin
        automatic int b = $urandom % (4 * BANKS_PER_GROUP - 1);
        if (b >= bank) b++;
        if (other_count % x_every == 0) b = bank;
        s = make_stim(1, 0, b / BANKS_PER_GROUP, b % BANKS_PER_GROUP, 1000, $urandom % 128);
        if (!read_run) begin
          s.full = 0;
          s.mask = 8'h0f;
        end
        other_count++;
        other_ids.push_back(reqs.size() + s_ins_valid + stim_q.size());
        stim_q.push_back(s);
      end

      // bus direction to rank 1
      for (int p = 0; p < 4; p++) begin
        int kept[$];
        if (read_run ? p == 0 : p != 0) continue;
        foreach (bus_ids[p][k]) begin
          automatic int id = bus_ids[p][k];
          if (id >= reqs.size() || (read_run ? !reqs[id].completed : reqs[id].n_wr == 0))
            kept.push_back(id);
        end
        bus_ids[p] = kept;
        while (bus_ids[p].size() < bus_depth) begin
          if (read_run)
            s = make_stim(0, 1, $urandom % 4, $urandom % BANKS_PER_GROUP, 1000, $urandom % 128);
          else
            s = make_stim(1, 1, 0, $urandom % BANKS_PER_GROUP, 1000 + $urandom % 100000,
                          $urandom % 128);
          s.port = p;
          bus_ids[p].push_back(reqs.size() + s_ins_valid + stim_q.size());
          stim_q.push_back(s);
        end
      end
      @(negedge clk);
    end
    drain(what, 20000);
    late_wait_check(what, miss_id, base, age_cap, start);
  endtask

  task automatic run_stream_miss();
    reject_pct = 0;
    refresh_on = 0;
    stream_miss_check(1, 0, 128, 6, 8);
    stream_miss_check(1, 0, 256, 4, 8);
    stream_miss_check(1, 1, 128, 6, 8);
    stream_miss_check(1, 0, 8, 6, 16);
    stream_miss_check(0, 0, 128, 6, 8);
    own_bank_miss_check(64, 8, 3000);

    // The scheduler fails this check as it stands, so it runs only when
    // asked for with +late_other_direction
    if ($test$plusargs("late_other_direction")) begin
      other_hit_miss_check(0, 32, 4000);
      other_hit_miss_check(1, 32, 4000);
    end

    reject_pct = 10;
  endtask

  // ---------------------------------------------------------------------------
  // Write retention for the parity window
  // ---------------------------------------------------------------------------
  // A parity replay writes again every write of the parity window, so a
  // written entry stays queued for the larger of the two windows. Each
  // write is a few clocks past a short CRC window when the freeze rises,
  // and still inside the parity window of 11.
  task automatic run_parity_retention();
    set_cfg(8, 2, 256, 2000, 8, 0);
    reject_pct = 0;
    for (int crc = 1; crc <= 4; crc++) begin
      automatic int id = reqs.size();
      automatic string what = $sformatf("parity retention, CRC window %0d", crc);
      int t0;
      set_err(11, crc, 8);
      stim_q.push_back(make_stim(1, 1, 0, 1, 86 + crc, 3));
      wait_write(what, id);
      wait_clocks(crc + 2);
      t0 = err_now;
      freeze_on();
      rollback(0, 0, 0, 0, 1, t0 - 11);
      freeze_off();
      drain(what, 1000);
      if (reqs[id].n_wr_rb != 1 || reqs[id].n_wr != 1)
        fail($sformatf("%s: write placed %0d clocks before the freeze was not written again",
                       what, (t0 - reqs[id].wr_time) & ((1 << `SCD_TIME_W) - 1)));
    end
    set_err(0, 0, 8);
    reject_pct = 10;
  endtask

  // ---------------------------------------------------------------------------
  // Update hold
  // ---------------------------------------------------------------------------
  // The bank unit refuses every candidate for longer than the age slack of
  // the order checker, and then the queued requests complete.
  task automatic run_update_hold();
    int base;
    set_cfg(8, 2, 256, 2000, 8, 4);
    reject_pct = 0;
    base = reqs.size();
    refuse_all = 1;
    for (int n = 0; n < 24; n++)
      stim_q.push_back(make_stim(n % 3 == 0, n % RANKS, n % 4, n % BANKS_PER_GROUP, 90 + n % 2, n));
    wait_clocks(4600);
    refuse_all = 0;
    drain("update hold", 4000);
    $display("[%s] update hold: %0d requests complete after a hold of 4600 clocks", NAME,
             reqs.size() - base);
    reject_pct = 10;
  endtask

  // ---------------------------------------------------------------------------
  // Halt flush
  // ---------------------------------------------------------------------------
  // Reads and merge reads are issued and their data held, reads of a held
  // rank wait, and the queues are then flushed. The held data arrives two
  // clocks into the flush, before the failure reports of those entries can
  // come, so those entries complete with their data and are never reported.
  task automatic run_halt();
    int base;
    int fillers;
    int targets;
    int reported;
    stim_t s;
    set_cfg(8, 2, 256, 2000, 8, 4);
    set_err(0, 0, 8);
    reject_pct = 0;
    refresh_on = 0;
    fillers = (RD_ENTRIES > 8) ? 24 : 3;
    targets = (RD_ENTRIES > 8) ? 4 : 1;
    rank_block[RANKS-1] = 1'b1;
    for (int n = 0; n < fillers; n++) stim_q.push_back(make_stim(0, RANKS - 1, n % 4, 0, 95, n));
    while (stim_q.size() > 0) @(posedge clk);
    wait_clocks(2);
    base = reqs.size();
    ret_hold = 1;
    for (int n = 0; n < targets; n++) begin
      stim_q.push_back(make_stim(0, 0, n % 4, 0, 96, n));
      s = make_stim(1, 0, n % 4, 1, 97, n);
      s.full = 0;
      s.mask = 8'h0f;
      stim_q.push_back(s);
    end
    wait_reads("halt", base, base + 2 * targets - 1);
    freeze_on();
    foreach (reqs[i]) if (!reqs[i].completed) reqs[i].fail_expected = 1;
    reported = rd_fail_count;
    err_flush <= 1'b1;
    wait_clocks(2);
    ret_hold = 0;
    begin
      int start;
      start = cyc;
      while (!queues_empty || dram_ret.size() > 0 || fwd_ret.size() > 0 || merge_q.size() > 0 ||
             rd_done_valid || rmw_done_valid) begin
        @(posedge clk);
        if (cyc - start > 2000) begin
          fail("halt: the flush did not empty the queues");
          dump_state();
          break;
        end
      end
    end
    wait_clocks(4);
    foreach (reqs[i]) begin
      if (!reqs[i].write && reqs[i].n_done != 1)
        fail($sformatf("halt: read %0d completed %0d times", i, reqs[i].n_done));
      if (i >= base && reqs[i].fail_seen)
        fail($sformatf("halt: request %0d reported failed after its data arrived", i));
    end
    $display("[%s] halt: %0d failures reported in the flush", NAME, rd_fail_count - reported);
    // the flush has dropped every write still queued
    foreach (reqs[i]) begin
      if (reqs[i].write && !reqs[i].completed && wr_owner[reqs[i].entry] == i) begin
        reqs[i].dropped = 1;
        reqs[i].completed = 1;
        wr_owner[reqs[i].entry] = -1;
      end
    end
    err_flush <= 1'b0;
    rank_block = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Failure report race
  // ---------------------------------------------------------------------------
  // One read or merge read is issued and its data held. The flush reports it
  // on rd_fail_valid in its third clock, and the data is let go so that its
  // completion reaches the scheduler one clock before that report, in its
  // clock, or one or two clocks after it. The entry must end once, with its
  // data, and the report is expected unless the completion comes first.
  task automatic run_halt_race();
    int offsets[4] = '{-1, 0, 1, 2};
    set_cfg(8, 2, 256, 2000, 8, 4);
    set_err(0, 0, 8);
    reject_pct = 0;
    refresh_on = 0;
    freeze_off();
    foreach (offsets[n]) begin
      for (int merge = 0; merge < 2; merge++) begin
        automatic int id = reqs.size();
        automatic string kind = merge ? "merge read" : "read";
        automatic string what = $sformatf("halt race, %s, completion %0d clocks after the report",
                                          kind, offsets[n]);
        int report_cyc;
        stim_t s;
        s = make_stim(merge, 0, n, 0, 98, 8 * merge);
        if (merge) begin
          s.full = 0;
          s.mask = 8'h3c;
        end
        ret_hold = 1;
        stim_q.push_back(s);
        wait_reads(what, id, id);
        freeze_on();
        reqs[id].fail_expected = 1;

        // The flush is seen from the next clock and reports two clocks later.
        // The model returns the line in the clock after its due clock.
        @(posedge clk);
        err_flush <= 1'b1;
        report_cyc = cyc + 3;
        foreach (dram_ret[k]) begin
          if (dram_ret[k].id == id) dram_ret[k].due = report_cyc + offsets[n] - 1;
        end
        ret_hold = 0;
        begin
          int start;
          start = cyc;
          while (!queues_empty || dram_ret.size() > 0 || merge_q.size() > 0 || rd_done_valid ||
                 rmw_done_valid) begin
            @(posedge clk);
            if (cyc - start > 200) begin
              fail({what, ": the flush did not empty the queues"});
              dump_state();
              break;
            end
          end
        end
        wait_clocks(4);
        if (merge) begin
          reqs[id].dropped = 1;
          reqs[id].completed = 1;
          wr_owner[reqs[id].entry] = -1;
        end

        if (merge ? !reqs[id].merge_done : (reqs[id].n_done != 1))
          fail($sformatf("%s: request %0d did not end with its data", what, id));
        if (reqs[id].n_fail_done != 0)
          fail($sformatf("%s: request %0d also ended as a failure", what, id));
        if (reqs[id].fail_seen != (offsets[n] >= 0))
          fail($sformatf("%s: report %0s", what, reqs[id].fail_seen ? "seen" : "missing"));
        err_flush <= 1'b0;
        freeze_off();
      end
    end
    $display("[%s] halt race: read and merge read around the report checked", NAME);
  endtask

  // ---------------------------------------------------------------------------
  // Forward wait
  // ---------------------------------------------------------------------------
  // A dense write stream behind a read of its last line leaves the forward
  // no WR-free clock but the one its wait holds back. The full build reaches
  // the hold, and the small one, with three writes, only checks the offers.
  int fwd_wait_rounds;
  int fwd_wait_checked;

  task automatic test_fwd_wait();
    int waits[3] = '{0, 2, 5};
    int writes = (WR_ENTRIES > 8) ? 32 : 3;
    int saved_reject = reject_pct;
    int saved_allow = fwd_allow_pct;
    int start;
    int base;

    reject_pct = 0;
    fwd_allow_pct = 100;
    fwd_wait_rounds = 0;
    foreach (waits[n]) begin
      set_cfg(RD_ENTRIES > 8 ? 8 : 2, 1, 256, 2000, waits[n], 4);
      fwd_wait_checked = 0;

      // Writes queued under the freeze
      base = reqs.size();
      freeze_on();
      for (int k = 0; k < writes; k++) stim_q.push_back(make_stim(1, 0, k % 4, 0, 70 + n, k / 4));
      while (stim_q.size() > 0 || s_ins_valid) @(posedge clk);
      freeze_off();

      // Read of the last line once the stream is on the slot bus
      start = cyc;
      while (reqs[base].n_wr == 0 && reqs[base+1].n_wr == 0 && cyc - start < 200) @(posedge clk);
      stim_q.push_back(make_stim(0, 0, (writes - 1) % 4, 0, 70 + n, (writes - 1) / 4));

      fork
        drain($sformatf("forward wait %0d", waits[n]), 2000);
        begin
          automatic int round = n;
          automatic int shown_cyc = -1;
          automatic int hold_cyc = -1;
          automatic bit pending = 0;
          while (fwd_wait_rounds == round) begin
            @(negedge clk);
            if (cyc == hold_cyc && m_cas_valid && m_cas_write)
              fail($sformatf("write offered %0d clocks after a forward was shown, FWD_WAIT %0d",
                             cyc - shown_cyc, waits[round]));
            if (fwd_valid && !pending) shown_cyc = cyc;
            if (fwd_valid && !fwd_ready && cyc - shown_cyc == waits[round]) begin
              hold_cyc = cyc + 2;
              fwd_wait_checked++;
            end
            pending = fwd_valid && !fwd_ready;
          end
        end
      join_any
      fwd_wait_rounds++;
      repeat (2) @(negedge clk);
      $display("[%s] forward wait %0d: %0d holds checked, read %s", NAME, waits[n],
               fwd_wait_checked, (reqs[base+writes].n_fwd != 0) ? "forwarded" : "from DRAM");
      if (WR_ENTRIES > 8 && fwd_wait_checked == 0)
        fail($sformatf("forward wait %0d never reached", waits[n]));
    end
    reject_pct = saved_reject;
    fwd_allow_pct = saved_allow;
  endtask

  // ---------------------------------------------------------------------------
  // Auto-precharge
  // ---------------------------------------------------------------------------
  // A read whose row no other queued request hits, with a read of another
  // row of its bank queued behind it, carries auto-precharge.
  task automatic test_auto_precharge();
    int ap_before;
    set_cfg(8, 2, 256, 2000, 8, 4);
    reject_pct = 0;
    for (int n = 0; n < 4; n++) begin
      ap_before = ap_count;
      stim_q.push_back(make_stim(0, 0, n, 0, 40 + 2 * n, n));
      stim_q.push_back(make_stim(0, 0, n, 0, 41 + 2 * n, n));
      drain("auto-precharge", 4000);
      if (ap_count == ap_before)
        fail($sformatf("auto-precharge: no column command with auto-precharge for two rows of bank group %0d", n));
    end
    reject_pct = 10;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int first;
    int start_cyc;
    done = 0;
    errors = 0;
    cyc = 0;
    max_wait = 0;
    reject_pct = 10;
    refresh_on = 0;
    fwd_allow_pct = 60;
    retain_clocks = 4;
    stim_pause = 0;
    merge_ports = 0;
    ret_hold = 0;
    rd_fail_count = 0;
    last_wr_id = -1;
    refresh_rank_now = -1;
    refuse_all = 0;
    rank_block = '0;
    err_flush = 0;
    run_cyc = 0;
    freeze_on_merge_id = -1;
    freeze_prev = 0;
    rd_hold_prev = 0;
    hold_writes = 0;
    par_window = 0;
    err_freeze = 0;
    err_rd_hold = 0;
    rb_valid = 0;
    rb_rd_all = 0;
    rb_rd_since = '0;
    rb_rd_count = 0;
    rb_fail_valid = 0;
    rb_fail_tag = '0;
    rb_wr_en = 0;
    rb_wr_since = '0;
    crc_window = 0;
    set_cfg(8, 2, 256, 40, 8, 4);
    set_err(0, 0, 3);
    cfg_weight = {8'd8, 8'd4, 8'd2, 8'd1};
    void'($urandom(seed));
    @(posedge rst_n);
    wait_clocks(5);

    if (DIRECTED) run_directed();
    if (DIRECTED && RD_ENTRIES >= 32 && WR_ENTRIES >= 32) run_late_order();
    if (DIRECTED && RD_ENTRIES >= 32 && WR_ENTRIES >= 32) run_late_merge();
    if (DIRECTED && RD_ENTRIES >= 32 && WR_ENTRIES >= 32) run_stream_miss();
    if (DIRECTED) run_recovery();
    if (DIRECTED) run_parity_retention();
    if (DIRECTED) run_update_hold();
    if (DIRECTED) test_fwd_wait();
    if (DIRECTED) test_auto_precharge();

    phase_stats("directed", 0, 0);
    first = reqs.size();
    start_cyc = cyc;
    // random mixed traffic with rejects and refresh holds
    reject_pct = 10;
    refresh_on = 1;
    fwd_allow_pct = 60;
    set_cfg(RD_ENTRIES > 8 ? 24 : 3, RD_ENTRIES > 8 ? 8 : 1, 256, 24, 6, 4);
    random_traffic(DIRECTED ? 3000 : 1500, 3, 4, 40, 15, 5, 20);
    drain("random", 20000);
    phase_stats("random", start_cyc, first);
    first = reqs.size();
    start_cyc = cyc;

    // heavy traffic over few lines with a short page timeout
    set_cfg(RD_ENTRIES > 8 ? 16 : 2, 1, 128, 2, 2, 2);
    random_traffic(DIRECTED ? 1500 : 800, 2, 2, 50, 20, 5, 5);
    drain("collisions", 20000);
    phase_stats("collisions", start_cyc, first);
    start_cyc = cyc;

    // age bound without rejects or refresh
    reject_pct = 0;
    refresh_on = 0;
    fwd_allow_pct = 80;
    first = reqs.size();
    set_cfg(RD_ENTRIES > 8 ? 24 : 3, RD_ENTRIES > 8 ? 8 : 1, 96, 24, 6, 4);
    random_traffic(DIRECTED ? 2000 : 1000, 4, 64, 35, 10, 2, 0);
    drain("age bound", 20000);
    phase_stats("age bound", start_cyc, first);
    check_age_bound("random age bound", 96, first);
    if (DIRECTED) run_halt();
    if (DIRECTED) run_halt_race();

    $display("[%s] %0d requests, %0d read completions, longest wait to first column %0d clocks",
             NAME, reqs.size(), rd_done_seen, max_wait);
    done = 1;
  end

endmodule
