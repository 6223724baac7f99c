// ============================================================================
// scd_sched.v : request scheduler, queues and candidate outputs
// ============================================================================
`include "scd_defs.vh"

module scd_sched #(
    parameter RANKS           = 2,
    parameter BANKS_PER_GROUP = 4,
    parameter RD_ENTRIES      = 64,
    parameter WR_ENTRIES      = 48,
    parameter RD_HELD_W       = $clog2(RD_ENTRIES + 1)
) (
    input wire clk,
    input wire rst_n,

    input wire [`SCD_CFG_SCH_W-1:0] cfg_sched,
    input wire [`SCD_PORTS*`SCD_ARB_WEIGHT_W-1:0] cfg_weight,
    /* verilator lint_off UNUSEDSIGNAL */  // only the ECC enable is used
    input wire [`SCD_FEAT_W-1:0] cfg_feat,
    /* verilator lint_on UNUSEDSIGNAL */

    // insert
    input  wire                            s_ins_valid,
    input  wire                            s_ins_write,
    input  wire                            s_ins_rank,
    input  wire [           `SCD_BG_W-1:0] s_ins_bg,
    input  wire [           `SCD_BA_W-1:0] s_ins_ba,
    input  wire [          `SCD_ROW_W-1:0] s_ins_row,
    input  wire [          `SCD_COL_W-1:0] s_ins_col,
    input  wire [     `SCD_REQ_PORT_W-1:0] s_ins_port,
    input  wire                            s_ins_urgent,
    input  wire                            s_ins_full,
    input  wire                            s_ins_scrub,
    output wire                            rd_free_ge1,
    output wire                            rd_free_ge2,
    output wire [          `SCD_IDX_W-1:0] rd_free_idx,
    output wire                            wr_free_ge1,
    output wire                            wr_free_ge2,
    output wire [          `SCD_IDX_W-1:0] wr_free_idx,
    output wire [`SCD_PORTS*RD_HELD_W-1:0] rd_held,

    // rank holds and bank state
    input wire [                                            RANKS-1:0] rank_hold,
    input wire [           RANKS*`SCD_BANK_GROUPS*BANKS_PER_GROUP-1:0] bank_open,
    input wire [RANKS*`SCD_BANK_GROUPS*BANKS_PER_GROUP*`SCD_ROW_W-1:0] bank_row,
    input wire [           RANKS*`SCD_BANK_GROUPS*BANKS_PER_GROUP-1:0] bank_rd_ok,
    input wire [           RANKS*`SCD_BANK_GROUPS*BANKS_PER_GROUP-1:0] bank_wr_ok,
    input wire [           RANKS*`SCD_BANK_GROUPS*BANKS_PER_GROUP-1:0] bank_act_ok,
    input wire [           RANKS*`SCD_BANK_GROUPS*BANKS_PER_GROUP-1:0] bank_pre_ok,
    input wire [                                            RANKS-1:0] rank_rd_none,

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
    /* verilator lint_off UNUSEDSIGNAL */  // upper bits reserved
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
    input  wire                      err_flush,
    output wire                      rd_fail_valid,
    output wire [    `SCD_TAG_W-1:0] rd_fail_tag
);


  // ==========================================================================
  // Sizes and fields
  // ==========================================================================
  localparam BANKS = RANKS * `SCD_BANK_GROUPS * BANKS_PER_GROUP;
  localparam BANK_W = $clog2(BANKS);
  localparam WR_COUNT_W = $clog2(WR_ENTRIES + 1);
  localparam PAGE_W = 16;
  localparam RETRY_W = 4;
  localparam MERGE_W = 3;

  wire [           7:0] cfg_wr_high = cfg_sched[`SCD_SCH_WR_HI];
  wire [           7:0] cfg_wr_low = cfg_sched[`SCD_SCH_WR_LO];
  wire [          15:0] cfg_age_cap = cfg_sched[`SCD_SCH_AGE_CAP];
  wire [    PAGE_W-1:0] cfg_page_timeout = cfg_sched[`SCD_SCH_PAGE_TO];
  wire [           7:0] cfg_fwd_wait = cfg_sched[`SCD_SCH_FWD_WAIT];
  wire [           7:0] cfg_retain = cfg_sched[`SCD_SCH_RETAIN];
  wire [           7:0] cfg_par_window = cfg_err[`SCD_ERR_PAR_WIN];
  wire [           7:0] cfg_crc_window = cfg_err[`SCD_ERR_CRC_WIN];
  wire [   RETRY_W-1:0] cfg_retry = cfg_err[`SCD_ERR_RD_RETRY];
  reg  [           7:0] replay_window_reg;

  // ==========================================================================
  // Queue results
  // ==========================================================================
  // insert
  wire [    BANK_W-1:0] ins_bank;
  wire                  bypass;

  // read queue picks
  wire                  rq_cas_found;
  wire [           1:0] rq_cas_level;
  wire [`SCD_IDX_W-1:0] rq_cas_index;
  wire                  rq_cas_rank;
  wire [ `SCD_BG_W-1:0] rq_cas_bg;
  wire [ `SCD_BA_W-1:0] rq_cas_ba;
  wire [`SCD_COL_W-1:0] rq_cas_col;
  wire [    BANK_W-1:0] rq_cas_bank;
  wire                  rq_act_found;
  wire                  rq_act_late;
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

  // write queue picks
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
  wire                  wq_act_late;
  wire                  wq_act_rank;
  wire [ `SCD_BG_W-1:0] wq_act_bg;
  wire [ `SCD_BA_W-1:0] wq_act_ba;
  wire [`SCD_ROW_W-1:0] wq_act_row;
  wire [    BANK_W-1:0] wq_act_bank;
  wire                  wq_pre_found;
  wire [           1:0] wq_pre_level;
  wire [    BANK_W-1:0] wq_pre_bank;

  // bank summaries over both queues
  wire [     BANKS-1:0] hit_any;
  wire [     BANKS-1:0] miss_any;
  wire [     BANKS-1:0] late_hit_any;
  wire [     BANKS-1:0] ap_bank;
  wire [     BANKS-1:0] reserved_reg;
  wire [     BANKS-1:0] early_hit_reg;

  // queue status
  wire                  rq_ready_any;
  wire                  rq_dram_any;
  wire                  rq_late_any;
  wire                  wq_write_ready_any;
  wire                  wq_write_any;
  wire                  wq_write_late_any;
  wire                  wq_rmw_any;
  wire                  wq_rmw_late_any;
  wire [WR_COUNT_W-1:0] wq_pending_count;
  wire [   MERGE_W-1:0] wq_merge_back;

  // ==========================================================================
  // Issue results
  // ==========================================================================
  // bank permissions for the queues
  wire [     BANKS-1:0] bank_clear;
  wire [     BANKS-1:0] cas_rd_bank_ok;
  wire [     BANKS-1:0] cas_wr_bank_ok;
  wire [     BANKS-1:0] act_bank_ok;
  wire [     BANKS-1:0] pre_entry_ok;
  wire [     BANKS-1:0] reserve_spent;
  wire [     BANKS-1:0] last_read_reg;

  // bus direction and enables for the queues
  wire                  write_mode_reg;
  wire                  merge_hold_reg;
  wire                  read_enable;
  wire                  write_enable;
  wire                  rmw_enable;

  // shown and issued commands
  wire                  cas_valid_reg;
  wire                  cas_queue_reg;
  wire [`SCD_IDX_W-1:0] cas_index_reg;
  wire                  cas_fire;
  wire                  act_fire;
  wire [    BANK_W-1:0] act_bank_reg;
  wire [`SCD_ROW_W-1:0] act_row_reg;
  wire                  fwd_fire;

  // A read on show to a rank with no legal read phase in this clock is
  // refused by the bank unit, so its entry and its bank group may be picked
  // again at once.
  wire                  cas_refused = ~m_cas_write & rank_rd_none[m_cas_rank];

  // entry state read by the bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RD_ENTRIES-1:0] rd_failed;
  wire [WR_ENTRIES-1:0] wr_failed;
  wire [WR_ENTRIES-1:0] wr_merging;
  wire [WR_ENTRIES-1:0] wr_freeing;
  wire [   MERGE_W-1:0] merge_count_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Write retention window
  // ==========================================================================
  // A parity replay writes again every write of the parity window, so a
  // written entry is kept for the larger of the two windows.
  always @(posedge clk) begin
    if (!rst_n) replay_window_reg <= 8'd0;
    else replay_window_reg <= (cfg_par_window > cfg_crc_window) ? cfg_par_window : cfg_crc_window;
  end

  // ==========================================================================
  // Queues, summaries, failed reads and queue state
  // ==========================================================================
  scd_sched_queues #(
      .RANKS          (RANKS),
      .BANKS_PER_GROUP(BANKS_PER_GROUP),
      .RD_ENTRIES     (RD_ENTRIES),
      .WR_ENTRIES     (WR_ENTRIES),
      .BANKS          (BANKS),
      .BANK_W         (BANK_W),
      .COUNT_W        (WR_COUNT_W),
      .MERGE_W        (MERGE_W),
      .RETRY_W        (RETRY_W),
      .RD_HELD_W      (RD_HELD_W)
  ) u_queues (
      .clk               (clk),
      .rst_n             (rst_n),
      .age_cap           (cfg_age_cap),
      .weight            (cfg_weight),
      .retain            (cfg_retain),
      .replay_window     (replay_window_reg),
      .retry_limit       (cfg_retry),
      .ecc_enable        (cfg_feat[`SCD_FEAT_ECC]),
      .s_ins_valid       (s_ins_valid),
      .s_ins_write       (s_ins_write),
      .s_ins_rank        (s_ins_rank),
      .s_ins_bg          (s_ins_bg),
      .s_ins_ba          (s_ins_ba),
      .s_ins_row         (s_ins_row),
      .s_ins_col         (s_ins_col),
      .s_ins_urgent      (s_ins_urgent),
      .s_ins_port        (s_ins_port),
      .s_ins_full        (s_ins_full),
      .s_ins_scrub       (s_ins_scrub),
      .rd_free_ge1       (rd_free_ge1),
      .rd_free_ge2       (rd_free_ge2),
      .rd_free_idx       (rd_free_idx),
      .wr_free_ge1       (wr_free_ge1),
      .wr_free_ge2       (wr_free_ge2),
      .wr_free_idx       (wr_free_idx),
      .ins_bank          (ins_bank),
      .bypass            (bypass),
      .rd_held           (rd_held),
      .bank_open         (bank_open),
      .bank_row          (bank_row),
      .bank_clear        (bank_clear),
      .cas_rd_bank_ok    (cas_rd_bank_ok),
      .cas_wr_bank_ok    (cas_wr_bank_ok),
      .act_bank_ok       (act_bank_ok),
      .pre_entry_ok      (pre_entry_ok),
      .reserve_spent     (reserve_spent),
      .last_read_reg     (last_read_reg),
      .write_mode        (write_mode_reg),
      .merge_hold        (merge_hold_reg),
      .read_enable       (read_enable),
      .write_enable      (write_enable),
      .rmw_enable        (rmw_enable),
      .cas_valid         (cas_valid_reg),
      .cas_queue         (cas_queue_reg),
      .cas_index         (cas_index_reg),
      .cas_refused       (cas_refused),
      .cas_fire          (cas_fire),
      .act_fire          (act_fire),
      .act_bank          (act_bank_reg),
      .act_row           (act_row_reg),
      .fwd_valid         (fwd_valid),
      .fwd_rd            (fwd_rd_entry),
      .fwd_wr            (fwd_wr_entry),
      .fwd_fire          (fwd_fire),
      .rd_done_valid     (rd_done_valid),
      .rd_done_entry     (rd_done_entry),
      .rmw_done_valid    (rmw_done_valid),
      .rmw_done_entry    (rmw_done_entry),
      .rmw_done_keep     (rmw_done_keep),
      .err_now           (err_now),
      .err_freeze        (err_freeze),
      .rb_valid          (rb_valid),
      .rb_rd_all         (rb_rd_all),
      .rb_rd_since       (rb_rd_since),
      .rb_rd_count       (rb_rd_count),
      .rb_fail_valid     (rb_fail_valid),
      .rb_fail_tag       (rb_fail_tag),
      .rb_wr_en          (rb_wr_en),
      .rb_wr_since       (rb_wr_since),
      .err_flush         (err_flush),
      .rd_fail_valid     (rd_fail_valid),
      .rd_fail_tag       (rd_fail_tag),
      .rq_cas_found      (rq_cas_found),
      .rq_cas_level      (rq_cas_level),
      .rq_cas_index      (rq_cas_index),
      .rq_cas_rank       (rq_cas_rank),
      .rq_cas_bg         (rq_cas_bg),
      .rq_cas_ba         (rq_cas_ba),
      .rq_cas_col        (rq_cas_col),
      .rq_cas_bank       (rq_cas_bank),
      .rq_act_found      (rq_act_found),
      .rq_act_late       (rq_act_late),
      .rq_act_rank       (rq_act_rank),
      .rq_act_bg         (rq_act_bg),
      .rq_act_ba         (rq_act_ba),
      .rq_act_row        (rq_act_row),
      .rq_act_bank       (rq_act_bank),
      .rq_pre_found      (rq_pre_found),
      .rq_pre_level      (rq_pre_level),
      .rq_pre_bank       (rq_pre_bank),
      .rq_fwd_found      (rq_fwd_found),
      .rq_fwd_index      (rq_fwd_index),
      .rq_fwd_src        (rq_fwd_src),
      .wq_cas_found      (wq_cas_found),
      .wq_cas_level      (wq_cas_level),
      .wq_cas_index      (wq_cas_index),
      .wq_cas_write      (wq_cas_write),
      .wq_cas_rank       (wq_cas_rank),
      .wq_cas_bg         (wq_cas_bg),
      .wq_cas_ba         (wq_cas_ba),
      .wq_cas_col        (wq_cas_col),
      .wq_cas_bank       (wq_cas_bank),
      .wq_act_found      (wq_act_found),
      .wq_act_late       (wq_act_late),
      .wq_act_rank       (wq_act_rank),
      .wq_act_bg         (wq_act_bg),
      .wq_act_ba         (wq_act_ba),
      .wq_act_row        (wq_act_row),
      .wq_act_bank       (wq_act_bank),
      .wq_pre_found      (wq_pre_found),
      .wq_pre_level      (wq_pre_level),
      .wq_pre_bank       (wq_pre_bank),
      .hit_any           (hit_any),
      .miss_any          (miss_any),
      .late_hit_any      (late_hit_any),
      .ap_bank           (ap_bank),
      .reserved_reg      (reserved_reg),
      .early_hit_reg     (early_hit_reg),
      .rq_ready_any      (rq_ready_any),
      .rq_dram_any       (rq_dram_any),
      .rq_late_any       (rq_late_any),
      .wq_write_ready_any(wq_write_ready_any),
      .wq_write_any      (wq_write_any),
      .wq_write_late_any (wq_write_late_any),
      .wq_rmw_any        (wq_rmw_any),
      .wq_rmw_late_any   (wq_rmw_late_any),
      .wq_pending_count  (wq_pending_count),
      .wq_merge_back     (wq_merge_back),
      .rank_pending      (rank_pending),
      .queues_empty      (queues_empty),
      .rd_failed         (rd_failed),
      .wr_failed         (wr_failed),
      .wr_merging        (wr_merging),
      .wr_freeing        (wr_freeing)
  );

  // ==========================================================================
  // Picks, bank permissions, bus direction and candidate outputs
  // ==========================================================================
  scd_sched_issue #(
      .RANKS          (RANKS),
      .BANKS_PER_GROUP(BANKS_PER_GROUP),
      .BANKS          (BANKS),
      .BANK_W         (BANK_W),
      .COUNT_W        (WR_COUNT_W),
      .MERGE_W        (MERGE_W),
      .PAGE_W         (PAGE_W)
  ) u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .wr_high           (cfg_wr_high),
      .wr_low            (cfg_wr_low),
      .page_timeout      (cfg_page_timeout),
      .fwd_wait          (cfg_fwd_wait),
      .rank_hold         (rank_hold),
      .bank_open         (bank_open),
      .bank_rd_ok        (bank_rd_ok),
      .bank_wr_ok        (bank_wr_ok),
      .bank_act_ok       (bank_act_ok),
      .bank_pre_ok       (bank_pre_ok),
      .cas_refused       (cas_refused),
      .slot_valid        (slot_valid),
      .slot_cmd          (slot_cmd),
      .slot_rank         (slot_rank),
      .slot_bg           (slot_bg),
      .slot_ba           (slot_ba),
      .bypass            (bypass),
      .ins_index         (rd_free_idx),
      .ins_rank          (s_ins_rank),
      .ins_bg            (s_ins_bg),
      .ins_ba            (s_ins_ba),
      .ins_col           (s_ins_col),
      .ins_bank          (ins_bank),
      .m_cas_valid       (m_cas_valid),
      .m_cas_write       (m_cas_write),
      .m_cas_tag         (m_cas_tag),
      .m_cas_rank        (m_cas_rank),
      .m_cas_bg          (m_cas_bg),
      .m_cas_ba          (m_cas_ba),
      .m_cas_col         (m_cas_col),
      .m_cas_ap          (m_cas_ap),
      .cas_accept        (cas_accept),
      .m_act_valid       (m_act_valid),
      .m_act_rank        (m_act_rank),
      .m_act_bg          (m_act_bg),
      .m_act_ba          (m_act_ba),
      .m_act_row         (m_act_row),
      .act_accept        (act_accept),
      .m_pre_valid       (m_pre_valid),
      .m_pre_rank        (m_pre_rank),
      .m_pre_bg          (m_pre_bg),
      .m_pre_ba          (m_pre_ba),
      .pre_accept        (pre_accept),
      .fwd_valid         (fwd_valid),
      .fwd_rd_entry      (fwd_rd_entry),
      .fwd_wr_entry      (fwd_wr_entry),
      .fwd_ready         (fwd_ready),
      .rmw_done_valid    (rmw_done_valid),
      .err_freeze        (err_freeze),
      .err_rd_hold       (err_rd_hold),
      .rb_valid          (rb_valid),
      .rq_cas_found      (rq_cas_found),
      .rq_cas_level      (rq_cas_level),
      .rq_cas_index      (rq_cas_index),
      .rq_cas_rank       (rq_cas_rank),
      .rq_cas_bg         (rq_cas_bg),
      .rq_cas_ba         (rq_cas_ba),
      .rq_cas_col        (rq_cas_col),
      .rq_cas_bank       (rq_cas_bank),
      .rq_act_found      (rq_act_found),
      .rq_act_late       (rq_act_late),
      .rq_act_rank       (rq_act_rank),
      .rq_act_bg         (rq_act_bg),
      .rq_act_ba         (rq_act_ba),
      .rq_act_row        (rq_act_row),
      .rq_act_bank       (rq_act_bank),
      .rq_pre_found      (rq_pre_found),
      .rq_pre_level      (rq_pre_level),
      .rq_pre_bank       (rq_pre_bank),
      .rq_fwd_found      (rq_fwd_found),
      .rq_fwd_index      (rq_fwd_index),
      .rq_fwd_src        (rq_fwd_src),
      .wq_cas_found      (wq_cas_found),
      .wq_cas_level      (wq_cas_level),
      .wq_cas_index      (wq_cas_index),
      .wq_cas_write      (wq_cas_write),
      .wq_cas_rank       (wq_cas_rank),
      .wq_cas_bg         (wq_cas_bg),
      .wq_cas_ba         (wq_cas_ba),
      .wq_cas_col        (wq_cas_col),
      .wq_cas_bank       (wq_cas_bank),
      .wq_act_found      (wq_act_found),
      .wq_act_late       (wq_act_late),
      .wq_act_rank       (wq_act_rank),
      .wq_act_bg         (wq_act_bg),
      .wq_act_ba         (wq_act_ba),
      .wq_act_row        (wq_act_row),
      .wq_act_bank       (wq_act_bank),
      .wq_pre_found      (wq_pre_found),
      .wq_pre_level      (wq_pre_level),
      .wq_pre_bank       (wq_pre_bank),
      .hit_any           (hit_any),
      .miss_any          (miss_any),
      .late_hit_any      (late_hit_any),
      .ap_bank           (ap_bank),
      .reserved_reg      (reserved_reg),
      .early_hit_reg     (early_hit_reg),
      .rq_ready_any      (rq_ready_any),
      .rq_dram_any       (rq_dram_any),
      .rq_late_any       (rq_late_any),
      .wq_write_ready_any(wq_write_ready_any),
      .wq_write_any      (wq_write_any),
      .wq_write_late_any (wq_write_late_any),
      .wq_rmw_any        (wq_rmw_any),
      .wq_rmw_late_any   (wq_rmw_late_any),
      .wq_pending_count  (wq_pending_count),
      .wq_merge_back     (wq_merge_back),
      .bank_clear        (bank_clear),
      .cas_rd_bank_ok    (cas_rd_bank_ok),
      .cas_wr_bank_ok    (cas_wr_bank_ok),
      .act_bank_ok       (act_bank_ok),
      .pre_entry_ok      (pre_entry_ok),
      .reserve_spent     (reserve_spent),
      .last_read_reg     (last_read_reg),
      .write_mode_reg    (write_mode_reg),
      .merge_hold_reg    (merge_hold_reg),
      .read_enable       (read_enable),
      .write_enable      (write_enable),
      .rmw_enable        (rmw_enable),
      .cas_valid_reg     (cas_valid_reg),
      .cas_queue_reg     (cas_queue_reg),
      .cas_index_reg     (cas_index_reg),
      .cas_fire          (cas_fire),
      .act_fire          (act_fire),
      .act_bank_reg      (act_bank_reg),
      .act_row_reg       (act_row_reg),
      .fwd_fire          (fwd_fire),
      .merge_count_reg   (merge_count_reg)
  );

endmodule
