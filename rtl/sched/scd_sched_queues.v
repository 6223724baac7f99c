// ============================================================================
// scd_sched_queues.v : read and write queues with their summaries
// ============================================================================
`include "scd_defs.vh"

module scd_sched_queues #(
    parameter RANKS           = 2,
    parameter BANKS_PER_GROUP = 4,
    parameter RD_ENTRIES      = 64,
    parameter WR_ENTRIES      = 48,
    parameter BANKS           = RANKS * `SCD_BANK_GROUPS * BANKS_PER_GROUP,
    parameter BANK_W          = $clog2(BANKS),
    parameter COUNT_W         = $clog2(WR_ENTRIES + 1),
    parameter MERGE_W         = 3,
    parameter RETRY_W         = 4,
    parameter RD_HELD_W       = $clog2(RD_ENTRIES + 1)
) (
    input wire clk,
    input wire rst_n,

    // settings
    input wire [                            15:0] age_cap,
    input wire [`SCD_PORTS*`SCD_ARB_WEIGHT_W-1:0] weight,
    input wire [                             7:0] retain,
    input wire [                             7:0] replay_window,
    input wire [                     RETRY_W-1:0] retry_limit,
    input wire                                    ecc_enable,

    // insert
    input  wire                            s_ins_valid,
    input  wire                            s_ins_write,
    input  wire                            s_ins_rank,
    input  wire [           `SCD_BG_W-1:0] s_ins_bg,
    input  wire [           `SCD_BA_W-1:0] s_ins_ba,
    input  wire [          `SCD_ROW_W-1:0] s_ins_row,
    input  wire [          `SCD_COL_W-1:0] s_ins_col,
    input  wire                            s_ins_urgent,
    input  wire [     `SCD_REQ_PORT_W-1:0] s_ins_port,
    input  wire                            s_ins_full,
    input  wire                            s_ins_scrub,
    output wire                            rd_free_ge1,
    output wire                            rd_free_ge2,
    output wire [          `SCD_IDX_W-1:0] rd_free_idx,
    output wire                            wr_free_ge1,
    output wire                            wr_free_ge2,
    output wire [          `SCD_IDX_W-1:0] wr_free_idx,
    output wire [              BANK_W-1:0] ins_bank,
    output wire                            bypass,
    output wire [`SCD_PORTS*RD_HELD_W-1:0] rd_held,

    // bank state and permissions
    input wire [           BANKS-1:0] bank_open,
    input wire [BANKS*`SCD_ROW_W-1:0] bank_row,
    input wire [           BANKS-1:0] bank_clear,
    input wire [           BANKS-1:0] cas_rd_bank_ok,
    input wire [           BANKS-1:0] cas_wr_bank_ok,
    input wire [           BANKS-1:0] act_bank_ok,
    input wire [           BANKS-1:0] pre_entry_ok,
    input wire [           BANKS-1:0] reserve_spent,
    input wire [           BANKS-1:0] last_read_reg,

    // bus direction and enables
    input wire write_mode,
    input wire merge_hold,
    input wire read_enable,
    input wire write_enable,
    input wire rmw_enable,

    // shown and issued commands
    input wire                  cas_valid,
    input wire                  cas_queue,
    input wire [`SCD_IDX_W-1:0] cas_index,
    input wire                  cas_refused,
    input wire                  cas_fire,
    input wire                  act_fire,
    input wire [    BANK_W-1:0] act_bank,
    input wire [`SCD_ROW_W-1:0] act_row,
    input wire                  fwd_valid,
    input wire [`SCD_IDX_W-1:0] fwd_rd,
    input wire [`SCD_IDX_W-1:0] fwd_wr,
    input wire                  fwd_fire,

    // completion
    input wire                  rd_done_valid,
    input wire [`SCD_IDX_W-1:0] rd_done_entry,
    input wire                  rmw_done_valid,
    input wire [`SCD_IDX_W-1:0] rmw_done_entry,
    input wire                  rmw_done_keep,

    // error recovery
    input  wire [`SCD_TIME_W-1:0] err_now,
    input  wire                   err_freeze,
    input  wire                   rb_valid,
    input  wire                   rb_rd_all,
    input  wire [`SCD_TIME_W-1:0] rb_rd_since,
    input  wire                   rb_rd_count,
    input  wire                   rb_fail_valid,
    input  wire [ `SCD_TAG_W-1:0] rb_fail_tag,
    input  wire                   rb_wr_en,
    input  wire [`SCD_TIME_W-1:0] rb_wr_since,
    input  wire                   err_flush,
    output wire                   rd_fail_valid,
    output wire [ `SCD_TAG_W-1:0] rd_fail_tag,

    // read queue picks
    output wire                  rq_cas_found,
    output wire [           1:0] rq_cas_level,
    output wire [`SCD_IDX_W-1:0] rq_cas_index,
    output wire                  rq_cas_rank,
    output wire [ `SCD_BG_W-1:0] rq_cas_bg,
    output wire [ `SCD_BA_W-1:0] rq_cas_ba,
    output wire [`SCD_COL_W-1:0] rq_cas_col,
    output wire [    BANK_W-1:0] rq_cas_bank,
    output wire                  rq_act_found,
    output wire                  rq_act_late,
    output wire                  rq_act_rank,
    output wire [ `SCD_BG_W-1:0] rq_act_bg,
    output wire [ `SCD_BA_W-1:0] rq_act_ba,
    output wire [`SCD_ROW_W-1:0] rq_act_row,
    output wire [    BANK_W-1:0] rq_act_bank,
    output wire                  rq_pre_found,
    output wire [           1:0] rq_pre_level,
    output wire [    BANK_W-1:0] rq_pre_bank,
    output wire                  rq_fwd_found,
    output wire [`SCD_IDX_W-1:0] rq_fwd_index,
    output wire [`SCD_IDX_W-1:0] rq_fwd_src,

    // write queue picks
    output wire                  wq_cas_found,
    output wire [           1:0] wq_cas_level,
    output wire [`SCD_IDX_W-1:0] wq_cas_index,
    output wire                  wq_cas_write,
    output wire                  wq_cas_rank,
    output wire [ `SCD_BG_W-1:0] wq_cas_bg,
    output wire [ `SCD_BA_W-1:0] wq_cas_ba,
    output wire [`SCD_COL_W-1:0] wq_cas_col,
    output wire [    BANK_W-1:0] wq_cas_bank,
    output wire                  wq_act_found,
    output wire                  wq_act_late,
    output wire                  wq_act_rank,
    output wire [ `SCD_BG_W-1:0] wq_act_bg,
    output wire [ `SCD_BA_W-1:0] wq_act_ba,
    output wire [`SCD_ROW_W-1:0] wq_act_row,
    output wire [    BANK_W-1:0] wq_act_bank,
    output wire                  wq_pre_found,
    output wire [           1:0] wq_pre_level,
    output wire [    BANK_W-1:0] wq_pre_bank,

    // bank summaries over both queues
    output wire [BANKS-1:0] hit_any,
    output wire [BANKS-1:0] miss_any,
    output wire [BANKS-1:0] late_hit_any,
    output wire [BANKS-1:0] ap_bank,
    output wire [BANKS-1:0] reserved_reg,
    output wire [BANKS-1:0] early_hit_reg,

    // queue status
    output wire               rq_ready_any,
    output wire               rq_dram_any,
    output wire               rq_late_any,
    output wire               wq_write_ready_any,
    output wire               wq_write_any,
    output wire               wq_write_late_any,
    output wire               wq_rmw_any,
    output wire               wq_rmw_late_any,
    output wire [COUNT_W-1:0] wq_pending_count,
    output wire [MERGE_W-1:0] wq_merge_back,
    output wire [  RANKS-1:0] rank_pending,
    output wire               queues_empty,

    // entry state read by the bound checkers
    output wire [RD_ENTRIES-1:0] rd_failed,
    output wire [WR_ENTRIES-1:0] wr_failed,
    output wire [WR_ENTRIES-1:0] wr_merging,
    output wire [WR_ENTRIES-1:0] wr_freeing
);

  localparam BA_BITS = $clog2(BANKS_PER_GROUP);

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

  // ==========================================================================
  // Issue time and rollback requests
  // ==========================================================================
  // An accepted command is on the slot bus in the next clock, when err_now
  // has advanced by one, so its issue time is recorded as err_now + 1.
  wire [`SCD_TIME_W-1:0] issue_time = err_now + {{(`SCD_TIME_W - 1) {1'b0}}, 1'b1};
  wire                   rb_write = rb_valid & rb_wr_en;

  // The failure is charged to the entry named by the fault's tag only.
  wire                   rb_fail_write = rb_fail_tag[`SCD_TAG_WRQ];
  wire                   rq_rb_count = rb_rd_count & rb_fail_valid & ~rb_fail_write;
  wire                   wq_rb_count = rb_rd_count & rb_fail_valid & rb_fail_write;
  wire [ `SCD_IDX_W-1:0] rb_fail_index = rb_fail_tag[`SCD_IDX_W-1:0];

  // ==========================================================================
  // Insert
  // ==========================================================================
  wire [ `SCD_ROW_W-1:0] ins_open_row = bank_row[ins_bank*`SCD_ROW_W+:`SCD_ROW_W];
  wire                   ins_hit = bank_open[ins_bank] & (ins_open_row == s_ins_row);

  wire                   wq_match_any;
  wire [ `SCD_IDX_W-1:0] wq_match_index;
  wire                   wq_match_dm;

  assign ins_bank = bank_of(s_ins_rank, s_ins_bg, s_ins_ba);

  // A scrub that meets a live write of its line is dropped at insert.
  wire                  scrub_drop = s_ins_valid & s_ins_write & s_ins_scrub & wq_match_any;
  wire                  rd_alloc = s_ins_valid & ~s_ins_write;
  wire                  wr_alloc = s_ins_valid & s_ins_write & ~scrub_drop;

  // ==========================================================================
  // Queues
  // ==========================================================================
  wire [     BANKS-1:0] rq_act_bank_ok;
  wire [     BANKS-1:0] wq_act_bank_ok;
  wire [     BANKS-1:0] rq_late_miss_reg;
  wire [     BANKS-1:0] wq_late_miss_reg;

  wire [RD_ENTRIES-1:0] rd_line_match;
  wire [RD_ENTRIES-1:0] rd_undelivered;
  wire [WR_ENTRIES-1:0] wr_full;
  wire                  rd_fail_take;
  wire                  wr_fail_take;

  wire [     BANKS-1:0] rq_bank_hit;
  wire [     BANKS-1:0] rq_bank_hit2;
  wire [     BANKS-1:0] rq_bank_miss;
  wire [     BANKS-1:0] rq_bank_late_miss;
  wire [     BANKS-1:0] rq_bank_late_hit;
  wire [     BANKS-1:0] rq_bank_early_hit;
  wire                  rq_live_any;
  wire [     RANKS-1:0] rq_rank_pending;
  wire                  rq_fail_any;
  wire [`SCD_IDX_W-1:0] rq_fail_index;

  wire [     BANKS-1:0] wq_bank_hit;
  wire [     BANKS-1:0] wq_bank_hit2;
  wire [     BANKS-1:0] wq_bank_miss;
  wire [     BANKS-1:0] wq_bank_late_miss;
  wire [     BANKS-1:0] wq_bank_late_hit;
  wire [     BANKS-1:0] wq_bank_early_hit;
  wire                  wq_live_any;
  wire [     RANKS-1:0] wq_rank_pending;
  wire                  wq_free_ge1;
  wire                  wq_free_ge2;
  wire                  wq_fail_any;
  wire [`SCD_IDX_W-1:0] wq_fail_index;

  scd_sched_rdq #(
      .RANKS          (RANKS),
      .BANKS_PER_GROUP(BANKS_PER_GROUP),
      .ENTRIES        (RD_ENTRIES),
      .WR_ENTRIES     (WR_ENTRIES),
      .BANKS          (BANKS),
      .BANK_W         (BANK_W),
      .RETRY_W        (RETRY_W),
      .PORTS          (`SCD_PORTS),
      .HELD_W         (RD_HELD_W)
  ) u_rdq (
      .clk             (clk),
      .rst_n           (rst_n),
      .ins_valid       (rd_alloc),
      .ins_check       (wr_alloc),
      .ins_index       (rd_free_idx),
      .ins_rank        (s_ins_rank),
      .ins_bg          (s_ins_bg),
      .ins_ba          (s_ins_ba),
      .ins_row         (s_ins_row),
      .ins_col         (s_ins_col),
      .ins_urgent      (s_ins_urgent),
      .ins_port        (s_ins_port),
      .ins_hit         (ins_hit),
      .ins_has_src     (wq_match_any),
      .ins_src         (wq_match_index),
      .line_match      (rd_line_match),
      .act_set         (act_fire),
      .act_set_bank    (act_bank),
      .act_set_row     (act_row),
      .bank_clear      (bank_clear),
      .bank_open       (bank_open),
      .cas_bank_ok     (cas_rd_bank_ok),
      .act_bank_ok     (rq_act_bank_ok),
      .pre_bank_ok     (pre_entry_ok),
      .bank_reserved   (reserved_reg),
      .bank_spent      (reserve_spent),
      .other_late_miss (wq_late_miss_reg),
      .cas_enable      (read_enable),
      .queue_preferred (~write_mode),
      .age_cap         (age_cap),
      .weight          (weight),
      .cas_shown       (cas_valid & ~cas_queue & ~cas_refused),
      .cas_shown_index (cas_index),
      .fwd_shown       (fwd_valid),
      .fwd_shown_index (fwd_rd),
      .cas_issue       (cas_fire & ~cas_queue),
      .cas_issue_index (cas_index),
      .fwd_issue       (fwd_fire),
      .fwd_issue_index (fwd_rd),
      .done_valid      (rd_done_valid),
      .done_index      (rd_done_entry),
      .wr_full         (wr_full),
      .wr_freeing      (wr_freeing),
      .now             (err_now),
      .issue_time      (issue_time),
      .freeze          (err_freeze),
      .rb_valid        (rb_valid),
      .rb_all          (rb_rd_all),
      .rb_since        (rb_rd_since),
      .rb_count        (rq_rb_count),
      .rb_count_index  (rb_fail_index),
      .retry_limit     (retry_limit),
      .fail_clear      (rd_fail_take),
      .fail_clear_index(rq_fail_index),
      .flush           (err_flush),
      .fail_any        (rq_fail_any),
      .fail_index      (rq_fail_index),
      .failed          (rd_failed),
      .cas_found       (rq_cas_found),
      .cas_level       (rq_cas_level),
      .cas_index       (rq_cas_index),
      .cas_rank        (rq_cas_rank),
      .cas_bg          (rq_cas_bg),
      .cas_ba          (rq_cas_ba),
      .cas_col         (rq_cas_col),
      .cas_bank        (rq_cas_bank),
      .act_found       (rq_act_found),
      .act_late_found  (rq_act_late),
      .act_rank        (rq_act_rank),
      .act_bg          (rq_act_bg),
      .act_ba          (rq_act_ba),
      .act_row         (rq_act_row),
      .act_bank        (rq_act_bank),
      .pre_found       (rq_pre_found),
      .pre_level       (rq_pre_level),
      .pre_bank        (rq_pre_bank),
      .fwd_found       (rq_fwd_found),
      .fwd_index       (rq_fwd_index),
      .fwd_src         (rq_fwd_src),
      .bank_hit        (rq_bank_hit),
      .bank_hit2       (rq_bank_hit2),
      .bank_miss       (rq_bank_miss),
      .bank_late_miss  (rq_bank_late_miss),
      .bank_late_hit   (rq_bank_late_hit),
      .bank_early_hit  (rq_bank_early_hit),
      .ready_any       (rq_ready_any),
      .dram_any        (rq_dram_any),
      .late_any        (rq_late_any),
      .live_any        (rq_live_any),
      .rank_pending    (rq_rank_pending),
      .held            (rd_held),
      .undelivered     (rd_undelivered),
      .free_ge1        (rd_free_ge1),
      .free_ge2        (rd_free_ge2),
      .free_index      (rd_free_idx)
  );

  scd_sched_wrq #(
      .RANKS          (RANKS),
      .BANKS_PER_GROUP(BANKS_PER_GROUP),
      .ENTRIES        (WR_ENTRIES),
      .RD_ENTRIES     (RD_ENTRIES),
      .BANKS          (BANKS),
      .BANK_W         (BANK_W),
      .COUNT_W        (COUNT_W),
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
      .ins_dm           (~s_ins_full & ~s_ins_scrub & ~ecc_enable),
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
      .pin_release_index(fwd_wr),
      .act_set          (act_fire),
      .act_set_bank     (act_bank),
      .act_set_row      (act_row),
      .bank_clear       (bank_clear),
      .bank_open        (bank_open),
      .cas_rd_bank_ok   (cas_rd_bank_ok),
      .cas_wr_bank_ok   (cas_wr_bank_ok),
      .act_bank_ok      (wq_act_bank_ok),
      .pre_bank_ok      (pre_entry_ok),
      .bank_reserved    (reserved_reg),
      .bank_spent       (reserve_spent),
      .other_late_miss  (rq_late_miss_reg),
      .write_mode       (write_mode),
      .write_enable     (write_enable),
      .rmw_enable       (rmw_enable),
      .queue_preferred  (write_mode),
      .age_cap          (age_cap),
      .cas_shown        (cas_valid & cas_queue),
      .cas_shown_index  (cas_index),
      .cas_issue        (cas_fire & cas_queue),
      .cas_issue_index  (cas_index),
      .merge_valid      (rmw_done_valid),
      .merge_index      (rmw_done_entry),
      .merge_keep       (rmw_done_keep),
      .now              (err_now),
      .issue_time       (issue_time),
      .retain           (retain),
      .replay_window    (replay_window),
      .freeze           (err_freeze),
      .rb_rd_valid      (rb_valid),
      .rb_rd_all        (rb_rd_all),
      .rb_rd_since      (rb_rd_since),
      .rb_count         (wq_rb_count),
      .rb_count_index   (rb_fail_index),
      .retry_limit      (retry_limit),
      .rb_wr_valid      (rb_write),
      .rb_wr_since      (rb_wr_since),
      .fail_clear       (wr_fail_take),
      .fail_clear_index (wq_fail_index),
      .flush            (err_flush),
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
      .act_late_found   (wq_act_late),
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
      .bank_early_hit   (wq_bank_early_hit),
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


  // A write insert already granted in this clock keeps wr_free_ge1, which
  // stops the arbiter's next grant as well.
  assign wr_free_ge1 = wq_free_ge1 & (~merge_hold | (s_ins_valid & s_ins_write));
  assign wr_free_ge2 = wq_free_ge2 & ~merge_hold;

  // empty-queue bypass
  assign bypass = rd_alloc & ~wq_match_any & ins_hit & cas_rd_bank_ok[ins_bank] &
      ~reserved_reg[ins_bank] & read_enable & ~rq_cas_found & ~wq_cas_found;

  // ==========================================================================
  // Bank summaries over both queues
  // ==========================================================================
  scd_sched_bank_both #(
      .BANKS(BANKS)
  ) u_both (
      .clk              (clk),
      .rst_n            (rst_n),
      .write_mode       (write_mode),
      .rq_bank_hit      (rq_bank_hit),
      .rq_bank_hit2     (rq_bank_hit2),
      .rq_bank_miss     (rq_bank_miss),
      .rq_bank_late_miss(rq_bank_late_miss),
      .rq_bank_late_hit (rq_bank_late_hit),
      .rq_bank_early_hit(rq_bank_early_hit),
      .wq_bank_hit      (wq_bank_hit),
      .wq_bank_hit2     (wq_bank_hit2),
      .wq_bank_miss     (wq_bank_miss),
      .wq_bank_late_miss(wq_bank_late_miss),
      .wq_bank_late_hit (wq_bank_late_hit),
      .wq_bank_early_hit(wq_bank_early_hit),
      .act_bank_ok      (act_bank_ok),
      .reserve_spent    (reserve_spent),
      .last_read        (last_read_reg),
      .hit_any          (hit_any),
      .miss_any         (miss_any),
      .late_hit_any     (late_hit_any),
      .ap_bank          (ap_bank),
      .reserved_reg     (reserved_reg),
      .early_hit_reg    (early_hit_reg),
      .rq_late_miss_reg (rq_late_miss_reg),
      .wq_late_miss_reg (wq_late_miss_reg),
      .rq_act_bank_ok   (rq_act_bank_ok),
      .wq_act_bank_ok   (wq_act_bank_ok)
  );

  // ==========================================================================
  // Failed reads and queue state
  // ==========================================================================
  // A flush fails many entries at once, and the data path takes a failed line
  // only in a clock without a forward. Reports wait while a forward is shown
  // to keep the failure queue of the data path from filling.
  wire fail_hold = err_flush & fwd_valid;

  scd_sched_fail u_fail (
      .clk          (clk),
      .rst_n        (rst_n),
      .hold         (fail_hold),
      .rq_fail_any  (rq_fail_any),
      .rq_fail_index(rq_fail_index),
      .wq_fail_any  (wq_fail_any),
      .wq_fail_index(wq_fail_index),
      .rd_take      (rd_fail_take),
      .wr_take      (wr_fail_take),
      .fail_valid   (rd_fail_valid),
      .fail_tag     (rd_fail_tag)
  );

  scd_sched_state #(
      .RANKS(RANKS)
  ) u_state (
      .clk            (clk),
      .rst_n          (rst_n),
      .ins_valid      (s_ins_valid),
      .ins_rank       (s_ins_rank),
      .rq_rank_pending(rq_rank_pending),
      .wq_rank_pending(wq_rank_pending),
      .rq_live_any    (rq_live_any),
      .wq_live_any    (wq_live_any),
      .rank_pending   (rank_pending),
      .queues_empty   (queues_empty)
  );

endmodule
