// ============================================================================
// scd_sched_wrq.v : write queue entries, ordering and pickers
// ============================================================================
`include "scd_defs.vh"

module scd_sched_wrq #(
    parameter RANKS           = 2,
    parameter BANKS_PER_GROUP = 4,
    parameter ENTRIES         = 48,
    parameter RD_ENTRIES      = 64,
    parameter BANKS           = RANKS * `SCD_BANK_GROUPS * BANKS_PER_GROUP,
    parameter BANK_W          = $clog2(BANKS),
    parameter COUNT_W         = $clog2(ENTRIES + 1),
    parameter MERGE_W         = 3,
    parameter RETRY_W         = 4
) (
    input wire clk,
    input wire rst_n,

    // insert
    input  wire                  ins_valid,
    input  wire                  ins_check,
    input  wire [`SCD_IDX_W-1:0] ins_index,
    input  wire                  ins_rank,
    input  wire [ `SCD_BG_W-1:0] ins_bg,
    input  wire [ `SCD_BA_W-1:0] ins_ba,
    input  wire [`SCD_ROW_W-1:0] ins_row,
    input  wire [`SCD_COL_W-1:0] ins_col,
    input  wire                  ins_urgent,
    input  wire                  ins_full,
    input  wire                  ins_dm,
    input  wire                  ins_hit,
    output wire                  match_any,
    output wire [`SCD_IDX_W-1:0] match_index,
    output wire                  match_dm,

    // read queue links
    input wire [RD_ENTRIES-1:0] rd_match,
    input wire [RD_ENTRIES-1:0] rd_undelivered,
    input wire                  rd_alloc,
    /* verilator lint_off UNUSEDSIGNAL */  // upper bits unused with small read queues
    input wire [`SCD_IDX_W-1:0] rd_alloc_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                  pin_add,
    input wire [`SCD_IDX_W-1:0] pin_add_index,
    input wire                  pin_release,
    input wire [`SCD_IDX_W-1:0] pin_release_index,

    // row state
    input wire                  act_set,
    input wire [    BANK_W-1:0] act_set_bank,
    input wire [`SCD_ROW_W-1:0] act_set_row,
    input wire [     BANKS-1:0] bank_clear,
    input wire [     BANKS-1:0] bank_open,

    // permissions
    input wire [BANKS-1:0] cas_rd_bank_ok,
    input wire [BANKS-1:0] cas_wr_bank_ok,
    input wire [BANKS-1:0] act_bank_ok,
    input wire [BANKS-1:0] pre_bank_ok,
    input wire [BANKS-1:0] bank_reserved,
    input wire [BANKS-1:0] bank_spent,
    input wire [BANKS-1:0] other_late_miss,
    input wire             write_mode,
    input wire             write_enable,
    input wire             rmw_enable,
    input wire             queue_preferred,
    input wire [     15:0] age_cap,

    // candidate in flight
    input wire                  cas_shown,
    input wire [`SCD_IDX_W-1:0] cas_shown_index,

    // events
    input wire                  cas_issue,
    input wire [`SCD_IDX_W-1:0] cas_issue_index,
    input wire                  merge_valid,
    input wire [`SCD_IDX_W-1:0] merge_index,
    input wire                  merge_keep,

    // retention, rollback and failures
    input  wire [`SCD_TIME_W-1:0] now,
    input  wire [`SCD_TIME_W-1:0] issue_time,
    input  wire [            7:0] retain,
    input  wire [            7:0] replay_window,
    input  wire                   freeze,
    input  wire                   rb_rd_valid,
    input  wire                   rb_rd_all,
    input  wire [`SCD_TIME_W-1:0] rb_rd_since,
    input  wire                   rb_count,
    input  wire [ `SCD_IDX_W-1:0] rb_count_index,
    input  wire [    RETRY_W-1:0] retry_limit,
    input  wire                   rb_wr_valid,
    input  wire [`SCD_TIME_W-1:0] rb_wr_since,
    input  wire                   fail_clear,
    input  wire [ `SCD_IDX_W-1:0] fail_clear_index,
    input  wire                   flush,
    output wire                   fail_any,
    output wire [ `SCD_IDX_W-1:0] fail_index,
    output wire [    ENTRIES-1:0] failed,
    output wire [    ENTRIES-1:0] merging,
    output wire [    MERGE_W-1:0] merge_back,

    // column pick
    output wire                  cas_found,
    output wire [           1:0] cas_level,
    output wire [`SCD_IDX_W-1:0] cas_index,
    output reg                   cas_write,
    output reg                   cas_rank,
    output reg  [ `SCD_BG_W-1:0] cas_bg,
    output reg  [ `SCD_BA_W-1:0] cas_ba,
    output reg  [`SCD_COL_W-1:0] cas_col,
    output reg  [    BANK_W-1:0] cas_bank,

    // activate pick
    output wire                  act_found,
    output wire                  act_late_found,
    output reg                   act_rank,
    output reg  [ `SCD_BG_W-1:0] act_bg,
    output reg  [ `SCD_BA_W-1:0] act_ba,
    output reg  [`SCD_ROW_W-1:0] act_row,
    output reg  [    BANK_W-1:0] act_bank,

    // precharge pick
    output wire              pre_found,
    output wire [       1:0] pre_level,
    output reg  [BANK_W-1:0] pre_bank,

    // bank summaries
    output wire [BANKS-1:0] bank_hit,
    output wire [BANKS-1:0] bank_hit2,
    output wire [BANKS-1:0] bank_miss,
    output wire [BANKS-1:0] bank_late_miss,
    output wire [BANKS-1:0] bank_late_hit,
    output wire [BANKS-1:0] bank_early_hit,

    // status
    output wire [   ENTRIES-1:0] complete,
    output wire [   ENTRIES-1:0] freeing,
    output wire                  write_ready_any,
    output wire                  write_any,
    output wire                  write_late_any,
    output wire                  rmw_any,
    output wire                  rmw_late_any,
    output wire                  live_any,
    output wire [     RANKS-1:0] rank_pending,
    output wire [   COUNT_W-1:0] pending_count,
    output wire                  free_ge1,
    output wire                  free_ge2,
    output wire [`SCD_IDX_W-1:0] free_index
);

  // ==========================================================================
  // Encodings
  // ==========================================================================
  localparam BA_BITS = $clog2(BANKS_PER_GROUP);
  localparam IDX_W = $clog2(ENTRIES);
  localparam RD_IDX_W = $clog2(RD_ENTRIES);
  localparam PIN_W = $clog2(RD_ENTRIES + 1);

  // RMW: needs its merge read, MERGE: read issued, PEND: full line waiting
  // for its write, DONE: written and retained for replay.
  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_RMW = 3'd1;
  localparam [2:0] ST_MERGE = 3'd2;
  localparam [2:0] ST_PEND = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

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

  wire [            BANK_W-1:0] ins_bank = bank_of(ins_rank, ins_bg, ins_ba);

  // ==========================================================================
  // Entries
  // ==========================================================================
  wire [    ENTRIES*BANK_W-1:0] bank_flat;
  wire [           ENTRIES-1:0] rank_flat;
  wire [ ENTRIES*`SCD_BG_W-1:0] bg_flat;
  wire [ ENTRIES*`SCD_BA_W-1:0] ba_flat;
  wire [ENTRIES*`SCD_ROW_W-1:0] row_flat;
  wire [ENTRIES*`SCD_COL_W-1:0] col_flat;

  wire [           ENTRIES-1:0] live;
  wire [           ENTRIES-1:0] full;
  wire [           ENTRIES-1:0] dm_entry;
  wire [           ENTRIES-1:0] done_state;
  wire [           ENTRIES-1:0] waiting;
  wire [           ENTRIES-1:0] write_ok;
  wire [           ENTRIES-1:0] rmw_ok;
  wire [           ENTRIES-1:0] dram;
  wire [           ENTRIES-1:0] aged;
  wire [           ENTRIES-1:0] late;
  wire [           ENTRIES-1:0] early_hit;
  wire [           ENTRIES-1:0] urgent;
  wire [           ENTRIES-1:0] in_direction;
  wire [           ENTRIES-1:0] reserving;
  wire [           ENTRIES-1:0] hit_now;
  wire [           ENTRIES-1:0] cas_req;
  wire [           ENTRIES-1:0] act_req;
  wire [           ENTRIES-1:0] pre_req;
  wire [           ENTRIES-1:0] hit_pending;
  wire [           ENTRIES-1:0] miss_pending;
  wire [           ENTRIES-1:0] line_match;
  wire [           ENTRIES-1:0] free_next;
  wire [           ENTRIES-1:0] report;
  wire [           ENTRIES-1:0] read_back;
  wire [           ENTRIES-1:0] write_back;
  wire [           ENTRIES-1:0] allocating;
  wire [           ENTRIES-1:0] ins_same;
  wire [   ENTRIES*ENTRIES-1:0] same_bank;
  wire [   ENTRIES*ENTRIES-1:0] older;

  genvar gi;
  generate
    for (gi = 0; gi < ENTRIES; gi = gi + 1) begin : g_entry
      localparam [`SCD_IDX_W-1:0] ENTRY_ID = gi;

      reg [2:0] state_reg;
      reg rank_reg;
      reg [`SCD_BG_W-1:0] bg_reg;
      reg [`SCD_BA_W-1:0] ba_reg;
      reg [`SCD_ROW_W-1:0] row_reg;
      reg [`SCD_COL_W-1:0] col_reg;
      reg urgent_reg;
      reg hit_reg;
      reg has_pred_reg;
      /* verilator lint_off UNUSEDSIGNAL */  // upper bits unused with small write queues
      reg [`SCD_IDX_W-1:0] pred_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [`SCD_TIME_W-1:0] stamp_reg;
      reg stale_reg;
      reg retained_reg;
      reg [RETRY_W-1:0] retry_reg;
      reg failed_reg;
      reg report_reg;
      reg behind_reg;
      reg dm_reg;
      reg [PIN_W-1:0] pin_reg;
      reg [RD_ENTRIES-1:0] war_reg;
      reg war_clear_reg;

      wire [BANK_W-1:0] bank = bank_of(rank_reg, bg_reg, ba_reg);
      wire alloc = ins_valid & (ins_index == ENTRY_ID);
      wire open = bank_open[bank];
      wire inflight = cas_shown & (cas_shown_index == ENTRY_ID);
      wire reserve_block = bank_reserved[bank] & ~late[gi];
      wire issue = cas_issue & (cas_issue_index == ENTRY_ID);
      wire merge = merge_valid & (merge_index == ENTRY_ID);
      wire pin_up = pin_add & (pin_add_index == ENTRY_ID);
      wire pin_down = pin_release & (pin_release_index == ENTRY_ID);
      wire [`SCD_TIME_W-1:0] elapsed = now - stamp_reg;

      // An undelivered merge read rolls back to ST_RMW and a written entry
      // to ST_PEND. A write that retires in the rollback clock stays retired,
      // because the error unit freezes before it rolls back. The stale mark
      // waits while placement is frozen, so an entry of the window is still
      // fresh at the rollback however long the freeze lasts.
      /* verilator lint_off UNUSEDSIGNAL */  // only the sign bits are used
      wire [`SCD_TIME_W-1:0] rd_gap = stamp_reg - rb_rd_since;
      wire [`SCD_TIME_W-1:0] wr_gap = stamp_reg - rb_wr_since;
      /* verilator lint_on UNUSEDSIGNAL */
      wire read_rollback = rb_rd_valid & (state_reg == ST_MERGE) & ~merge & ~failed_reg &
          (rb_rd_all | (~stale_reg & ~rd_gap[`SCD_TIME_W-1]));
      wire write_rollback = rb_wr_valid & done_state[gi] & ~freeing[gi] & ~stale_reg &
          ~wr_gap[`SCD_TIME_W-1];
      wire charged = rb_count & (rb_count_index == ENTRY_ID);
      wire [RETRY_W-1:0] retry_next = retry_reg + {{(RETRY_W - 1) {1'b0}}, charged};
      wire give_up = charged & (retry_next >= retry_limit);
      // A flush drops every entry that holds no forward source and ends an
      // outstanding merge read as failed, so that its merge still arrives.
      wire flush_drop = flush & ((state_reg == ST_RMW) |
          (((state_reg == ST_PEND) | done_state[gi]) & (pin_reg == {PIN_W{1'b0}})));
      wire flush_fail = flush & (state_reg == ST_MERGE) & ~failed_reg & ~merge;
      wire window_done = (elapsed > {{(`SCD_TIME_W - 8) {1'b0}}, replay_window}) &
          (elapsed >= {{(`SCD_TIME_W - 8) {1'b0}}, retain});

      wire [BANK_W-1:0] hit_bank = alloc ? ins_bank : bank;
      wire [`SCD_ROW_W-1:0] hit_row = alloc ? ins_row : row_reg;
      wire hit_base = alloc ? ins_hit : hit_reg;
      wire hit_next = (act_set & (act_set_bank == hit_bank)) ? (act_set_row == hit_row) :
          bank_clear[hit_bank] ? 1'b0 : hit_base;

      wire line_equal = ({rank_reg, bg_reg, ba_reg, row_reg, col_reg} ==
                         {ins_rank, ins_bg, ins_ba, ins_row, ins_col});

      assign live[gi] = (state_reg != ST_FREE);
      assign done_state[gi] = (state_reg == ST_DONE);
      assign full[gi] = (state_reg == ST_PEND) | (state_reg == ST_DONE);
      assign complete[gi] = full[gi] & ~dm_reg;
      assign dm_entry[gi] = dm_reg;
      assign waiting[gi] = (state_reg == ST_RMW) | (state_reg == ST_MERGE) | (state_reg == ST_PEND);
      assign freeing[gi] = (done_state[gi] & retained_reg & (pin_reg == {PIN_W{1'b0}}) & ~freeze) |
          ((state_reg == ST_MERGE) & merge & ~merge_keep) | flush_drop;
      assign merging[gi] = (state_reg == ST_MERGE);
      assign failed[gi] = failed_reg;
      assign report[gi] = report_reg & ~merge;
      assign read_back[gi] = read_rollback & ~give_up;
      assign write_back[gi] = write_rollback;

      // Write after write in age order, write after read once every older
      // read of the line is delivered, merge read once no older write lives.
      assign write_ok[gi] = (state_reg == ST_PEND) & war_clear_reg &
          (~has_pred_reg | done_state[pred_reg[IDX_W-1:0]]);
      assign rmw_ok[gi] = (state_reg == ST_RMW) & ~has_pred_reg;
      assign dram[gi] = write_ok[gi] | rmw_ok[gi];
      assign late[gi] = dram[gi] & aged[gi];
      assign urgent[gi] = urgent_reg;
      assign in_direction[gi] = write_ok[gi] | ~write_mode;
      assign reserving[gi] = late[gi] & ~hit_now[gi] & (write_mode ? write_ok[gi] : rmw_ok[gi]);
      assign early_hit[gi] = ~behind_reg & late[gi] & hit_now[gi] &
          (write_mode ? write_ok[gi] : rmw_ok[gi]);
      assign hit_now[gi] = hit_reg & open;
      assign allocating[gi] = alloc;
      assign ins_same[gi] = (bank == ins_bank);

      assign cas_req[gi] = hit_now[gi] & ~inflight & ~reserve_block &
          ~(bank_spent[bank] & behind_reg) &
          ((write_ok[gi] & write_enable & cas_wr_bank_ok[bank]) |
           (rmw_ok[gi] & rmw_enable & cas_rd_bank_ok[bank]));
      assign act_req[gi] = dram[gi] & ~open & act_bank_ok[bank] & ~reserve_block;
      assign pre_req[gi] = dram[gi] & open & ~hit_reg & pre_bank_ok[bank];
      assign hit_pending[gi] = dram[gi] & hit_now[gi] & ~inflight;
      assign miss_pending[gi] = dram[gi] & ~hit_now[gi];
      assign line_match[gi] = ins_check & live[gi] & ~freeing[gi] & line_equal;
      assign free_next[gi] = ~live[gi] | freeing[gi];

      assign bank_flat[gi*BANK_W+:BANK_W] = bank;
      assign rank_flat[gi] = rank_reg;
      assign bg_flat[gi*`SCD_BG_W+:`SCD_BG_W] = bg_reg;
      assign ba_flat[gi*`SCD_BA_W+:`SCD_BA_W] = ba_reg;
      assign row_flat[gi*`SCD_ROW_W+:`SCD_ROW_W] = row_reg;
      assign col_flat[gi*`SCD_COL_W+:`SCD_COL_W] = col_reg;

      // state
      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg    <= ST_FREE;
          urgent_reg   <= 1'b0;
          has_pred_reg <= 1'b0;
          retained_reg <= 1'b0;
          dm_reg       <= 1'b0;
        end else if (alloc) begin
          dm_reg       <= ins_dm;
          state_reg    <= (ins_full | ins_dm) ? ST_PEND : ST_RMW;
          urgent_reg   <= ins_urgent;
          has_pred_reg <= match_any;
          retained_reg <= 1'b0;
        end else begin
          case (state_reg)
            ST_RMW:  if (issue) state_reg <= ST_MERGE;
            ST_MERGE: begin
              if (merge) state_reg <= merge_keep ? ST_PEND : ST_FREE;
              else if (read_rollback && !give_up) state_reg <= ST_RMW;
            end
            ST_PEND: if (issue) state_reg <= ST_DONE;
            ST_DONE: begin
              if (freeing[gi]) state_reg <= ST_FREE;
              else if (write_rollback) state_reg <= ST_PEND;
            end
            default: state_reg <= state_reg;
          endcase
          if (flush_drop && !issue) state_reg <= ST_FREE;
          if (done_state[gi] && window_done) retained_reg <= 1'b1;
          if (issue || write_rollback) retained_reg <= 1'b0;
          if (has_pred_reg && freeing[pred_reg[IDX_W-1:0]]) has_pred_reg <= 1'b0;
        end
      end

      // issue time and read failures
      always @(posedge clk) begin
        if (!rst_n || alloc) begin
          stale_reg  <= 1'b0;
          retry_reg  <= {RETRY_W{1'b0}};
          failed_reg <= 1'b0;
          report_reg <= 1'b0;
        end else begin
          if (issue) begin
            stamp_reg <= issue_time;
            stale_reg <= 1'b0;
          end else if (elapsed[`SCD_TIME_W-1] && !freeze) begin
            stale_reg <= 1'b1;
          end
          if (flush_fail) begin
            failed_reg <= 1'b1;
            report_reg <= 1'b1;
          end else if (read_rollback) begin
            retry_reg <= retry_next;
            if (give_up) begin
              failed_reg <= 1'b1;
              report_reg <= 1'b1;
            end
          end else if (fail_clear && (fail_clear_index == ENTRY_ID)) begin
            report_reg <= 1'b0;
          end
          // A flushed merge read whose data still arrives merges with it.
          // Its failure is not reported, or the data path drops the report.
          if (merge) begin
            failed_reg <= 1'b0;
            report_reg <= 1'b0;
          end
        end
      end

      // forwards pinning this entry
      always @(posedge clk) begin
        if (!rst_n || alloc) pin_reg <= {PIN_W{1'b0}};
        else if (pin_up && !pin_down) pin_reg <= pin_reg + {{(PIN_W - 1) {1'b0}}, 1'b1};
        else if (pin_down && !pin_up) pin_reg <= pin_reg - {{(PIN_W - 1) {1'b0}}, 1'b1};
      end

      // older undelivered reads of the line; a column clears on reuse
      always @(posedge clk) begin
        if (!rst_n) begin
          war_reg       <= {RD_ENTRIES{1'b0}};
          war_clear_reg <= 1'b0;
        end else if (alloc) begin
          war_reg       <= rd_match;
          war_clear_reg <= 1'b0;
        end else begin
          if (rd_alloc) war_reg[rd_alloc_index[RD_IDX_W-1:0]] <= 1'b0;
          war_clear_reg <= ~|(war_reg & rd_undelivered);
        end
      end

      always @(posedge clk) begin
        if (!rst_n) hit_reg <= 1'b0;
        else hit_reg <= hit_next;
      end

      // an older late miss of the bus direction waits for the bank
      always @(posedge clk) begin
        if (!rst_n) behind_reg <= 1'b0;
        else if (alloc) behind_reg <= 1'b1;
        else
          behind_reg <= |(older[gi*ENTRIES+:ENTRIES] & same_bank[gi*ENTRIES+:ENTRIES] & reserving) |
              other_late_miss[bank];
      end

      // request fields
      always @(posedge clk) begin
        if (alloc) begin
          rank_reg <= ins_rank;
          bg_reg   <= ins_bg;
          ba_reg   <= ins_ba;
          row_reg  <= ins_row;
          col_reg  <= ins_col;
          pred_reg <= match_index;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Same-bank pairs, as in the read queue
  // ==========================================================================
  genvar gj;
  generate
    for (gi = 0; gi < ENTRIES; gi = gi + 1) begin : g_pair_row
      assign same_bank[gi*ENTRIES+gi] = 1'b0;
      for (gj = 0; gj < gi; gj = gj + 1) begin : g_pair
        reg same_reg;
        always @(posedge clk) begin
          if (allocating[gi]) same_reg <= ins_same[gj];
          else if (allocating[gj]) same_reg <= ins_same[gi];
        end
        assign same_bank[gi*ENTRIES+gj] = same_reg;
        assign same_bank[gj*ENTRIES+gi] = same_reg;
      end
    end
  endgenerate

  // ==========================================================================
  // Age order and pickers
  // ==========================================================================
  scd_sched_age #(
      .ENTRIES(ENTRIES)
  ) u_age (
      .clk        (clk),
      .rst_n      (rst_n),
      .age_cap    (age_cap),
      .alloc_valid(ins_valid),
      .alloc_index(ins_index),
      .older      (older),
      .aged       (aged)
  );

  wire [ENTRIES-1:0] cas_grant;
  wire [ENTRIES-1:0] act_grant;
  wire [ENTRIES-1:0] pre_grant;
  wire [ENTRIES-1:0] match_grant;
  /* verilator lint_off UNUSEDSIGNAL */  // fields come from the grant vector
  wire [        1:0] match_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // A late miss of the bus direction ranks first for an activate, so that
  // the pick across the queues can give it the slot.
  scd_sched_queue_pick #(
      .ENTRIES(ENTRIES)
  ) u_pick (
      .late           (late),
      .urgent         (urgent),
      .queue_preferred(queue_preferred),
      .older          (older),
      .cas_req        (cas_req),
      .cas_level2     (urgent & in_direction),
      .cas_level1     (in_direction),
      .cas_grant      (cas_grant),
      .cas_found      (cas_found),
      .cas_level      (cas_level),
      .cas_index      (cas_index),
      .act_req        (act_req),
      .act_late       (reserving),
      .act_grant      (act_grant),
      .act_found      (act_found),
      .act_late_found (act_late_found),
      .pre_req        (pre_req),
      .pre_grant      (pre_grant),
      .pre_found      (pre_found),
      .pre_level      (pre_level)
  );

  // youngest live write of the inserted line
  scd_sched_pick #(
      .ENTRIES (ENTRIES),
      .YOUNGEST(1)
  ) u_match_pick (
      .request(line_match),
      .level3 ({ENTRIES{1'b0}}),
      .level2 ({ENTRIES{1'b0}}),
      .level1 ({ENTRIES{1'b0}}),
      .older  (older),
      .grant  (match_grant),
      .found  (match_any),
      .level  (match_level),
      .index  (match_index)
  );

  // A DM partial write never holds a whole line, so it is no forwarding source
  assign match_dm = |(match_grant & dm_entry);

  // ==========================================================================
  // Picked entry fields
  // ==========================================================================
  integer k;
  always @* begin
    cas_write = 1'b0;
    cas_rank  = 1'b0;
    cas_bg    = {`SCD_BG_W{1'b0}};
    cas_ba    = {`SCD_BA_W{1'b0}};
    cas_col   = {`SCD_COL_W{1'b0}};
    cas_bank  = {BANK_W{1'b0}};
    act_rank  = 1'b0;
    act_bg    = {`SCD_BG_W{1'b0}};
    act_ba    = {`SCD_BA_W{1'b0}};
    act_row   = {`SCD_ROW_W{1'b0}};
    act_bank  = {BANK_W{1'b0}};
    pre_bank  = {BANK_W{1'b0}};
    for (k = 0; k < ENTRIES; k = k + 1) begin
      cas_write = cas_write | (cas_grant[k] & write_ok[k]);
      cas_rank  = cas_rank | (cas_grant[k] & rank_flat[k]);
      cas_bg    = cas_bg | ({`SCD_BG_W{cas_grant[k]}} & bg_flat[k*`SCD_BG_W+:`SCD_BG_W]);
      cas_ba    = cas_ba | ({`SCD_BA_W{cas_grant[k]}} & ba_flat[k*`SCD_BA_W+:`SCD_BA_W]);
      cas_col   = cas_col | ({`SCD_COL_W{cas_grant[k]}} & col_flat[k*`SCD_COL_W+:`SCD_COL_W]);
      cas_bank  = cas_bank | ({BANK_W{cas_grant[k]}} & bank_flat[k*BANK_W+:BANK_W]);
      act_rank  = act_rank | (act_grant[k] & rank_flat[k]);
      act_bg    = act_bg | ({`SCD_BG_W{act_grant[k]}} & bg_flat[k*`SCD_BG_W+:`SCD_BG_W]);
      act_ba    = act_ba | ({`SCD_BA_W{act_grant[k]}} & ba_flat[k*`SCD_BA_W+:`SCD_BA_W]);
      act_row   = act_row | ({`SCD_ROW_W{act_grant[k]}} & row_flat[k*`SCD_ROW_W+:`SCD_ROW_W]);
      act_bank  = act_bank | ({BANK_W{act_grant[k]}} & bank_flat[k*BANK_W+:BANK_W]);
      pre_bank  = pre_bank | ({BANK_W{pre_grant[k]}} & bank_flat[k*BANK_W+:BANK_W]);
    end
  end

  // ==========================================================================
  // Bank summaries, counts, failed merge reads and free pick
  // ==========================================================================
  wire [ENTRIES-1:0] cas_issue_one_hot;
  wire               write_issue = cas_issue & |(cas_issue_one_hot & full & ~done_state);

  generate
    for (gi = 0; gi < ENTRIES; gi = gi + 1) begin : g_issue
      localparam [`SCD_IDX_W-1:0] ISSUE_ID = gi;
      assign cas_issue_one_hot[gi] = (cas_issue_index == ISSUE_ID);
    end
  endgenerate

  scd_sched_wrq_sum #(
      .RANKS  (RANKS),
      .ENTRIES(ENTRIES),
      .BANKS  (BANKS),
      .BANK_W (BANK_W),
      .COUNT_W(COUNT_W),
      .MERGE_W(MERGE_W)
  ) u_sum (
      .clk            (clk),
      .rst_n          (rst_n),
      .bank_flat      (bank_flat),
      .rank_flat      (rank_flat),
      .live           (live),
      .waiting        (waiting),
      .write_ok       (write_ok),
      .rmw_ok         (rmw_ok),
      .late           (late),
      .hit_now        (hit_now),
      .hit_pending    (hit_pending),
      .miss_pending   (miss_pending),
      .reserving      (reserving),
      .early_hit      (early_hit),
      .free_next      (free_next),
      .read_back      (read_back),
      .write_back     (write_back),
      .report         (report),
      .ins_valid      (ins_valid),
      .write_issue    (write_issue),
      .dropped        (waiting & freeing),
      .bank_hit       (bank_hit),
      .bank_hit2      (bank_hit2),
      .bank_miss      (bank_miss),
      .bank_late_miss (bank_late_miss),
      .bank_late_hit  (bank_late_hit),
      .bank_early_hit (bank_early_hit),
      .write_ready_any(write_ready_any),
      .write_any      (write_any),
      .write_late_any (write_late_any),
      .rmw_any        (rmw_any),
      .rmw_late_any   (rmw_late_any),
      .live_any       (live_any),
      .rank_pending   (rank_pending),
      .pending_count  (pending_count),
      .merge_back     (merge_back),
      .fail_any       (fail_any),
      .fail_index     (fail_index),
      .free_ge1       (free_ge1),
      .free_ge2       (free_ge2),
      .free_index     (free_index)
  );

endmodule
