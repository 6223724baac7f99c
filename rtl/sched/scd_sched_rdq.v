// ============================================================================
// scd_sched_rdq.v : read queue entries and pickers
// ============================================================================
`include "scd_defs.vh"

module scd_sched_rdq #(
    parameter RANKS           = 2,
    parameter BANKS_PER_GROUP = 4,
    parameter ENTRIES         = 64,
    parameter WR_ENTRIES      = 48,
    parameter BANKS           = RANKS * `SCD_BANK_GROUPS * BANKS_PER_GROUP,
    parameter BANK_W          = $clog2(BANKS),
    parameter RETRY_W         = 4,
    parameter PORTS           = `SCD_PORTS,
    parameter HELD_W          = $clog2(ENTRIES + 1)
) (
    input wire clk,
    input wire rst_n,

    // insert
    input  wire                       ins_valid,
    input  wire                       ins_check,
    input  wire [     `SCD_IDX_W-1:0] ins_index,
    input  wire                       ins_rank,
    input  wire [      `SCD_BG_W-1:0] ins_bg,
    input  wire [      `SCD_BA_W-1:0] ins_ba,
    input  wire [     `SCD_ROW_W-1:0] ins_row,
    input  wire [     `SCD_COL_W-1:0] ins_col,
    input  wire                       ins_urgent,
    input  wire [`SCD_REQ_PORT_W-1:0] ins_port,
    input  wire                       ins_hit,
    input  wire                       ins_has_src,
    input  wire [     `SCD_IDX_W-1:0] ins_src,
    output wire [        ENTRIES-1:0] line_match,

    // row state
    input wire                  act_set,
    input wire [    BANK_W-1:0] act_set_bank,
    input wire [`SCD_ROW_W-1:0] act_set_row,
    input wire [     BANKS-1:0] bank_clear,
    input wire [     BANKS-1:0] bank_open,

    // permissions
    input wire [                  BANKS-1:0] cas_bank_ok,
    input wire [                  BANKS-1:0] act_bank_ok,
    input wire [                  BANKS-1:0] pre_bank_ok,
    input wire [                  BANKS-1:0] bank_reserved,
    input wire [                  BANKS-1:0] bank_spent,
    input wire [                  BANKS-1:0] other_late_miss,
    input wire                               cas_enable,
    input wire                               queue_preferred,
    input wire [                       15:0] age_cap,
    input wire [PORTS*`SCD_ARB_WEIGHT_W-1:0] weight,

    // candidates in flight
    input wire                  cas_shown,
    input wire [`SCD_IDX_W-1:0] cas_shown_index,
    input wire                  fwd_shown,
    input wire [`SCD_IDX_W-1:0] fwd_shown_index,

    // events
    input wire                  cas_issue,
    input wire [`SCD_IDX_W-1:0] cas_issue_index,
    input wire                  fwd_issue,
    input wire [`SCD_IDX_W-1:0] fwd_issue_index,
    input wire                  done_valid,
    input wire [`SCD_IDX_W-1:0] done_index,
    input wire [WR_ENTRIES-1:0] wr_full,
    input wire [WR_ENTRIES-1:0] wr_freeing,

    // rollback and failures
    input  wire [`SCD_TIME_W-1:0] now,
    input  wire [`SCD_TIME_W-1:0] issue_time,
    input  wire                   freeze,
    input  wire                   rb_valid,
    input  wire                   rb_all,
    input  wire [`SCD_TIME_W-1:0] rb_since,
    input  wire                   rb_count,
    input  wire [ `SCD_IDX_W-1:0] rb_count_index,
    input  wire [    RETRY_W-1:0] retry_limit,
    input  wire                   fail_clear,
    input  wire [ `SCD_IDX_W-1:0] fail_clear_index,
    input  wire                   flush,
    output wire                   fail_any,
    output wire [ `SCD_IDX_W-1:0] fail_index,
    output wire [    ENTRIES-1:0] failed,

    // column pick
    output wire                  cas_found,
    output wire [           1:0] cas_level,
    output wire [`SCD_IDX_W-1:0] cas_index,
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

    // forward pick
    output wire                  fwd_found,
    output wire [`SCD_IDX_W-1:0] fwd_index,
    output reg  [`SCD_IDX_W-1:0] fwd_src,

    // bank summaries
    output wire [BANKS-1:0] bank_hit,
    output wire [BANKS-1:0] bank_hit2,
    output wire [BANKS-1:0] bank_miss,
    output wire [BANKS-1:0] bank_late_miss,
    output wire [BANKS-1:0] bank_late_hit,
    output wire [BANKS-1:0] bank_early_hit,

    // status
    output wire                    ready_any,
    output wire                    dram_any,
    output wire                    late_any,
    output wire                    live_any,
    output wire [       RANKS-1:0] rank_pending,
    output wire [     ENTRIES-1:0] undelivered,
    output reg                     free_ge1,
    output reg                     free_ge2,
    output reg  [  `SCD_IDX_W-1:0] free_index,
    output wire [PORTS*HELD_W-1:0] held
);

  // ==========================================================================
  // Encodings
  // ==========================================================================
  localparam BA_BITS = $clog2(BANKS_PER_GROUP);
  localparam WR_IDX_W = $clog2(WR_ENTRIES);

  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_PEND = 2'd1;
  localparam [1:0] ST_ISSUED = 2'd2;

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
  wire [ENTRIES*`SCD_IDX_W-1:0] src_flat;

  wire [           ENTRIES-1:0] live;
  wire [           ENTRIES-1:0] pend;
  wire [           ENTRIES-1:0] dram;
  wire [           ENTRIES-1:0] aged;
  wire [           ENTRIES-1:0] late;
  wire [           ENTRIES-1:0] late_miss;
  wire [           ENTRIES-1:0] behind;
  wire [           ENTRIES-1:0] urgent;
  wire [           ENTRIES-1:0] hit_now;
  wire [           ENTRIES-1:0] cas_req;
  wire [           ENTRIES-1:0] act_req;
  wire [           ENTRIES-1:0] pre_req;
  wire [           ENTRIES-1:0] fwd_req;
  wire [           ENTRIES-1:0] hit_pending;
  wire [           ENTRIES-1:0] miss_pending;
  wire [           ENTRIES-1:0] free_next;
  wire [           ENTRIES-1:0] forwarded;
  wire [           ENTRIES-1:0] report;
  wire [           ENTRIES-1:0] freeing;
  wire [           ENTRIES-1:0] issuing;
  wire [           ENTRIES-1:0] prefer;
  wire [     ENTRIES*PORTS-1:0] port_hot;
  wire [             PORTS-1:0] prefer_port;
  wire [           ENTRIES-1:0] allocating;
  wire [           ENTRIES-1:0] ins_same;
  wire [   ENTRIES*ENTRIES-1:0] same_bank;
  wire [   ENTRIES*ENTRIES-1:0] older;

  genvar gi;
  genvar gp;
  generate
    for (gi = 0; gi < ENTRIES; gi = gi + 1) begin : g_entry
      localparam [`SCD_IDX_W-1:0] ENTRY_ID = gi;

      reg [1:0] state_reg;
      reg [`SCD_REQ_PORT_W-1:0] port_reg;
      reg rank_reg;
      reg [`SCD_BG_W-1:0] bg_reg;
      reg [`SCD_BA_W-1:0] ba_reg;
      reg [`SCD_ROW_W-1:0] row_reg;
      reg [`SCD_COL_W-1:0] col_reg;
      reg urgent_reg;
      reg hit_reg;
      reg has_src_reg;
      reg [`SCD_IDX_W-1:0] src_reg;
      reg [`SCD_TIME_W-1:0] stamp_reg;
      reg stale_reg;
      reg forwarded_reg;
      reg [RETRY_W-1:0] retry_reg;
      reg failed_reg;
      reg report_reg;
      reg behind_reg;

      wire [BANK_W-1:0] bank = bank_of(rank_reg, bg_reg, ba_reg);
      wire alloc = ins_valid & (ins_index == ENTRY_ID);
      wire done = done_valid & (done_index == ENTRY_ID);
      wire open = bank_open[bank];
      wire inflight = cas_shown & (cas_shown_index == ENTRY_ID);
      wire reserve_block = bank_reserved[bank] & ~late[gi];
      wire cas_issued = cas_issue & (cas_issue_index == ENTRY_ID);
      wire fwd_issued = fwd_issue & (fwd_issue_index == ENTRY_ID);
      // Rollback of an undelivered DRAM read, wrap-safe against rb_since.
      // The stale mark waits while placement is frozen. The bound lies at
      // most one window before the freeze, so a read of the window is still
      // fresh at the rollback however long the freeze lasts.
      /* verilator lint_off UNUSEDSIGNAL */  // only the sign bits are used
      wire [`SCD_TIME_W-1:0] elapsed = now - stamp_reg;
      wire [`SCD_TIME_W-1:0] since_gap = stamp_reg - rb_since;
      /* verilator lint_on UNUSEDSIGNAL */
      wire in_window = rb_all | (~stale_reg & ~since_gap[`SCD_TIME_W-1]);
      wire rollback = rb_valid & (state_reg == ST_ISSUED) & ~done & ~forwarded_reg & ~failed_reg &
          in_window;
      wire charged = rb_count & (rb_count_index == ENTRY_ID);
      // A flush ends every read that has no forward to wait for.
      wire flush_end = flush & (state_reg != ST_FREE) & ~failed_reg & ~forwarded_reg &
          ~has_src_reg & ~done & ~cas_issued & ~fwd_issued;
      wire [RETRY_W-1:0] retry_next = retry_reg + {{(RETRY_W - 1) {1'b0}}, charged};
      wire give_up = charged & (retry_next >= retry_limit);

      // row hit next state, the new entry starting from the open-row table
      wire [BANK_W-1:0] hit_bank = alloc ? ins_bank : bank;
      wire [`SCD_ROW_W-1:0] hit_row = alloc ? ins_row : row_reg;
      wire hit_base = alloc ? ins_hit : hit_reg;
      wire hit_next = (act_set & (act_set_bank == hit_bank)) ? (act_set_row == hit_row) :
          bank_clear[hit_bank] ? 1'b0 : hit_base;

      wire line_equal = ({rank_reg, bg_reg, ba_reg, row_reg, col_reg} ==
                         {ins_rank, ins_bg, ins_ba, ins_row, ins_col});

      assign live[gi] = (state_reg != ST_FREE);
      assign pend[gi] = (state_reg == ST_PEND);
      assign dram[gi] = pend[gi] & ~has_src_reg;
      assign late[gi] = dram[gi] & aged[gi];
      assign late_miss[gi] = late[gi] & ~hit_now[gi];
      assign behind[gi] = behind_reg;
      assign urgent[gi] = urgent_reg;
      assign hit_now[gi] = hit_reg & open;
      assign allocating[gi] = alloc;
      assign ins_same[gi] = (bank == ins_bank);

      assign cas_req[gi]      = dram[gi] & hit_now[gi] & cas_bank_ok[bank] & ~inflight &
          cas_enable & ~reserve_block & ~(bank_spent[bank] & behind_reg);
      assign act_req[gi] = dram[gi] & ~open & act_bank_ok[bank] & ~reserve_block;
      assign pre_req[gi] = dram[gi] & open & ~hit_reg & pre_bank_ok[bank];
      assign fwd_req[gi]      = pend[gi] & has_src_reg & wr_full[src_reg[WR_IDX_W-1:0]] &
          ~(fwd_shown & (fwd_shown_index == ENTRY_ID));
      assign hit_pending[gi] = dram[gi] & hit_now[gi] & ~inflight;
      assign miss_pending[gi] = dram[gi] & ~hit_now[gi];
      assign line_match[gi] = ins_check & live[gi] & ~done & line_equal;
      assign free_next[gi] = ((state_reg == ST_FREE) & ~alloc) | ((state_reg == ST_ISSUED) & done);
      assign forwarded[gi] = forwarded_reg;
      assign failed[gi] = failed_reg;
      assign report[gi] = report_reg & ~done;
      assign freeing[gi] = (state_reg == ST_ISSUED) & done;
      assign issuing[gi] = (state_reg == ST_PEND) & cas_issued;
      assign prefer[gi] = |(port_hot[gi*PORTS+:PORTS] & prefer_port);

      for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_port
        assign port_hot[gi*PORTS+gp] = (port_reg == gp);
      end

      assign bank_flat[gi*BANK_W+:BANK_W] = bank;
      assign rank_flat[gi] = rank_reg;
      assign bg_flat[gi*`SCD_BG_W+:`SCD_BG_W] = bg_reg;
      assign ba_flat[gi*`SCD_BA_W+:`SCD_BA_W] = ba_reg;
      assign row_flat[gi*`SCD_ROW_W+:`SCD_ROW_W] = row_reg;
      assign col_flat[gi*`SCD_COL_W+:`SCD_COL_W] = col_reg;
      assign src_flat[gi*`SCD_IDX_W+:`SCD_IDX_W] = src_reg;

      // state
      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg   <= ST_FREE;
          port_reg    <= {`SCD_REQ_PORT_W{1'b0}};
          urgent_reg  <= 1'b0;
          has_src_reg <= 1'b0;
        end else if (alloc) begin
          state_reg   <= ST_PEND;
          port_reg    <= ins_port;
          urgent_reg  <= ins_urgent;
          has_src_reg <= ins_has_src;
        end else begin
          if ((state_reg == ST_PEND) && (cas_issued || fwd_issued)) state_reg <= ST_ISSUED;
          else if ((state_reg == ST_ISSUED) && done) state_reg <= ST_FREE;
          else if (flush_end) state_reg <= ST_ISSUED;
          else if (rollback && !give_up) state_reg <= ST_PEND;
          if (has_src_reg && wr_freeing[src_reg[WR_IDX_W-1:0]]) has_src_reg <= 1'b0;
        end
      end

      // issue time and failures
      always @(posedge clk) begin
        if (!rst_n || alloc) begin
          stale_reg     <= 1'b0;
          forwarded_reg <= 1'b0;
          retry_reg     <= {RETRY_W{1'b0}};
          failed_reg    <= 1'b0;
          report_reg    <= 1'b0;
        end else begin
          if (cas_issued) begin
            stamp_reg <= issue_time;
            stale_reg <= 1'b0;
          end else if (elapsed[`SCD_TIME_W-1] && !freeze) begin
            stale_reg <= 1'b1;
          end
          if (fwd_issued) forwarded_reg <= 1'b1;
          if (flush_end) begin
            failed_reg <= 1'b1;
            report_reg <= 1'b1;
          end else if (rollback) begin
            retry_reg <= retry_next;
            if (give_up) begin
              failed_reg <= 1'b1;
              report_reg <= 1'b1;
            end
          end else if (fail_clear && (fail_clear_index == ENTRY_ID)) begin
            report_reg <= 1'b0;
          end
          // A flushed read whose data still arrives completes with it. Its
          // failure is not reported, or the data path drops the report.
          if (done) begin
            failed_reg <= 1'b0;
            report_reg <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) hit_reg <= 1'b0;
        else hit_reg <= hit_next;
      end

      // An older late miss waits for the bank. Every live entry is older
      // than a new one, so the mark starts set.
      always @(posedge clk) begin
        if (!rst_n) behind_reg <= 1'b0;
        else if (alloc) behind_reg <= 1'b1;
        else
          behind_reg <= |(older[gi*ENTRIES+:ENTRIES] & same_bank[gi*ENTRIES+:ENTRIES] & late_miss) |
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
          src_reg  <= ins_src;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Same-bank pairs
  // ==========================================================================
  // One register per pair of entries, loaded at the insert of either
  // entry. Bits that name a free entry are stale and masked by late_miss.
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

  // A forwarded read is never rolled back, so it no longer holds a younger
  // write of its line. A DRAM read holds it until its data is delivered.
  assign undelivered = live & ~forwarded;

  // ==========================================================================
  // Failed reads, one reported per clock
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire fail_two;
  /* verilator lint_on UNUSEDSIGNAL */

  scd_sched_first #(
      .WIDTH  (ENTRIES),
      .INDEX_W(`SCD_IDX_W)
  ) u_fail (
      .flag (report),
      .any  (fail_any),
      .two  (fail_two),
      .index(fail_index)
  );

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
  wire [ENTRIES-1:0] fwd_grant;
  /* verilator lint_off UNUSEDSIGNAL */  // fields come from the grant vector
  wire [        1:0] fwd_level;
  /* verilator lint_on UNUSEDSIGNAL */

  scd_sched_rdq_pick #(
      .ENTRIES(ENTRIES)
  ) u_pick (
      .late           (late),
      .urgent         (urgent),
      .prefer         (prefer),
      .queue_preferred(queue_preferred),
      .older          (older),
      .cas_req        (cas_req),
      .cas_grant      (cas_grant),
      .cas_found      (cas_found),
      .cas_level      (cas_level),
      .cas_index      (cas_index),
      .act_req        (act_req),
      .act_grant      (act_grant),
      .act_found      (act_found),
      .act_late_found (act_late_found),
      .pre_req        (pre_req),
      .pre_grant      (pre_grant),
      .pre_found      (pre_found),
      .pre_level      (pre_level)
  );

  scd_sched_pick #(
      .ENTRIES (ENTRIES),
      .YOUNGEST(0)
  ) u_fwd_pick (
      .request(fwd_req),
      .level3 ({ENTRIES{1'b0}}),
      .level2 ({ENTRIES{1'b0}}),
      .level1 ({ENTRIES{1'b0}}),
      .older  (older),
      .grant  (fwd_grant),
      .found  (fwd_found),
      .level  (fwd_level),
      .index  (fwd_index)
  );

  // ==========================================================================
  // Picked entry fields
  // ==========================================================================
  integer k;
  always @* begin
    cas_rank = 1'b0;
    cas_bg   = {`SCD_BG_W{1'b0}};
    cas_ba   = {`SCD_BA_W{1'b0}};
    cas_col  = {`SCD_COL_W{1'b0}};
    cas_bank = {BANK_W{1'b0}};
    act_rank = 1'b0;
    act_bg   = {`SCD_BG_W{1'b0}};
    act_ba   = {`SCD_BA_W{1'b0}};
    act_row  = {`SCD_ROW_W{1'b0}};
    act_bank = {BANK_W{1'b0}};
    pre_bank = {BANK_W{1'b0}};
    fwd_src  = {`SCD_IDX_W{1'b0}};
    for (k = 0; k < ENTRIES; k = k + 1) begin
      cas_rank = cas_rank | (cas_grant[k] & rank_flat[k]);
      cas_bg   = cas_bg | ({`SCD_BG_W{cas_grant[k]}} & bg_flat[k*`SCD_BG_W+:`SCD_BG_W]);
      cas_ba   = cas_ba | ({`SCD_BA_W{cas_grant[k]}} & ba_flat[k*`SCD_BA_W+:`SCD_BA_W]);
      cas_col  = cas_col | ({`SCD_COL_W{cas_grant[k]}} & col_flat[k*`SCD_COL_W+:`SCD_COL_W]);
      cas_bank = cas_bank | ({BANK_W{cas_grant[k]}} & bank_flat[k*BANK_W+:BANK_W]);
      act_rank = act_rank | (act_grant[k] & rank_flat[k]);
      act_bg   = act_bg | ({`SCD_BG_W{act_grant[k]}} & bg_flat[k*`SCD_BG_W+:`SCD_BG_W]);
      act_ba   = act_ba | ({`SCD_BA_W{act_grant[k]}} & ba_flat[k*`SCD_BA_W+:`SCD_BA_W]);
      act_row  = act_row | ({`SCD_ROW_W{act_grant[k]}} & row_flat[k*`SCD_ROW_W+:`SCD_ROW_W]);
      act_bank = act_bank | ({BANK_W{act_grant[k]}} & bank_flat[k*BANK_W+:BANK_W]);
      pre_bank = pre_bank | ({BANK_W{pre_grant[k]}} & bank_flat[k*BANK_W+:BANK_W]);
      fwd_src  = fwd_src | ({`SCD_IDX_W{fwd_grant[k]}} & src_flat[k*`SCD_IDX_W+:`SCD_IDX_W]);
    end
  end

  // ==========================================================================
  // Port shares
  // ==========================================================================
  reg [PORTS-1:0] alloc_port;
  reg [PORTS-1:0] free_port;
  reg [PORTS-1:0] issue_port;
  integer q;

  always @* begin
    for (q = 0; q < PORTS; q = q + 1) begin
      alloc_port[q] = ins_valid & (ins_port == q[`SCD_REQ_PORT_W-1:0]);
      free_port[q]  = 1'b0;
      issue_port[q] = 1'b0;
    end
    for (k = 0; k < ENTRIES; k = k + 1) begin
      free_port  = free_port | ({PORTS{freeing[k]}} & port_hot[k*PORTS+:PORTS]);
      issue_port = issue_port | ({PORTS{issuing[k]}} & port_hot[k*PORTS+:PORTS]);
    end
  end

  scd_sched_share #(
      .PORTS   (PORTS),
      .WEIGHT_W(`SCD_ARB_WEIGHT_W),
      .HELD_W  (HELD_W)
  ) u_share (
      .clk       (clk),
      .rst_n     (rst_n),
      .weight    (weight),
      .alloc_port(alloc_port),
      .free_port (free_port),
      .issue_port(issue_port),
      .held      (held),
      .prefer_reg(prefer_port)
  );

  // ==========================================================================
  // Bank summaries
  // ==========================================================================
  scd_sched_queue_banks #(
      .ENTRIES(ENTRIES),
      .BANKS  (BANKS),
      .BANK_W (BANK_W)
  ) u_banks (
      .bank_flat     (bank_flat),
      .hit_pending   (hit_pending),
      .miss_pending  (miss_pending),
      .late_miss     (late_miss),
      .late_hit      (late & hit_now),
      .early_hit     (late & hit_now & ~behind),
      .bank_hit      (bank_hit),
      .bank_hit2     (bank_hit2),
      .bank_miss     (bank_miss),
      .bank_late_miss(bank_late_miss),
      .bank_late_hit (bank_late_hit),
      .bank_early_hit(bank_early_hit)
  );

  // ==========================================================================
  // Status
  // ==========================================================================
  assign ready_any = |(dram & hit_now);
  assign dram_any  = |dram;
  assign late_any  = |late;
  assign live_any  = |live;

  genvar gr;
  generate
    for (gr = 0; gr < RANKS; gr = gr + 1) begin : g_rank
      localparam RANK_ID = gr;
      assign rank_pending[gr] = |(pend & ((RANK_ID == 1) ? rank_flat : ~rank_flat));
    end
  endgenerate

  // ==========================================================================
  // Free entry, registered for the arbiter
  // ==========================================================================
  wire                  free_any;
  wire                  free_two;
  wire [`SCD_IDX_W-1:0] free_first;

  scd_sched_first #(
      .WIDTH  (ENTRIES),
      .INDEX_W(`SCD_IDX_W)
  ) u_free (
      .flag (free_next),
      .any  (free_any),
      .two  (free_two),
      .index(free_first)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      free_ge1   <= 1'b0;
      free_ge2   <= 1'b0;
      free_index <= {`SCD_IDX_W{1'b0}};
    end else begin
      free_ge1   <= free_any;
      free_ge2   <= free_two;
      free_index <= free_first;
    end
  end

endmodule
