// ============================================================================
// scd_sched.v : request scheduler, candidate selection and ordering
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
  localparam GROUP_W = BANK_W - BA_BITS;
  localparam RANK_SHIFT = BA_BITS + `SCD_BG_W;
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

  function automatic [BANKS-1:0] bank_one_hot;
    input [BANK_W-1:0] bank;
    begin
      bank_one_hot       = {BANKS{1'b0}};
      bank_one_hot[bank] = 1'b1;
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
  // Candidate registers
  // ==========================================================================
  reg                   cas_valid_reg;
  reg                   cas_write_reg;
  reg                   cas_queue_reg;
  reg  [`SCD_IDX_W-1:0] cas_index_reg;
  reg                   cas_rank_reg;
  reg  [ `SCD_BG_W-1:0] cas_bg_reg;
  reg  [ `SCD_BA_W-1:0] cas_ba_reg;
  reg  [`SCD_COL_W-1:0] cas_col_reg;
  reg  [    BANK_W-1:0] cas_bank_reg;
  reg  [     BANKS-1:0] cas_ap_bank_reg;
  wire                  cas_ap = cas_ap_bank_reg[cas_bank_reg];

  reg                   act_valid_reg;
  reg                   act_rank_reg;
  reg  [ `SCD_BG_W-1:0] act_bg_reg;
  reg  [ `SCD_BA_W-1:0] act_ba_reg;
  reg  [`SCD_ROW_W-1:0] act_row_reg;
  reg  [    BANK_W-1:0] act_bank_reg;

  wire                  pre_shown;
  wire [    BANK_W-1:0] pre_shown_bank;

  reg                   fwd_valid_reg;
  reg  [`SCD_IDX_W-1:0] fwd_rd_reg;
  reg  [`SCD_IDX_W-1:0] fwd_wr_reg;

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

  // ==========================================================================
  // Row state events
  // ==========================================================================
  // Own commands update the row-hit bits in the clock they are accepted,
  // which is when the bank unit's open-row table changes too. Closes placed
  // by other sources arrive from the slot bus one clock later, where the
  // open-row table already masks them.
  reg [BANKS-1:0] slot_clear;

  integer p;
  integer b;
  always @* begin
    slot_clear = {BANKS{1'b0}};
    b          = 0;
    for (p = 0; p < `SCD_PHASES; p = p + 1) begin
      if (slot_valid[p]) begin
        case (slot_cmd[p*`SCD_CMD_W+:`SCD_CMD_W])
          `SCD_CMD_PRE, `SCD_CMD_RDA, `SCD_CMD_WRA:
          slot_clear = slot_clear |
              bank_one_hot(bank_of(slot_rank[p], slot_bg[p*`SCD_BG_W+:`SCD_BG_W],
                                   slot_ba[p*`SCD_BA_W+:`SCD_BA_W]));
          `SCD_CMD_PREA, `SCD_CMD_REF, `SCD_CMD_SRE: begin
            for (b = 0; b < BANKS; b = b + 1) begin
              if ((b >> RANK_SHIFT) == (slot_rank[p] ? 1 : 0)) slot_clear[b] = 1'b1;
            end
          end
          default: slot_clear = slot_clear;
        endcase
      end
    end
  end

  wire [BANKS-1:0] pre_clear = pre_fire ? bank_one_hot(pre_shown_bank) : {BANKS{1'b0}};
  wire [BANKS-1:0] ap_clear = cas_fire ? (bank_one_hot(cas_bank_reg) & cas_ap_bank_reg) :
      {BANKS{1'b0}};
  wire [BANKS-1:0] bank_clear = slot_clear | pre_clear | ap_clear;

  // ==========================================================================
  // Per-bank permissions
  // ==========================================================================
  // The candidates on show are not yet in the bank unit's hints, so their
  // effects are masked here: the bank group of a column command (tCCD_L),
  // the group of an activate (tRRD_L), and every bank they touch.
  wire [GROUP_W-1:0] cas_group_reg = cas_bank_reg[BANK_W-1:BA_BITS];
  wire [GROUP_W-1:0] act_group_reg = act_bank_reg[BANK_W-1:BA_BITS];

  // The precharge pick sees the rank hold one clock late, which keeps the
  // hold input off the pick path. The shown precharge is still masked with
  // the hold of the clock it is placed in, so a held rank never gets one and
  // each edge of a hold costs at most one clock of precharge picks.
  reg [RANKS-1:0] rank_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) rank_hold_reg <= {RANKS{1'b1}};
    else rank_hold_reg <= rank_hold;
  end

  wire [BANKS-1:0] hold_bank;
  wire [BANKS-1:0] reserve_expired;
  wire [BANKS-1:0] cas_rd_bank_ok;
  wire [BANKS-1:0] cas_wr_bank_ok;
  wire [BANKS-1:0] act_bank_ok;
  wire [BANKS-1:0] pre_bank_base;

  genvar gb;
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK_ID = gb;
      localparam integer GROUP_NUM = gb >> BA_BITS;
      localparam [GROUP_W-1:0] GROUP_ID = GROUP_NUM[GROUP_W-1:0];
      localparam RANK_ID = gb >> RANK_SHIFT;

      wire shown_cas_bank = cas_valid_reg & (cas_bank_reg == BANK_ID);
      wire shown_act_bank = act_valid_reg & (act_bank_reg == BANK_ID);
      wire shown_pre_bank = pre_shown & (pre_shown_bank == BANK_ID);
      wire shown_cas_group = cas_valid_reg & (cas_group_reg == GROUP_ID);
      wire shown_act_group = act_valid_reg & (act_group_reg == GROUP_ID);
      wire cas_block = shown_cas_group | shown_pre_bank | shown_act_bank |
          (shown_cas_bank & cas_ap_bank_reg[gb]);

      assign hold_bank[gb] = rank_hold[RANK_ID];
      assign cas_rd_bank_ok[gb] = bank_open[gb] & bank_rd_ok[gb] & ~hold_bank[gb] & ~cas_block &
          ~reserve_expired[gb];
      assign cas_wr_bank_ok[gb] = bank_open[gb] & bank_wr_ok[gb] & ~hold_bank[gb] & ~cas_block &
          ~reserve_expired[gb];
      assign act_bank_ok[gb] = ~bank_open[gb] & bank_act_ok[gb] & ~hold_bank[gb] &
          ~shown_act_group & ~shown_pre_bank & ~shown_cas_bank;
      assign pre_bank_base[gb] = bank_open[gb] & bank_pre_ok[gb] & ~rank_hold_reg[RANK_ID] &
          ~shown_pre_bank & ~shown_cas_bank & ~shown_act_bank;
    end
  endgenerate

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
  reg                   write_mode_reg;
  reg                   write_any_reg;
  reg                   fwd_hold_reg;
  reg                   merge_hold_reg;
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

  // A reserved bank grants RESERVE_LIMIT column commands to the late hits
  // of its open row, counted from the reservation or from its last
  // activate. Then it takes no more column commands and is closed for the
  // late miss, so a stream of younger late hits cannot hold it.
  localparam RESERVE_W = 2;
  localparam [RESERVE_W-1:0] RESERVE_LIMIT = 2'd3;

  reg [BANKS*RESERVE_W-1:0] reserve_count_reg;

  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_reserve
      localparam [BANK_W-1:0] BANK_ID = gb;
      wire [RESERVE_W-1:0] count = reserve_count_reg[gb*RESERVE_W+:RESERVE_W];
      wire reset_count = !reserved_reg[gb] || (act_fire && (act_bank_reg == BANK_ID));
      assign reserve_expired[gb] = reserved_reg[gb] & (count == RESERVE_LIMIT);
      always @(posedge clk) begin
        if (!rst_n || reset_count) reserve_count_reg[gb*RESERVE_W+:RESERVE_W] <= {RESERVE_W{1'b0}};
        else if (cas_fire && (cas_bank_reg == BANK_ID) && !reserve_expired[gb])
          reserve_count_reg[gb*RESERVE_W+:RESERVE_W] <= count + {{(RESERVE_W - 1) {1'b0}}, 1'b1};
      end
    end
  endgenerate

  // ==========================================================================
  // Page timeout
  // ==========================================================================
  reg  [BANKS*PAGE_W-1:0] page_count_reg;
  wire [       BANKS-1:0] page_expired;

  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_page
      localparam [BANK_W-1:0] BANK_ID = gb;
      wire [PAGE_W-1:0] count = page_count_reg[gb*PAGE_W+:PAGE_W];
      wire reload = ~bank_open[gb] | hit_any[gb] | (cas_valid_reg & (cas_bank_reg == BANK_ID));

      assign page_expired[gb] = (count == {PAGE_W{1'b0}});

      always @(posedge clk) begin
        if (!rst_n) page_count_reg[gb*PAGE_W+:PAGE_W] <= {PAGE_W{1'b0}};
        else if (reload) page_count_reg[gb*PAGE_W+:PAGE_W] <= cfg_page_timeout;
        else if (!page_expired[gb])
          page_count_reg[gb*PAGE_W+:PAGE_W] <= count - {{(PAGE_W - 1) {1'b0}}, 1'b1};
      end
    end
  endgenerate

  // ==========================================================================
  // Bus direction
  // ==========================================================================
  // Writes take the bus at the high watermark (a drain, left at the low
  // watermark) or while no read is ready and a write is. Ages are compared
  // only inside a direction. A late entry of the other direction turns the
  // bus once the current direction has placed MIN_RUN column commands, and
  // a direction that holds late entries keeps the bus for MIN_RUN column
  // commands after a turn. Late entries of both directions then alternate
  // in runs instead of turning the bus for every entry that ages.
  //
  // A drain ends early in its last TAIL_LINES writes when no write had an
  // activate candidate or an open row in the previous clock and reads are
  // waiting, so that the activate slots go to reads instead of waiting for
  // the busy banks of the last few writes.
  //
  // The bus also turns when the current direction has placed no column
  // command for STALL_LIMIT clocks and the other one has work, because a
  // late hit of one direction can hold the bank that a late miss of the
  // other needs.
  localparam STALL_W = 5;
  localparam [STALL_W-1:0] STALL_LIMIT = 5'd16;
  localparam RUN_W = 4;
  localparam [RUN_W-1:0] MIN_RUN = 4'd8;
  localparam [7:0] TAIL_LINES = 8'd4;

  reg drain_reg;
  reg tail_reg;
  reg write_stuck_reg;
  reg [STALL_W-1:0] stall_reg;
  reg [RUN_W-1:0] run_reg;
  wire [WR_COUNT_W+7:0] write_count = {8'd0, wq_pending_count};
  wire write_high = (cfg_wr_high != 8'd0) & (write_count >= {{WR_COUNT_W{1'b0}}, cfg_wr_high});
  wire write_low = (write_count <= {{WR_COUNT_W{1'b0}}, cfg_wr_low});
  wire write_tail = (write_count <= {{WR_COUNT_W{1'b0}}, cfg_wr_low} +
                     {{WR_COUNT_W{1'b0}}, TAIL_LINES});
  wire stalled = (stall_reg >= STALL_LIMIT);
  wire run_done = (run_reg == MIN_RUN);

  // A late merge read counts as a late read, so a stream of full writes
  // cannot keep the bus from it.
  wire read_late_any = rq_late_any | wq_rmw_late_any;
  wire hold_read = ~run_done & read_late_any;
  wire hold_write = ~run_done & wq_write_late_any;
  wire drain_stuck = drain_reg & write_tail & write_stuck_reg & rq_dram_any;

  wire to_write = wq_write_any & (stalled | (wq_write_late_any & run_done) | (~hold_read &
      (write_high | (~rq_ready_any & wq_write_ready_any))));
  wire to_read = ~wq_write_any | (stalled & (rq_dram_any | wq_rmw_any)) |
      (read_late_any & run_done) | drain_stuck |
      (~hold_write & (drain_reg ? write_low : (rq_ready_any & (~wq_write_ready_any | write_low))));

  always @(posedge clk) begin
    if (!rst_n) begin
      write_mode_reg  <= 1'b0;
      drain_reg       <= 1'b0;
      write_any_reg   <= 1'b0;
      stall_reg       <= {STALL_W{1'b0}};
      run_reg         <= {RUN_W{1'b0}};
      tail_reg        <= 1'b0;
      write_stuck_reg <= 1'b0;
    end else begin
      write_any_reg <= wq_write_any;
      if (!write_mode_reg) begin
        if (to_write) begin
          write_mode_reg <= 1'b1;
          drain_reg      <= write_high;
        end
      end else if (to_read) begin
        write_mode_reg <= 1'b0;
        drain_reg      <= 1'b0;
      end else if (write_high) begin
        drain_reg <= 1'b1;
      end
      tail_reg        <= write_mode_reg & drain_reg & write_tail & ~to_read;
      write_stuck_reg <= ~wq_act_found & ~wq_write_ready_any;
      if (cas_fire || (write_mode_reg ? to_read : to_write)) stall_reg <= {STALL_W{1'b0}};
      else if (!stalled) stall_reg <= stall_reg + {{(STALL_W - 1) {1'b0}}, 1'b1};
      if (write_mode_reg ? to_read : to_write) run_reg <= {RUN_W{1'b0}};
      else if (cas_fire && !run_done) run_reg <= run_reg + {{(RUN_W - 1) {1'b0}}, 1'b1};
    end
  end

  // ==========================================================================
  // Forward wait: hold back one write column command
  // ==========================================================================
  reg [7:0] fwd_wait_reg;

  always @(posedge clk) begin
    if (!rst_n || !fwd_valid_reg || fwd_ready) begin
      fwd_wait_reg <= 8'd0;
      fwd_hold_reg <= 1'b0;
    end else if (fwd_wait_reg >= cfg_fwd_wait) begin
      fwd_wait_reg <= 8'd0;
      fwd_hold_reg <= 1'b1;
    end else begin
      fwd_wait_reg <= fwd_wait_reg + 8'd1;
      fwd_hold_reg <= 1'b0;
    end
  end

  // ==========================================================================
  // Merge credits and merge hold
  // ==========================================================================
  // Read-modify-write and scrub reads are counted from column accept to
  // rmw_done, and at most MERGE_LIMIT are out, so the data path's merge
  // queue of eight lines cannot overflow. The merge needs a buffer read in
  // a clock with no WR on the slot bus and a buffer write in a clock with no
  // new line, and both of those win. When a merge is owed and none has
  // completed for MERGE_WAIT clocks, write column commands and write inserts
  // are held back for up to MERGE_HOLD clocks so that it can finish.
  localparam [MERGE_W-1:0] MERGE_LIMIT = 3'd4;
  localparam WAIT_W = 6;
  localparam [WAIT_W-1:0] MERGE_WAIT = 6'd32;
  localparam [WAIT_W-1:0] MERGE_HOLD = 6'd8;

  reg  [MERGE_W-1:0] merge_count_reg;
  reg  [ WAIT_W-1:0] merge_wait_reg;

  wire               merge_issue = cas_fire & cas_queue_reg & ~cas_write_reg;
  wire               merge_shown = cas_valid_reg & cas_queue_reg & ~cas_write_reg;
  wire [  MERGE_W:0] merge_used = {1'b0, merge_count_reg} + {{MERGE_W{1'b0}}, merge_shown};
  wire               merge_owed = (merge_count_reg != {MERGE_W{1'b0}});
  wire [ WAIT_W-1:0] merge_phase_end = merge_hold_reg ? MERGE_HOLD - 1'b1 : MERGE_WAIT - 1'b1;

  assign merge_room = (merge_used < {1'b0, MERGE_LIMIT});

  always @(posedge clk) begin
    if (!rst_n) merge_count_reg <= {MERGE_W{1'b0}};
    else
      merge_count_reg <= merge_count_reg + {{(MERGE_W - 1) {1'b0}}, merge_issue} -
          {{(MERGE_W - 1) {1'b0}}, rmw_done_valid} - wq_merge_back;
  end

  always @(posedge clk) begin
    if (!rst_n || !merge_owed || rmw_done_valid) begin
      merge_wait_reg <= {WAIT_W{1'b0}};
      merge_hold_reg <= 1'b0;
    end else if (merge_wait_reg == merge_phase_end) begin
      merge_wait_reg <= {WAIT_W{1'b0}};
      merge_hold_reg <= ~merge_hold_reg;
    end else begin
      merge_wait_reg <= merge_wait_reg + {{(WAIT_W - 1) {1'b0}}, 1'b1};
    end
  end

  // A write insert already granted in this clock keeps wr_free_ge1, which
  // stops the arbiter's next grant as well.
  assign wr_free_ge1 = wq_free_ge1 & (~merge_hold_reg | (s_ins_valid & s_ins_write));
  assign wr_free_ge2 = wq_free_ge2 & ~merge_hold_reg;

  // ==========================================================================
  // Column pick across queues, with the empty-queue bypass
  // ==========================================================================
  // Equal levels go to the queue of the bus direction, except that late
  // reads and late merge reads take turns.
  reg  late_turn_reg;
  wire cas_tie = wq_cas_found & rq_cas_found & (wq_cas_level == rq_cas_level);
  wire late_tie = cas_tie & (wq_cas_level == 2'd3);
  wire tie_to_wq = late_tie ? late_turn_reg : write_mode_reg;

  always @(posedge clk) begin
    if (!rst_n) late_turn_reg <= 1'b0;
    else if (late_tie) late_turn_reg <= ~late_turn_reg;
  end

  wire cas_take_wq = wq_cas_found & (~rq_cas_found | (wq_cas_level > rq_cas_level) |
                                     (cas_tie & tie_to_wq));
  wire bypass = rd_alloc & ~wq_match_any & ins_hit & cas_rd_bank_ok[ins_bank] &
      ~reserved_reg[ins_bank] & read_enable & ~rq_cas_found & ~wq_cas_found;
  wire cas_next_valid = rq_cas_found | wq_cas_found | bypass;
  wire [BANK_W-1:0] cas_next_bank = cas_take_wq ? wq_cas_bank : rq_cas_found ? rq_cas_bank : ins_bank;

  always @(posedge clk) begin
    if (!rst_n) begin
      cas_valid_reg <= 1'b0;
      cas_write_reg <= 1'b0;
      cas_queue_reg <= 1'b0;
      cas_index_reg <= {`SCD_IDX_W{1'b0}};
      cas_rank_reg  <= 1'b0;
      cas_bg_reg    <= {`SCD_BG_W{1'b0}};
      cas_ba_reg    <= {`SCD_BA_W{1'b0}};
      cas_col_reg   <= {`SCD_COL_W{1'b0}};
      cas_bank_reg  <= {BANK_W{1'b0}};
      cas_ap_bank_reg <= {BANKS{1'b0}};
    end else begin
      cas_valid_reg <= cas_next_valid & ~pick_drop;
      cas_bank_reg  <= cas_next_bank;
      // The auto-precharge flags of every bank are registered beside the
      // pick and the picked bank's flag is read after the register, so the
      // bank summaries stay off the pick path.
      cas_ap_bank_reg <= (rq_cas_found | wq_cas_found) ? ap_bank : (~hit_any & miss_any);
      if (cas_take_wq) begin
        cas_write_reg <= wq_cas_write;
        cas_queue_reg <= 1'b1;
        cas_index_reg <= wq_cas_index;
        cas_rank_reg  <= wq_cas_rank;
        cas_bg_reg    <= wq_cas_bg;
        cas_ba_reg    <= wq_cas_ba;
        cas_col_reg   <= wq_cas_col;
      end else if (rq_cas_found) begin
        cas_write_reg <= 1'b0;
        cas_queue_reg <= 1'b0;
        cas_index_reg <= rq_cas_index;
        cas_rank_reg  <= rq_cas_rank;
        cas_bg_reg    <= rq_cas_bg;
        cas_ba_reg    <= rq_cas_ba;
        cas_col_reg   <= rq_cas_col;
      end else begin
        cas_write_reg <= 1'b0;
        cas_queue_reg <= 1'b0;
        cas_index_reg <= rd_free_idx;
        cas_rank_reg  <= s_ins_rank;
        cas_bg_reg    <= s_ins_bg;
        cas_ba_reg    <= s_ins_ba;
        cas_col_reg   <= s_ins_col;
      end
    end
  end

  // ==========================================================================
  // Activate pick across queues
  // ==========================================================================
  // The queue of the bus direction has the activate, and the other queue
  // fills the slots it leaves. In the tail of a drain the read queue goes
  // first, so that rows for the reads are open when the bus turns.
  wire act_take_wq = wq_act_found & (~rq_act_found | (write_mode_reg & ~tail_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      act_valid_reg <= 1'b0;
      act_rank_reg  <= 1'b0;
      act_bg_reg    <= {`SCD_BG_W{1'b0}};
      act_ba_reg    <= {`SCD_BA_W{1'b0}};
      act_row_reg   <= {`SCD_ROW_W{1'b0}};
      act_bank_reg  <= {BANK_W{1'b0}};
    end else begin
      act_valid_reg <= (rq_act_found | wq_act_found) & ~pick_drop;
      act_rank_reg  <= act_take_wq ? wq_act_rank : rq_act_rank;
      act_bg_reg    <= act_take_wq ? wq_act_bg : rq_act_bg;
      act_ba_reg    <= act_take_wq ? wq_act_ba : rq_act_ba;
      act_row_reg   <= act_take_wq ? wq_act_row : rq_act_row;
      act_bank_reg  <= act_take_wq ? wq_act_bank : rq_act_bank;
    end
  end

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
  // Forward request, held until taken
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      fwd_valid_reg <= 1'b0;
      fwd_rd_reg    <= {`SCD_IDX_W{1'b0}};
      fwd_wr_reg    <= {`SCD_IDX_W{1'b0}};
    end else if (!fwd_valid_reg || fwd_ready) begin
      fwd_valid_reg <= rq_fwd_found;
      fwd_rd_reg    <= rq_fwd_index;
      fwd_wr_reg    <= rq_fwd_src;
    end
  end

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
