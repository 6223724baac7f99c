// ============================================================================
// scd_sched.v : request scheduler, queues and candidate outputs
// ============================================================================
`include "scd_defs.vh"

module scd_sched #(
    parameter RANKS           = 2,
    parameter BANKS_PER_GROUP = 4,
    parameter RD_ENTRIES      = 64,
    parameter WR_ENTRIES      = 48
) (
    input wire clk,
    input wire rst_n,

    input wire [`SCD_CFG_SCH_W-1:0] cfg_sched,
    /* verilator lint_off UNUSEDSIGNAL */  // only the ECC enable is used
    input wire [`SCD_FEAT_W-1:0] cfg_feat,
    /* verilator lint_on UNUSEDSIGNAL */

    // insert
    input  wire                       s_ins_valid,
    input  wire                       s_ins_write,
    input  wire                       s_ins_rank,
    input  wire [      `SCD_BG_W-1:0] s_ins_bg,
    input  wire [      `SCD_BA_W-1:0] s_ins_ba,
    input  wire [     `SCD_ROW_W-1:0] s_ins_row,
    input  wire [     `SCD_COL_W-1:0] s_ins_col,
    /* verilator lint_off UNUSEDSIGNAL */  // the port lives in the data path information slot
    input  wire [`SCD_REQ_PORT_W-1:0] s_ins_port,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       s_ins_urgent,
    input  wire                       s_ins_full,
    input  wire                       s_ins_scrub,
    output wire                       rd_free_ge1,
    output wire                       rd_free_ge2,
    output wire [     `SCD_IDX_W-1:0] rd_free_idx,
    output wire                       wr_free_ge1,
    output wire                       wr_free_ge2,
    output wire [     `SCD_IDX_W-1:0] wr_free_idx,

    // rank holds and bank state
    input wire [                                            RANKS-1:0] rank_hold,
    input wire [           RANKS*`SCD_BANK_GROUPS*BANKS_PER_GROUP-1:0] bank_open,
    input wire [RANKS*`SCD_BANK_GROUPS*BANKS_PER_GROUP*`SCD_ROW_W-1:0] bank_row,
    input wire [           RANKS*`SCD_BANK_GROUPS*BANKS_PER_GROUP-1:0] bank_rd_ok,
    input wire [           RANKS*`SCD_BANK_GROUPS*BANKS_PER_GROUP-1:0] bank_wr_ok,
    input wire [           RANKS*`SCD_BANK_GROUPS*BANKS_PER_GROUP-1:0] bank_act_ok,
    input wire [           RANKS*`SCD_BANK_GROUPS*BANKS_PER_GROUP-1:0] bank_pre_ok,

    // column candidate
    output wire                  m_cas_valid,
    output wire                  m_cas_write,
    output wire [`SCD_TAG_W-1:0] m_cas_tag,
    output wire                  m_cas_rank,
    output wire [ `SCD_BG_W-1:0] m_cas_bg,
    output wire [ `SCD_BA_W-1:0] m_cas_ba,
    output wire [`SCD_COL_W-1:0] m_cas_col,
    output wire                  m_cas_ap,
    input  wire                  cas_accept,

    // activate candidate
    output wire                  m_act_valid,
    output wire                  m_act_rank,
    output wire [ `SCD_BG_W-1:0] m_act_bg,
    output wire [ `SCD_BA_W-1:0] m_act_ba,
    output wire [`SCD_ROW_W-1:0] m_act_row,
    input  wire                  act_accept,

    // precharge candidate
    output wire                 m_pre_valid,
    output wire                 m_pre_rank,
    output wire [`SCD_BG_W-1:0] m_pre_bg,
    output wire [`SCD_BA_W-1:0] m_pre_ba,
    input  wire                 pre_accept,

    // slot bus
    input wire [                 `SCD_PHASES-1:0] slot_valid,
    input wire [      `SCD_PHASES*`SCD_CMD_W-1:0] slot_cmd,
    input wire [                 `SCD_PHASES-1:0] slot_rank,
    input wire [       `SCD_PHASES*`SCD_BG_W-1:0] slot_bg,
    input wire [       `SCD_PHASES*`SCD_BA_W-1:0] slot_ba,
    /* verilator lint_off UNUSEDSIGNAL */  // row state needs only the command and the bank
    input wire [`SCD_PHASES*`SCD_DRAM_ADDR_W-1:0] slot_addr,
    input wire [      `SCD_PHASES*`SCD_SRC_W-1:0] slot_src,
    input wire [      `SCD_PHASES*`SCD_TAG_W-1:0] slot_tag,
    /* verilator lint_on UNUSEDSIGNAL */

    // forwarding and completion
    output wire                  fwd_valid,
    output wire [`SCD_IDX_W-1:0] fwd_rd_entry,
    output wire [`SCD_IDX_W-1:0] fwd_wr_entry,
    input  wire                  fwd_ready,
    input  wire                  rd_done_valid,
    input  wire [`SCD_IDX_W-1:0] rd_done_entry,
    input  wire                  rmw_done_valid,
    input  wire [`SCD_IDX_W-1:0] rmw_done_entry,
    input  wire                  rmw_done_keep,

    // queue state
    output wire [RANKS-1:0] rank_pending,
    output wire             queues_empty,

    // error recovery
    input  wire [   `SCD_TIME_W-1:0] err_now,
    input  wire                      err_freeze,
    input  wire                      err_rd_hold,
    /* verilator lint_off UNUSEDSIGNAL */  // the data path holds reads for the parity window
    input  wire [`SCD_CFG_ERR_W-1:0] cfg_err,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      rb_valid,
    input  wire                      rb_rd_all,
    input  wire [   `SCD_TIME_W-1:0] rb_rd_since,
    input  wire                      rb_rd_count,
    input  wire                      rb_fail_valid,
    input  wire [    `SCD_TAG_W-1:0] rb_fail_tag,
    input  wire                      rb_wr_en,
    input  wire [   `SCD_TIME_W-1:0] rb_wr_since,
    output wire                      rd_fail_valid,
    output wire [    `SCD_TAG_W-1:0] rd_fail_tag
);


  // ==========================================================================
  // Sizes and fields
  // ==========================================================================
  localparam BANKS = RANKS * `SCD_BANK_GROUPS * BANKS_PER_GROUP;
  localparam BANK_W = $clog2(BANKS);
  localparam BA_BITS = $clog2(BANKS_PER_GROUP);
  localparam WR_COUNT_W = $clog2(WR_ENTRIES + 1);
  localparam PAGE_W = 16;
  localparam PRESCALE_W = 15;
  localparam RETRY_W = 4;
  localparam MERGE_W = 3;

  function automatic [BANK_W-1:0] bank_of;
    input rank;
    input [`SCD_BG_W-1:0] bg;
    /* verilator lint_off UNUSEDSIGNAL */  // upper bank bit unused with two banks per group
    input [`SCD_BA_W-1:0] ba;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [BA_BITS+2:0] full_index;
    begin
      full_index = {rank, bg, ba[BA_BITS-1:0]};
      bank_of    = full_index[BANK_W-1:0];
    end
  endfunction

  wire [7:0] cfg_wr_high = cfg_sched[`SCD_SCH_WR_HI];
  wire [7:0] cfg_wr_low = cfg_sched[`SCD_SCH_WR_LO];
  wire [15:0] cfg_age_cap = cfg_sched[`SCD_SCH_AGE_CAP];
  wire [PAGE_W-1:0] cfg_page_timeout = cfg_sched[`SCD_SCH_PAGE_TO];
  wire [7:0] cfg_fwd_wait = cfg_sched[`SCD_SCH_FWD_WAIT];
  wire [7:0] cfg_retain = cfg_sched[`SCD_SCH_RETAIN];
  wire [7:0] cfg_crc_window = cfg_err[`SCD_ERR_CRC_WIN];
  wire [RETRY_W-1:0] cfg_retry = cfg_err[`SCD_ERR_RD_RETRY];

  // ==========================================================================
  // Age ticks
  // ==========================================================================
  // An entry ages one step per tick, a tick being a quarter of the age cap
  // rounded up. Five steps mark it late, which happens more than the cap and
  // at most 5*ceil(cap/4) clocks after insert. A cap of zero disables aging.
  reg [PRESCALE_W-1:0] age_period_reg;
  reg age_enable_reg;
  reg [PRESCALE_W-1:0] prescale_reg;

  wire [PRESCALE_W-1:0] age_quarter = {1'b0, cfg_age_cap[15:2]} +
      {{(PRESCALE_W - 1) {1'b0}}, |cfg_age_cap[1:0]};
  wire age_tick = age_enable_reg & (prescale_reg >= age_period_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      age_period_reg <= {PRESCALE_W{1'b0}};
      age_enable_reg <= 1'b0;
      prescale_reg   <= {PRESCALE_W{1'b0}};
    end else begin
      age_period_reg <= age_quarter - {{(PRESCALE_W - 1) {1'b0}}, 1'b1};
      age_enable_reg <= (cfg_age_cap != 16'd0);
      prescale_reg   <= age_tick ? {PRESCALE_W{1'b0}} :
          prescale_reg + {{(PRESCALE_W - 1) {1'b0}}, 1'b1};
    end
  end

  // ==========================================================================
  // Candidate outputs
  // ==========================================================================
  wire                  cas_valid_reg;
  wire                  cas_write_reg;
  wire                  cas_queue_reg;
  wire [`SCD_IDX_W-1:0] cas_index_reg;
  wire                  cas_rank_reg;
  wire [ `SCD_BG_W-1:0] cas_bg_reg;
  wire [ `SCD_BA_W-1:0] cas_ba_reg;
  wire [`SCD_COL_W-1:0] cas_col_reg;
  wire [    BANK_W-1:0] cas_bank_reg;
  wire [     BANKS-1:0] cas_ap_bank_reg;
  wire                  cas_ap = cas_ap_bank_reg[cas_bank_reg];

  wire                  act_valid_reg;
  wire                  act_rank_reg;
  wire [ `SCD_BG_W-1:0] act_bg_reg;
  wire [ `SCD_BA_W-1:0] act_ba_reg;
  wire [`SCD_ROW_W-1:0] act_row_reg;
  wire [    BANK_W-1:0] act_bank_reg;

  wire                  pre_shown;
  wire [    BANK_W-1:0] pre_shown_bank;

  wire                  fwd_valid_reg;
  wire [`SCD_IDX_W-1:0] fwd_rd_reg;
  wire [`SCD_IDX_W-1:0] fwd_wr_reg;

  wire                  pre_rank_field = (RANKS > 1) ? pre_shown_bank[BANK_W-1] : 1'b0;

  // A candidate is withdrawn in the clock its rank becomes held, and while
  // the error unit freezes placement or holds reads.
  wire                  cas_held = err_freeze | (err_rd_hold & ~cas_write_reg);

  assign m_cas_valid = cas_valid_reg & ~rank_hold[cas_rank_reg] & ~cas_held;
  assign m_cas_write = cas_write_reg;
  assign m_cas_tag   = {cas_queue_reg, cas_index_reg};
  assign m_cas_rank  = cas_rank_reg;
  assign m_cas_bg    = cas_bg_reg;
  assign m_cas_ba    = cas_ba_reg;
  assign m_cas_col   = cas_col_reg;
  assign m_cas_ap    = cas_ap;

  assign m_act_valid = act_valid_reg & ~rank_hold[act_rank_reg] & ~err_freeze;
  assign m_act_rank  = act_rank_reg;
  assign m_act_bg    = act_bg_reg;
  assign m_act_ba    = act_ba_reg;
  assign m_act_row   = act_row_reg;

  assign m_pre_valid = pre_shown & ~rank_hold[pre_rank_field] & ~err_freeze;
  assign m_pre_rank  = pre_rank_field;
  assign m_pre_bg    = pre_shown_bank[BA_BITS+:`SCD_BG_W];
  assign m_pre_ba    = {{(`SCD_BA_W - BA_BITS) {1'b0}}, pre_shown_bank[BA_BITS-1:0]};

  assign fwd_valid    = fwd_valid_reg;
  assign fwd_rd_entry = fwd_rd_reg;
  assign fwd_wr_entry = fwd_wr_reg;

  wire cas_fire = m_cas_valid & cas_accept;
  wire act_fire = m_act_valid & act_accept;
  wire pre_fire = m_pre_valid & pre_accept;
  wire fwd_fire = fwd_valid_reg & fwd_ready;

  // ==========================================================================
  // Issue time and rollback requests
  // ==========================================================================
  // An accepted command is on the slot bus in the next clock, when err_now
  // has advanced by one, so its issue time is recorded as err_now + 1.
  wire [`SCD_TIME_W-1:0] issue_time = err_now + {{(`SCD_TIME_W - 1) {1'b0}}, 1'b1};
  wire rb_write = rb_valid & rb_wr_en;

  // The failure is charged to the entry named by the fault's tag only.
  wire rb_fail_write = rb_fail_tag[`SCD_TAG_WRQ];
  wire rq_rb_count = rb_rd_count & rb_fail_valid & ~rb_fail_write;
  wire wq_rb_count = rb_rd_count & rb_fail_valid & rb_fail_write;
  wire [`SCD_IDX_W-1:0] rb_fail_index = rb_fail_tag[`SCD_IDX_W-1:0];

  // Picks made in the rollback clock do not see the entries returned to
  // pending, so they are dropped to keep the age order.
  wire pick_drop = rb_valid;

  // per-bank results of u_bank_ok
  wire [BANKS-1:0] bank_clear;
  wire [BANKS-1:0] reserve_expired;
  wire [BANKS-1:0] page_expired;
  wire [BANKS-1:0] cas_rd_bank_ok;
  wire [BANKS-1:0] cas_wr_bank_ok;
  wire [BANKS-1:0] act_bank_ok;
  wire [BANKS-1:0] pre_bank_base;

  // ==========================================================================
  // Insert
  // ==========================================================================
  wire [    BANK_W-1:0] ins_bank = bank_of(s_ins_rank, s_ins_bg, s_ins_ba);
  wire [`SCD_ROW_W-1:0] ins_open_row = bank_row[ins_bank*`SCD_ROW_W+:`SCD_ROW_W];
  wire                  ins_hit = bank_open[ins_bank] & (ins_open_row == s_ins_row);

  wire                  wq_match_any;
  wire [`SCD_IDX_W-1:0] wq_match_index;
  wire                  wq_match_dm;

  // A scrub that meets a live write of its line is dropped at insert.
  wire                  scrub_drop = s_ins_valid & s_ins_write & s_ins_scrub & wq_match_any;
  wire                  rd_alloc = s_ins_valid & ~s_ins_write;
  wire                  wr_alloc = s_ins_valid & s_ins_write & ~scrub_drop;

  // ==========================================================================
  // Queues
  // ==========================================================================
  wire [     BANKS-1:0] ap_bank;
  wire [     BANKS-1:0] pre_entry_ok;
  reg  [     BANKS-1:0] reserved_reg;
  wire                  write_mode_reg;
  wire                  write_any_reg;
  wire                  fwd_hold_reg;
  wire                  merge_hold_reg;
  wire                  merge_room;
  reg  [     BANKS-1:0] rq_miss_reg;
  reg  [     BANKS-1:0] wq_miss_reg;

  // A queue off the bus direction opens rows only in banks where the bus
  // direction had no pending miss in the previous clock, so that its row
  // cannot hold a bank the bus direction needs.
  wire [     BANKS-1:0] rq_act_bank_ok = act_bank_ok & ~(wq_miss_reg & {BANKS{write_mode_reg}});
  wire [     BANKS-1:0] wq_act_bank_ok = act_bank_ok & ~(rq_miss_reg & {BANKS{~write_mode_reg}});

  wire                  shown_read = cas_valid_reg & ~cas_write_reg;
  wire                  shown_write = cas_valid_reg & cas_write_reg;
  wire                  read_enable = ~write_mode_reg & ~shown_write & ~err_rd_hold;
  wire                  write_enable = write_mode_reg & ~shown_read & ~fwd_hold_reg &
      ~merge_hold_reg;
  wire                  rmw_enable = ~shown_write & (~write_mode_reg | ~write_any_reg) &
      merge_room & ~err_rd_hold;

  wire [RD_ENTRIES-1:0] rd_line_match;
  wire [RD_ENTRIES-1:0] rd_undelivered;
  wire [WR_ENTRIES-1:0] wr_full;
  wire [WR_ENTRIES-1:0] wr_freeing;
  wire                  rd_fail_take;
  wire                  wr_fail_take;

  wire                  rq_cas_found;
  wire [           1:0] rq_cas_level;
  wire [`SCD_IDX_W-1:0] rq_cas_index;
  wire                  rq_cas_rank;
  wire [ `SCD_BG_W-1:0] rq_cas_bg;
  wire [ `SCD_BA_W-1:0] rq_cas_ba;
  wire [`SCD_COL_W-1:0] rq_cas_col;
  wire [    BANK_W-1:0] rq_cas_bank;
  wire                  rq_act_found;
  wire                  rq_act_rank;
  wire [ `SCD_BG_W-1:0] rq_act_bg;
  wire [ `SCD_BA_W-1:0] rq_act_ba;
  wire [`SCD_ROW_W-1:0] rq_act_row;
  wire [    BANK_W-1:0] rq_act_bank;
  wire                  rq_pre_found;
  wire [           1:0] rq_pre_level;
  wire [    BANK_W-1:0] rq_pre_bank;
  wire                  rq_fwd_found;
  wire [`SCD_IDX_W-1:0] rq_fwd_index;
  wire [`SCD_IDX_W-1:0] rq_fwd_src;
  wire [     BANKS-1:0] rq_bank_hit;
  wire [     BANKS-1:0] rq_bank_hit2;
  wire [     BANKS-1:0] rq_bank_miss;
  wire [     BANKS-1:0] rq_bank_late_miss;
  wire [     BANKS-1:0] rq_bank_late_hit;
  wire                  rq_ready_any;
  wire                  rq_dram_any;
  wire                  rq_late_any;
  wire                  rq_live_any;
  wire [     RANKS-1:0] rq_rank_pending;
  wire                  rq_fail_any;
  wire [`SCD_IDX_W-1:0] rq_fail_index;

  wire                  wq_cas_found;
  wire [           1:0] wq_cas_level;
  wire [`SCD_IDX_W-1:0] wq_cas_index;
  wire                  wq_cas_write;
  wire                  wq_cas_rank;
  wire [ `SCD_BG_W-1:0] wq_cas_bg;
  wire [ `SCD_BA_W-1:0] wq_cas_ba;
  wire [`SCD_COL_W-1:0] wq_cas_col;
  wire [    BANK_W-1:0] wq_cas_bank;
  wire                  wq_act_found;
  wire                  wq_act_rank;
  wire [ `SCD_BG_W-1:0] wq_act_bg;
  wire [ `SCD_BA_W-1:0] wq_act_ba;
  wire [`SCD_ROW_W-1:0] wq_act_row;
  wire [    BANK_W-1:0] wq_act_bank;
  wire                  wq_pre_found;
  wire [           1:0] wq_pre_level;
  wire [    BANK_W-1:0] wq_pre_bank;
  wire [     BANKS-1:0] wq_bank_hit;
  wire [     BANKS-1:0] wq_bank_hit2;
  wire [     BANKS-1:0] wq_bank_miss;
  wire [     BANKS-1:0] wq_bank_late_miss;
  wire [     BANKS-1:0] wq_bank_late_hit;
  wire                  wq_write_ready_any;
  wire                  wq_write_any;
  wire                  wq_write_late_any;
  wire                  wq_rmw_any;
  wire                  wq_live_any;
  wire [     RANKS-1:0] wq_rank_pending;
  wire [WR_COUNT_W-1:0] wq_pending_count;
  wire                  wq_free_ge1;
  wire                  wq_free_ge2;
  wire                  wq_rmw_late_any;
  wire                  wq_fail_any;
  wire [`SCD_IDX_W-1:0] wq_fail_index;
  wire [   MERGE_W-1:0] wq_merge_back;

  // entry state read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RD_ENTRIES-1:0] rd_failed;
  wire [WR_ENTRIES-1:0] wr_failed;
  wire [WR_ENTRIES-1:0] wr_merging;
  /* verilator lint_on UNUSEDSIGNAL */

  scd_sched_rdq #(
      .RANKS          (RANKS),
      .BANKS_PER_GROUP(BANKS_PER_GROUP),
      .ENTRIES        (RD_ENTRIES),
      .WR_ENTRIES     (WR_ENTRIES),
      .BANKS          (BANKS),
      .BANK_W         (BANK_W),
      .RETRY_W        (RETRY_W)
  ) u_rdq (
      .clk            (clk),
      .rst_n          (rst_n),
      .ins_valid      (rd_alloc),
      .ins_check      (wr_alloc),
      .ins_index      (rd_free_idx),
      .ins_rank       (s_ins_rank),
      .ins_bg         (s_ins_bg),
      .ins_ba         (s_ins_ba),
      .ins_row        (s_ins_row),
      .ins_col        (s_ins_col),
      .ins_urgent     (s_ins_urgent),
      .ins_hit        (ins_hit),
      .ins_has_src    (wq_match_any),
      .ins_src        (wq_match_index),
      .line_match     (rd_line_match),
      .act_set        (act_fire),
      .act_set_bank   (act_bank_reg),
      .act_set_row    (act_row_reg),
      .bank_clear     (bank_clear),
      .bank_open      (bank_open),
      .cas_bank_ok    (cas_rd_bank_ok),
      .act_bank_ok    (rq_act_bank_ok),
      .pre_bank_ok    (pre_entry_ok),
      .bank_reserved  (reserved_reg),
      .cas_enable     (read_enable),
      .queue_preferred(~write_mode_reg),
      .age_tick       (age_tick),
      .age_enable     (age_enable_reg),
      .cas_shown      (cas_valid_reg & ~cas_queue_reg),
      .cas_shown_index(cas_index_reg),
      .fwd_shown      (fwd_valid_reg),
      .fwd_shown_index(fwd_rd_reg),
      .cas_issue      (cas_fire & ~cas_queue_reg),
      .cas_issue_index(cas_index_reg),
      .fwd_issue      (fwd_fire),
      .fwd_issue_index(fwd_rd_reg),
      .done_valid     (rd_done_valid),
      .done_index     (rd_done_entry),
      .wr_full        (wr_full),
      .wr_freeing     (wr_freeing),
      .now            (err_now),
      .issue_time     (issue_time),
      .rb_valid       (rb_valid),
      .rb_all         (rb_rd_all),
      .rb_since       (rb_rd_since),
      .rb_count       (rq_rb_count),
      .rb_count_index (rb_fail_index),
      .retry_limit    (cfg_retry),
      .fail_clear     (rd_fail_take),
      .fail_clear_index(rq_fail_index),
      .fail_any       (rq_fail_any),
      .fail_index     (rq_fail_index),
      .failed         (rd_failed),
      .cas_found      (rq_cas_found),
      .cas_level      (rq_cas_level),
      .cas_index      (rq_cas_index),
      .cas_rank       (rq_cas_rank),
      .cas_bg         (rq_cas_bg),
      .cas_ba         (rq_cas_ba),
      .cas_col        (rq_cas_col),
      .cas_bank       (rq_cas_bank),
      .act_found      (rq_act_found),
      .act_rank       (rq_act_rank),
      .act_bg         (rq_act_bg),
      .act_ba         (rq_act_ba),
      .act_row        (rq_act_row),
      .act_bank       (rq_act_bank),
      .pre_found      (rq_pre_found),
      .pre_level      (rq_pre_level),
      .pre_bank       (rq_pre_bank),
      .fwd_found      (rq_fwd_found),
      .fwd_index      (rq_fwd_index),
      .fwd_src        (rq_fwd_src),
      .bank_hit       (rq_bank_hit),
      .bank_hit2      (rq_bank_hit2),
      .bank_miss      (rq_bank_miss),
      .bank_late_miss (rq_bank_late_miss),
      .bank_late_hit  (rq_bank_late_hit),
      .ready_any      (rq_ready_any),
      .dram_any       (rq_dram_any),
      .late_any       (rq_late_any),
      .live_any       (rq_live_any),
      .rank_pending   (rq_rank_pending),
      .undelivered    (rd_undelivered),
      .free_ge1       (rd_free_ge1),
      .free_ge2       (rd_free_ge2),
      .free_index     (rd_free_idx)
  );

  scd_sched_wrq #(
      .RANKS          (RANKS),
      .BANKS_PER_GROUP(BANKS_PER_GROUP),
      .ENTRIES        (WR_ENTRIES),
      .RD_ENTRIES     (RD_ENTRIES),
      .BANKS          (BANKS),
      .BANK_W         (BANK_W),
      .COUNT_W        (WR_COUNT_W),
      .MERGE_W        (MERGE_W),
      .RETRY_W        (RETRY_W)
  ) u_wrq (
      .clk              (clk),
      .rst_n            (rst_n),
      .ins_valid        (wr_alloc),
      .ins_check        (s_ins_valid),
      .ins_index        (wr_free_idx),
      .ins_rank         (s_ins_rank),
      .ins_bg           (s_ins_bg),
      .ins_ba           (s_ins_ba),
      .ins_row          (s_ins_row),
      .ins_col          (s_ins_col),
      .ins_urgent       (s_ins_urgent),
      .ins_full         (s_ins_full & ~s_ins_scrub),
      .ins_dm           (~s_ins_full & ~s_ins_scrub & ~cfg_feat[`SCD_FEAT_ECC]),
      .ins_hit          (ins_hit),
      .match_any        (wq_match_any),
      .match_index      (wq_match_index),
      .match_dm         (wq_match_dm),
      .rd_match         (rd_line_match),
      .rd_undelivered   (rd_undelivered),
      .rd_alloc         (rd_alloc),
      .rd_alloc_index   (rd_free_idx),
      .pin_add          (rd_alloc & wq_match_any & ~wq_match_dm),
      .pin_add_index    (wq_match_index),
      .pin_release      (fwd_fire),
      .pin_release_index(fwd_wr_reg),
      .act_set          (act_fire),
      .act_set_bank     (act_bank_reg),
      .act_set_row      (act_row_reg),
      .bank_clear       (bank_clear),
      .bank_open        (bank_open),
      .cas_rd_bank_ok   (cas_rd_bank_ok),
      .cas_wr_bank_ok   (cas_wr_bank_ok),
      .act_bank_ok      (wq_act_bank_ok),
      .pre_bank_ok      (pre_entry_ok),
      .bank_reserved    (reserved_reg),
      .write_mode       (write_mode_reg),
      .write_enable     (write_enable),
      .rmw_enable       (rmw_enable),
      .queue_preferred  (write_mode_reg),
      .age_tick         (age_tick),
      .age_enable       (age_enable_reg),
      .cas_shown        (cas_valid_reg & cas_queue_reg),
      .cas_shown_index  (cas_index_reg),
      .cas_issue        (cas_fire & cas_queue_reg),
      .cas_issue_index  (cas_index_reg),
      .merge_valid      (rmw_done_valid),
      .merge_index      (rmw_done_entry),
      .merge_keep       (rmw_done_keep),
      .now              (err_now),
      .issue_time       (issue_time),
      .retain           (cfg_retain),
      .crc_window       (cfg_crc_window),
      .freeze           (err_freeze),
      .rb_rd_valid      (rb_valid),
      .rb_rd_all        (rb_rd_all),
      .rb_rd_since      (rb_rd_since),
      .rb_count         (wq_rb_count),
      .rb_count_index   (rb_fail_index),
      .retry_limit      (cfg_retry),
      .rb_wr_valid      (rb_write),
      .rb_wr_since      (rb_wr_since),
      .fail_clear       (wr_fail_take),
      .fail_clear_index (wq_fail_index),
      .fail_any         (wq_fail_any),
      .fail_index       (wq_fail_index),
      .failed           (wr_failed),
      .merging          (wr_merging),
      .merge_back       (wq_merge_back),
      .cas_found        (wq_cas_found),
      .cas_level        (wq_cas_level),
      .cas_index        (wq_cas_index),
      .cas_write        (wq_cas_write),
      .cas_rank         (wq_cas_rank),
      .cas_bg           (wq_cas_bg),
      .cas_ba           (wq_cas_ba),
      .cas_col          (wq_cas_col),
      .cas_bank         (wq_cas_bank),
      .act_found        (wq_act_found),
      .act_rank         (wq_act_rank),
      .act_bg           (wq_act_bg),
      .act_ba           (wq_act_ba),
      .act_row          (wq_act_row),
      .act_bank         (wq_act_bank),
      .pre_found        (wq_pre_found),
      .pre_level        (wq_pre_level),
      .pre_bank         (wq_pre_bank),
      .bank_hit         (wq_bank_hit),
      .bank_hit2        (wq_bank_hit2),
      .bank_miss        (wq_bank_miss),
      .bank_late_miss   (wq_bank_late_miss),
      .bank_late_hit    (wq_bank_late_hit),
      .complete         (wr_full),
      .freeing          (wr_freeing),
      .write_ready_any  (wq_write_ready_any),
      .write_any        (wq_write_any),
      .write_late_any   (wq_write_late_any),
      .rmw_any          (wq_rmw_any),
      .rmw_late_any     (wq_rmw_late_any),
      .live_any         (wq_live_any),
      .rank_pending     (wq_rank_pending),
      .pending_count    (wq_pending_count),
      .free_ge1         (wq_free_ge1),
      .free_ge2         (wq_free_ge2),
      .free_index       (wr_free_idx)
  );

  // ==========================================================================
  // Bank summaries over both queues
  // ==========================================================================
  wire [BANKS-1:0] hit_any = rq_bank_hit | wq_bank_hit;
  wire [BANKS-1:0] hit_two = rq_bank_hit2 | wq_bank_hit2 | (rq_bank_hit & wq_bank_hit);
  wire [BANKS-1:0] miss_any = rq_bank_miss | wq_bank_miss;
  wire [BANKS-1:0] late_miss_any = (rq_bank_late_miss & {BANKS{~write_mode_reg}}) |
      wq_bank_late_miss;
  wire [BANKS-1:0] late_hit_any = rq_bank_late_hit | wq_bank_late_hit;

  // Auto-precharge when the picked hit is the last one and a miss waits.
  assign ap_bank = ~hit_two & miss_any;

  // A late miss of the bus direction reserves its bank, and younger hits
  // stop.
  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_reg <= {BANKS{1'b0}};
      rq_miss_reg  <= {BANKS{1'b0}};
      wq_miss_reg  <= {BANKS{1'b0}};
    end else begin
      reserved_reg <= late_miss_any;
      rq_miss_reg  <= rq_bank_miss;
      wq_miss_reg  <= wq_bank_miss;
    end
  end

  // ==========================================================================
  // Per-bank row events, permissions, reservations and page timeout
  // ==========================================================================
  scd_sched_bank_ok #(
      .RANKS          (RANKS),
      .BANKS_PER_GROUP(BANKS_PER_GROUP),
      .BANKS          (BANKS),
      .BANK_W         (BANK_W),
      .PAGE_W         (PAGE_W)
  ) u_bank_ok (
      .clk            (clk),
      .rst_n          (rst_n),
      .page_timeout   (cfg_page_timeout),
      .slot_valid     (slot_valid),
      .slot_cmd       (slot_cmd),
      .slot_rank      (slot_rank),
      .slot_bg        (slot_bg),
      .slot_ba        (slot_ba),
      .rank_hold      (rank_hold),
      .bank_open      (bank_open),
      .bank_rd_ok     (bank_rd_ok),
      .bank_wr_ok     (bank_wr_ok),
      .bank_act_ok    (bank_act_ok),
      .bank_pre_ok    (bank_pre_ok),
      .hit_any        (hit_any),
      .reserved       (reserved_reg),
      .cas_valid      (cas_valid_reg),
      .cas_bank       (cas_bank_reg),
      .cas_ap_bank    (cas_ap_bank_reg),
      .cas_fire       (cas_fire),
      .act_valid      (act_valid_reg),
      .act_bank       (act_bank_reg),
      .act_fire       (act_fire),
      .pre_valid      (pre_shown),
      .pre_bank       (pre_shown_bank),
      .pre_fire       (pre_fire),
      .bank_clear     (bank_clear),
      .cas_rd_bank_ok (cas_rd_bank_ok),
      .cas_wr_bank_ok (cas_wr_bank_ok),
      .act_bank_ok    (act_bank_ok),
      .pre_bank_base  (pre_bank_base),
      .reserve_expired(reserve_expired),
      .page_expired   (page_expired)
  );

  // ==========================================================================
  // Bus direction
  // ==========================================================================
  wire       tail_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // shown in the unit testbench trace
  wire       drain_reg;
  wire [4:0] stall_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  scd_sched_bus #(
      .COUNT_W(WR_COUNT_W),
      .STALL_W(5)
  ) u_bus (
      .clk               (clk),
      .rst_n             (rst_n),
      .wr_high           (cfg_wr_high),
      .wr_low            (cfg_wr_low),
      .write_count       (wq_pending_count),
      .rq_ready_any      (rq_ready_any),
      .rq_dram_any       (rq_dram_any),
      .rq_late_any       (rq_late_any),
      .wq_write_ready_any(wq_write_ready_any),
      .wq_write_any      (wq_write_any),
      .wq_write_late_any (wq_write_late_any),
      .wq_rmw_any        (wq_rmw_any),
      .wq_rmw_late_any   (wq_rmw_late_any),
      .wq_act_found      (wq_act_found),
      .cas_fire          (cas_fire),
      .write_mode_reg    (write_mode_reg),
      .write_any_reg     (write_any_reg),
      .drain_reg         (drain_reg),
      .tail_reg          (tail_reg),
      .stall_reg         (stall_reg)
  );

  // ==========================================================================
  // Merge credits and merge hold
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  wire [MERGE_W-1:0] merge_count_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  scd_sched_merge #(
      .MERGE_W(MERGE_W)
  ) u_merge (
      .clk            (clk),
      .rst_n          (rst_n),
      .cas_valid      (cas_valid_reg),
      .cas_queue      (cas_queue_reg),
      .cas_write      (cas_write_reg),
      .cas_fire       (cas_fire),
      .rmw_done_valid (rmw_done_valid),
      .merge_back     (wq_merge_back),
      .merge_room     (merge_room),
      .merge_hold_reg (merge_hold_reg),
      .merge_count_reg(merge_count_reg)
  );

  // A write insert already granted in this clock keeps wr_free_ge1, which
  // stops the arbiter's next grant as well.
  assign wr_free_ge1 = wq_free_ge1 & (~merge_hold_reg | (s_ins_valid & s_ins_write));
  assign wr_free_ge2 = wq_free_ge2 & ~merge_hold_reg;

  // ==========================================================================
  // Column and activate picks across queues
  // ==========================================================================
  wire bypass = rd_alloc & ~wq_match_any & ins_hit & cas_rd_bank_ok[ins_bank] &
      ~reserved_reg[ins_bank] & read_enable & ~rq_cas_found & ~wq_cas_found;

  scd_sched_cand #(
      .BANKS (BANKS),
      .BANK_W(BANK_W)
  ) u_cand (
      .clk            (clk),
      .rst_n          (rst_n),
      .pick_drop      (pick_drop),
      .write_mode     (write_mode_reg),
      .tail           (tail_reg),
      .ap_bank        (ap_bank),
      .hit_any        (hit_any),
      .miss_any       (miss_any),
      .rq_cas_found   (rq_cas_found),
      .rq_cas_level   (rq_cas_level),
      .rq_cas_index   (rq_cas_index),
      .rq_cas_rank    (rq_cas_rank),
      .rq_cas_bg      (rq_cas_bg),
      .rq_cas_ba      (rq_cas_ba),
      .rq_cas_col     (rq_cas_col),
      .rq_cas_bank    (rq_cas_bank),
      .rq_act_found   (rq_act_found),
      .rq_act_rank    (rq_act_rank),
      .rq_act_bg      (rq_act_bg),
      .rq_act_ba      (rq_act_ba),
      .rq_act_row     (rq_act_row),
      .rq_act_bank    (rq_act_bank),
      .wq_cas_found   (wq_cas_found),
      .wq_cas_level   (wq_cas_level),
      .wq_cas_index   (wq_cas_index),
      .wq_cas_write   (wq_cas_write),
      .wq_cas_rank    (wq_cas_rank),
      .wq_cas_bg      (wq_cas_bg),
      .wq_cas_ba      (wq_cas_ba),
      .wq_cas_col     (wq_cas_col),
      .wq_cas_bank    (wq_cas_bank),
      .wq_act_found   (wq_act_found),
      .wq_act_rank    (wq_act_rank),
      .wq_act_bg      (wq_act_bg),
      .wq_act_ba      (wq_act_ba),
      .wq_act_row     (wq_act_row),
      .wq_act_bank    (wq_act_bank),
      .bypass         (bypass),
      .ins_index      (rd_free_idx),
      .ins_rank       (s_ins_rank),
      .ins_bg         (s_ins_bg),
      .ins_ba         (s_ins_ba),
      .ins_col        (s_ins_col),
      .ins_bank       (ins_bank),
      .cas_valid_reg  (cas_valid_reg),
      .cas_write_reg  (cas_write_reg),
      .cas_queue_reg  (cas_queue_reg),
      .cas_index_reg  (cas_index_reg),
      .cas_rank_reg   (cas_rank_reg),
      .cas_bg_reg     (cas_bg_reg),
      .cas_ba_reg     (cas_ba_reg),
      .cas_col_reg    (cas_col_reg),
      .cas_bank_reg   (cas_bank_reg),
      .cas_ap_bank_reg(cas_ap_bank_reg),
      .act_valid_reg  (act_valid_reg),
      .act_rank_reg   (act_rank_reg),
      .act_bg_reg     (act_bg_reg),
      .act_ba_reg     (act_ba_reg),
      .act_row_reg    (act_row_reg),
      .act_bank_reg   (act_bank_reg)
  );


  // ==========================================================================
  // Precharge pick: conflicts first, then idle pages
  // ==========================================================================
  scd_sched_pre_pick #(
      .BANKS (BANKS),
      .BANK_W(BANK_W)
  ) u_pre (
      .clk            (clk),
      .rst_n          (rst_n),
      .bank_base      (pre_bank_base),
      .hit_any        (hit_any),
      .late_hit_any   (late_hit_any),
      .miss_any       (miss_any),
      .reserved       (reserved_reg),
      .reserve_expired(reserve_expired),
      .page_expired   (page_expired),
      .entry_ok       (pre_entry_ok),
      .rq_found       (rq_pre_found),
      .rq_level       (rq_pre_level),
      .rq_bank        (rq_pre_bank),
      .wq_found       (wq_pre_found),
      .wq_level       (wq_pre_level),
      .wq_bank        (wq_pre_bank),
      .write_mode     (write_mode_reg),
      .pick_drop      (pick_drop),
      .cas_valid      (cas_valid_reg),
      .cas_bank       (cas_bank_reg),
      .pre_valid      (pre_shown),
      .pre_bank       (pre_shown_bank)
  );

  // ==========================================================================
  // Forward request and forward wait
  // ==========================================================================
  scd_sched_fwd u_fwd (
      .clk          (clk),
      .rst_n        (rst_n),
      .fwd_wait     (cfg_fwd_wait),
      .rq_fwd_found (rq_fwd_found),
      .rq_fwd_index (rq_fwd_index),
      .rq_fwd_src   (rq_fwd_src),
      .fwd_ready    (fwd_ready),
      .fwd_valid_reg(fwd_valid_reg),
      .fwd_rd_reg   (fwd_rd_reg),
      .fwd_wr_reg   (fwd_wr_reg),
      .fwd_hold_reg (fwd_hold_reg)
  );


  // ==========================================================================
  // Failed reads, read queue first
  // ==========================================================================
  reg                  fail_valid_reg;
  reg [`SCD_TAG_W-1:0] fail_tag_reg;

  assign rd_fail_take = rq_fail_any;
  assign wr_fail_take = wq_fail_any & ~rq_fail_any;

  always @(posedge clk) begin
    if (!rst_n) begin
      fail_valid_reg <= 1'b0;
      fail_tag_reg   <= {`SCD_TAG_W{1'b0}};
    end else begin
      fail_valid_reg <= rq_fail_any | wq_fail_any;
      fail_tag_reg   <= rq_fail_any ? {1'b0, rq_fail_index} : {1'b1, wq_fail_index};
    end
  end

  assign rd_fail_valid = fail_valid_reg;
  assign rd_fail_tag   = fail_tag_reg;

  // ==========================================================================
  // Queue state
  // ==========================================================================
  // An insert counts in the clock it arrives, so neither output shows an
  // empty queue for a request that is already in.
  reg [RANKS-1:0] rank_pending_reg;
  reg             queues_empty_reg;

  genvar gr;
  generate
    for (gr = 0; gr < RANKS; gr = gr + 1) begin : g_rank
      localparam RANK_ID = gr;
      wire ins_rank_match = s_ins_valid & (s_ins_rank == (RANK_ID == 1));
      always @(posedge clk) begin
        if (!rst_n) rank_pending_reg[gr] <= 1'b0;
        else rank_pending_reg[gr] <= rq_rank_pending[gr] | wq_rank_pending[gr] | ins_rank_match;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) queues_empty_reg <= 1'b1;
    else queues_empty_reg <= ~rq_live_any & ~wq_live_any & ~s_ins_valid;
  end

  assign rank_pending = rank_pending_reg;
  assign queues_empty = queues_empty_reg;

endmodule
