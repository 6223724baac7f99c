// ============================================================================
// scd_sched_issue.v : command picks, bank permissions and bus direction
// ============================================================================
`include "scd_defs.vh"

module scd_sched_issue #(
    parameter RANKS           = 2,
    parameter BANKS_PER_GROUP = 4,
    parameter BANKS           = RANKS * `SCD_BANK_GROUPS * BANKS_PER_GROUP,
    parameter BANK_W          = $clog2(BANKS),
    parameter COUNT_W         = 6,
    parameter MERGE_W         = 3,
    parameter PAGE_W          = 16
) (
    input wire clk,
    input wire rst_n,

    // settings
    input wire [       7:0] wr_high,
    input wire [       7:0] wr_low,
    input wire [PAGE_W-1:0] page_timeout,
    input wire [       7:0] fwd_wait,

    // rank holds and bank state
    input wire [RANKS-1:0] rank_hold,
    input wire [BANKS-1:0] bank_open,
    input wire [BANKS-1:0] bank_rd_ok,
    input wire [BANKS-1:0] bank_wr_ok,
    input wire [BANKS-1:0] bank_act_ok,
    input wire [BANKS-1:0] bank_pre_ok,
    input wire             cas_refused,

    // slot bus
    input wire [           `SCD_PHASES-1:0] slot_valid,
    input wire [`SCD_PHASES*`SCD_CMD_W-1:0] slot_cmd,
    input wire [           `SCD_PHASES-1:0] slot_rank,
    input wire [ `SCD_PHASES*`SCD_BG_W-1:0] slot_bg,
    input wire [ `SCD_PHASES*`SCD_BA_W-1:0] slot_ba,

    // insert bypass
    input wire                  bypass,
    input wire [`SCD_IDX_W-1:0] ins_index,
    input wire                  ins_rank,
    input wire [ `SCD_BG_W-1:0] ins_bg,
    input wire [ `SCD_BA_W-1:0] ins_ba,
    input wire [`SCD_COL_W-1:0] ins_col,
    input wire [    BANK_W-1:0] ins_bank,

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

    // forwarding and merge completion
    output wire                  fwd_valid,
    output wire [`SCD_IDX_W-1:0] fwd_rd_entry,
    output wire [`SCD_IDX_W-1:0] fwd_wr_entry,
    input  wire                  fwd_ready,
    input  wire                  rmw_done_valid,

    // error recovery
    input wire err_freeze,
    input wire err_rd_hold,
    input wire rb_valid,

    // read queue picks
    input wire                  rq_cas_found,
    input wire [           1:0] rq_cas_level,
    input wire [`SCD_IDX_W-1:0] rq_cas_index,
    input wire                  rq_cas_rank,
    input wire [ `SCD_BG_W-1:0] rq_cas_bg,
    input wire [ `SCD_BA_W-1:0] rq_cas_ba,
    input wire [`SCD_COL_W-1:0] rq_cas_col,
    input wire [    BANK_W-1:0] rq_cas_bank,
    input wire                  rq_act_found,
    input wire                  rq_act_late,
    input wire                  rq_act_rank,
    input wire [ `SCD_BG_W-1:0] rq_act_bg,
    input wire [ `SCD_BA_W-1:0] rq_act_ba,
    input wire [`SCD_ROW_W-1:0] rq_act_row,
    input wire [    BANK_W-1:0] rq_act_bank,
    input wire                  rq_pre_found,
    input wire [           1:0] rq_pre_level,
    input wire [    BANK_W-1:0] rq_pre_bank,
    input wire                  rq_fwd_found,
    input wire [`SCD_IDX_W-1:0] rq_fwd_index,
    input wire [`SCD_IDX_W-1:0] rq_fwd_src,

    // write queue picks
    input wire                  wq_cas_found,
    input wire [           1:0] wq_cas_level,
    input wire [`SCD_IDX_W-1:0] wq_cas_index,
    input wire                  wq_cas_write,
    input wire                  wq_cas_rank,
    input wire [ `SCD_BG_W-1:0] wq_cas_bg,
    input wire [ `SCD_BA_W-1:0] wq_cas_ba,
    input wire [`SCD_COL_W-1:0] wq_cas_col,
    input wire [    BANK_W-1:0] wq_cas_bank,
    input wire                  wq_act_found,
    input wire                  wq_act_late,
    input wire                  wq_act_rank,
    input wire [ `SCD_BG_W-1:0] wq_act_bg,
    input wire [ `SCD_BA_W-1:0] wq_act_ba,
    input wire [`SCD_ROW_W-1:0] wq_act_row,
    input wire [    BANK_W-1:0] wq_act_bank,
    input wire                  wq_pre_found,
    input wire [           1:0] wq_pre_level,
    input wire [    BANK_W-1:0] wq_pre_bank,

    // bank summaries over both queues
    input wire [BANKS-1:0] hit_any,
    input wire [BANKS-1:0] miss_any,
    input wire [BANKS-1:0] late_hit_any,
    input wire [BANKS-1:0] ap_bank,
    input wire [BANKS-1:0] reserved_reg,
    input wire [BANKS-1:0] early_hit_reg,

    // queue status
    input wire               rq_ready_any,
    input wire               rq_dram_any,
    input wire               rq_late_any,
    input wire               wq_write_ready_any,
    input wire               wq_write_any,
    input wire               wq_write_late_any,
    input wire               wq_rmw_any,
    input wire               wq_rmw_late_any,
    input wire [COUNT_W-1:0] wq_pending_count,
    input wire [MERGE_W-1:0] wq_merge_back,

    // bank permissions for the queues
    output wire [BANKS-1:0] bank_clear,
    output wire [BANKS-1:0] cas_rd_bank_ok,
    output wire [BANKS-1:0] cas_wr_bank_ok,
    output wire [BANKS-1:0] act_bank_ok,
    output wire [BANKS-1:0] pre_entry_ok,
    output wire [BANKS-1:0] reserve_spent,
    output wire [BANKS-1:0] last_read_reg,

    // bus direction and enables for the queues
    output wire write_mode_reg,
    output wire merge_hold_reg,
    output wire read_enable,
    output wire write_enable,
    output wire rmw_enable,

    // shown and issued commands
    output wire                  cas_valid_reg,
    output wire                  cas_queue_reg,
    output wire [`SCD_IDX_W-1:0] cas_index_reg,
    output wire                  cas_fire,
    output wire                  act_fire,
    output wire [    BANK_W-1:0] act_bank_reg,
    output wire [`SCD_ROW_W-1:0] act_row_reg,
    output wire                  fwd_fire,

    // merge credits read by the bound checker
    output wire [MERGE_W-1:0] merge_count_reg
);

  localparam BA_BITS = $clog2(BANKS_PER_GROUP);

  // per-bank results of u_bank_ok
  wire [     BANKS-1:0] reserve_expired;
  wire [     BANKS-1:0] page_expired;
  wire [     BANKS-1:0] pre_bank_base;

  // ==========================================================================
  // Candidate outputs
  // ==========================================================================
  wire                  cas_write_reg;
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

  assign cas_fire = m_cas_valid & cas_accept;
  assign act_fire = m_act_valid & act_accept;
  wire pre_fire = m_pre_valid & pre_accept;
  assign fwd_fire = fwd_valid_reg & fwd_ready;

  // ==========================================================================
  // Queue enables
  // ==========================================================================
  wire write_any_reg;
  wire fwd_hold_reg;
  wire merge_room;

  wire shown_read = cas_valid_reg & ~cas_write_reg;
  wire shown_write = cas_valid_reg & cas_write_reg;

  assign read_enable = ~write_mode_reg & ~shown_write & ~err_rd_hold;
  assign write_enable = write_mode_reg & ~shown_read & ~fwd_hold_reg & ~merge_hold_reg;
  assign rmw_enable = ~shown_write & (~write_mode_reg | ~write_any_reg) & merge_room & ~err_rd_hold;

  // Picks made in the rollback clock do not see the entries returned to
  // pending, so they are dropped to keep the age order.
  wire pick_drop = rb_valid;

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
      .page_timeout   (page_timeout),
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
      .early_hit      (early_hit_reg),
      .cas_refused    (cas_refused),
      .cas_valid      (cas_valid_reg),
      .cas_queue      (cas_queue_reg),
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
      .reserve_spent  (reserve_spent),
      .last_read_reg  (last_read_reg),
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
      .COUNT_W(COUNT_W),
      .STALL_W(5)
  ) u_bus (
      .clk               (clk),
      .rst_n             (rst_n),
      .wr_high           (wr_high),
      .wr_low            (wr_low),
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

  // ==========================================================================
  // Column and activate picks across queues
  // ==========================================================================
  scd_sched_cand #(
      .BANKS (BANKS),
      .BANK_W(BANK_W)
  ) u_cand (
      .clk            (clk),
      .rst_n          (rst_n),
      .pick_drop      (pick_drop),
      .write_mode     (write_mode_reg),
      .tail           (tail_reg),
      .act_fire       (act_fire),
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
      .rq_act_late    (rq_act_late),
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
      .wq_act_late    (wq_act_late),
      .wq_act_rank    (wq_act_rank),
      .wq_act_bg      (wq_act_bg),
      .wq_act_ba      (wq_act_ba),
      .wq_act_row     (wq_act_row),
      .wq_act_bank    (wq_act_bank),
      .bypass         (bypass),
      .ins_index      (ins_index),
      .ins_rank       (ins_rank),
      .ins_bg         (ins_bg),
      .ins_ba         (ins_ba),
      .ins_col        (ins_col),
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
      .fwd_wait     (fwd_wait),
      .rq_fwd_found (rq_fwd_found),
      .rq_fwd_index (rq_fwd_index),
      .rq_fwd_src   (rq_fwd_src),
      .fwd_ready    (fwd_ready),
      .fwd_valid_reg(fwd_valid_reg),
      .fwd_rd_reg   (fwd_rd_reg),
      .fwd_wr_reg   (fwd_wr_reg),
      .fwd_hold_reg (fwd_hold_reg)
  );


endmodule
