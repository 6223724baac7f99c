// ============================================================================
// scd_sched_order_rules.sv : scheduler pick, line order and age rules
// ============================================================================
`include "scd_defs.vh"

module scd_sched_order_rules #(
    parameter RD_ENTRIES = 64,
    parameter WR_ENTRIES = 48,
    parameter SLACK      = 2048,
    parameter WAIT_W     = 20
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [        `SCD_CFG_SCH_W-1:0] cfg_sched,
    input  logic [        `SCD_CFG_ERR_W-1:0] cfg_err,
    input  logic                              s_ins_valid,
    input  logic                              s_ins_write,
    input  logic                              s_ins_rank,
    input  logic [             `SCD_BG_W-1:0] s_ins_bg,
    input  logic [             `SCD_BA_W-1:0] s_ins_ba,
    input  logic [            `SCD_ROW_W-1:0] s_ins_row,
    input  logic [            `SCD_COL_W-1:0] s_ins_col,
    input  logic                              s_ins_full,
    input  logic                              s_ins_scrub,
    input  logic [           `SCD_FEAT_W-1:0] cfg_feat,
    input  logic [            `SCD_IDX_W-1:0] rd_free_idx,
    input  logic [            `SCD_IDX_W-1:0] wr_free_idx,
    input  logic [                       1:0] rank_hold,
    input  logic [                       1:0] mode_hold,
    input  logic                              m_cas_valid,
    input  logic                              m_cas_write,
    input  logic [            `SCD_TAG_W-1:0] m_cas_tag,
    input  logic                              m_cas_rank,
    input  logic                              cas_accept,
    input  logic                              m_act_valid,
    input  logic                              m_act_rank,
    input  logic                              act_accept,
    input  logic                              m_pre_valid,
    input  logic                              m_pre_rank,
    input  logic                              pre_accept,
    input  logic [           `SCD_PHASES-1:0] slot_valid,
    input  logic [`SCD_PHASES*`SCD_CMD_W-1:0] slot_cmd,
    input  logic [`SCD_PHASES*`SCD_SRC_W-1:0] slot_src,
    input  logic [`SCD_PHASES*`SCD_TAG_W-1:0] slot_tag,
    input  logic                              fwd_valid,
    input  logic [            `SCD_IDX_W-1:0] fwd_rd_entry,
    input  logic [            `SCD_IDX_W-1:0] fwd_wr_entry,
    input  logic                              fwd_ready,
    input  logic                              rd_done_valid,
    input  logic [            `SCD_IDX_W-1:0] rd_done_entry,
    input  logic                              rmw_done_valid,
    input  logic [            `SCD_IDX_W-1:0] rmw_done_entry,
    input  logic                              rmw_done_keep,
    input  logic [           `SCD_TIME_W-1:0] err_now,
    input  logic                              err_freeze,
    input  logic                              err_rd_hold,
    input  logic                              err_flush,
    input  logic                              rb_valid,
    input  logic                              rb_rd_en,
    input  logic                              rb_rd_all,
    input  logic [           `SCD_TIME_W-1:0] rb_rd_since,
    input  logic                              rb_rd_count,
    input  logic                              rb_fail_valid,
    input  logic [            `SCD_TAG_W-1:0] rb_fail_tag,
    input  logic                              rb_wr_en,
    input  logic [           `SCD_TIME_W-1:0] rb_wr_since,
    input  logic                              rd_fail_valid,
    input  logic [            `SCD_TAG_W-1:0] rd_fail_tag,
    input  logic [            WR_ENTRIES-1:0] wr_retire,
    output logic                              viol_alloc,
    output logic                              viol_done,
    output logic                              viol_retire,
    output logic                              viol_fail_report,
    output logic                              viol_hold,
    output logic                              viol_read_pick,
    output logic                              viol_write_pick,
    output logic                              viol_merge_pick,
    output logic                              viol_forward_pick,
    output logic                              viol_read_after_write,
    output logic                              viol_forward_source,
    output logic                              viol_write_after_read,
    output logic                              viol_write_after_write,
    output logic                              viol_age,
    output logic                              viol_late
);

  // ==========================================================================
  // Sizes and helpers
  // ==========================================================================
  localparam NR = RD_ENTRIES;
  localparam NW = WR_ENTRIES;
  localparam LINE_W = 1 + `SCD_BG_W + `SCD_BA_W + `SCD_ROW_W + `SCD_COL_W;
  localparam TW = `SCD_TIME_W;
  localparam IW = `SCD_IDX_W;
  localparam HALF = 1 << (TW - 1);
  localparam AGE_W = TW + 1;
  localparam [AGE_W-1:0] AGE_MAX = '1;

  function automatic logic at_or_after(input logic [TW-1:0] t, input logic [TW-1:0] since);
    logic [TW-1:0] gap;
    gap = t - since;
    at_or_after = !gap[TW-1];
  endfunction

  // An entry issued more than half the time range before a rollback bound
  // is left to a request for every undelivered read (interface
  // specification, section 6.7). Its age is counted in real clocks up to
  // twice the time range, so a long freeze cannot make it look new.
  function automatic logic before_bound(input logic [AGE_W-1:0] age, input logic [TW-1:0] now,
                                        input logic [TW-1:0] since);
    logic [TW-1:0] bound_age;
    bound_age = now - since;
    before_bound = {1'b0, age} > ({2'b00, bound_age} + (AGE_W + 1)'(HALF));
  endfunction

  wire [LINE_W-1:0] ins_line = {s_ins_rank, s_ins_bg, s_ins_ba, s_ins_row, s_ins_col};
  wire ins_read = s_ins_valid && !s_ins_write;
  wire ins_write = s_ins_valid && s_ins_write;

  wire cas_wq = m_cas_tag[`SCD_TAG_WRQ];
  wire [IW-1:0] cas_entry = m_cas_tag[IW-1:0];
  wire cas_read = m_cas_valid && !cas_wq;
  wire cas_merge = m_cas_valid && cas_wq && !m_cas_write;
  wire cas_wr = m_cas_valid && cas_wq && m_cas_write;
  wire cas_take = m_cas_valid && cas_accept;
  wire fwd_take = fwd_valid && fwd_ready;
  wire any_take = cas_take || (m_act_valid && act_accept) || (m_pre_valid && pre_accept);
  wire refused = (m_cas_valid || m_act_valid || m_pre_valid) && !any_take;

  wire [3:0] retry_cfg = cfg_err[`SCD_ERR_RD_RETRY];
  wire [3:0] retry_max = (retry_cfg == 4'd0) ? 4'd1 : retry_cfg;
  wire [WAIT_W-1:0] age_limit = WAIT_W'(cfg_sched[`SCD_SCH_AGE_CAP]) + WAIT_W'(SLACK);
  wire [TW-1:0] par_window = TW'(cfg_err[`SCD_ERR_PAR_WIN]);
  wire [TW-1:0] crc_window = TW'(cfg_err[`SCD_ERR_CRC_WIN]);
  wire [TW-1:0] retain = TW'(cfg_sched[`SCD_SCH_RETAIN]);
  wire ecc_on = cfg_feat[`SCD_FEAT_ECC];

  // ==========================================================================
  // Issue times seen on the slot bus this clock
  // ==========================================================================
  logic [NR-1:0] rd_on_slot;
  logic [NW-1:0] merge_on_slot;
  logic [NW-1:0] wr_on_slot;

  always_comb begin
    rd_on_slot = '0;
    merge_on_slot = '0;
    wr_on_slot = '0;
    for (int p = 0; p < `SCD_PHASES; p++) begin
      if (slot_valid[p] && (slot_src[p*`SCD_SRC_W+:`SCD_SRC_W] == `SCD_SRC_SCHED)) begin
        if ((slot_cmd[p*`SCD_CMD_W+:`SCD_CMD_W] == `SCD_CMD_RD) ||
            (slot_cmd[p*`SCD_CMD_W+:`SCD_CMD_W] == `SCD_CMD_RDA)) begin
          for (int e = 0; e < NR; e++)
          if (!slot_tag[p*`SCD_TAG_W+`SCD_TAG_WRQ] && (slot_tag[p*`SCD_TAG_W+:IW] == IW'(e)))
            rd_on_slot[e] = 1'b1;
          for (int e = 0; e < NW; e++)
          if (slot_tag[p*`SCD_TAG_W+`SCD_TAG_WRQ] && (slot_tag[p*`SCD_TAG_W+:IW] == IW'(e)))
            merge_on_slot[e] = 1'b1;
        end
        if ((slot_cmd[p*`SCD_CMD_W+:`SCD_CMD_W] == `SCD_CMD_WR) ||
            (slot_cmd[p*`SCD_CMD_W+:`SCD_CMD_W] == `SCD_CMD_WRA)) begin
          for (int e = 0; e < NW; e++)
          if (slot_tag[p*`SCD_TAG_W+`SCD_TAG_WRQ] && (slot_tag[p*`SCD_TAG_W+:IW] == IW'(e)))
            wr_on_slot[e] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Read entry shadow
  // ==========================================================================
  logic [NR-1:0][LINE_W-1:0] rd_line;
  logic [NR-1:0]             rd_live;
  logic [NR-1:0]             rd_picked;
  logic [NR-1:0]             rd_forwarded;
  logic [NR-1:0]             rd_failed;
  logic [NR-1:0]             rd_reported;
  logic [NR-1:0]             rd_flushed;
  logic [NR-1:0][       3:0] rd_charges;
  logic [NR-1:0][    TW-1:0] rd_stamp;
  logic [NR-1:0][ AGE_W-1:0] rd_issue_age;
  logic [NR-1:0][WAIT_W-1:0] rd_wait;
  logic [NR-1:0][    NW-1:0] rd_older_writes;
  logic [NR-1:0][    NW-1:0] rd_sources;
  logic [NR-1:0][WAIT_W-1:0] rd_age;
  logic [NR-1:0][    NR-1:0] rd_before;

  // ==========================================================================
  // Write entry shadow
  // ==========================================================================
  logic [NW-1:0][LINE_W-1:0] wr_line;
  logic [NW-1:0]             wr_valid;
  logic [NW-1:0]             wr_scrub;
  logic [NW-1:0]             wr_whole;
  logic [NW-1:0]             wr_rmw;
  logic [NW-1:0]             wr_merge_out;
  logic [NW-1:0]             wr_merged;
  logic [NW-1:0]             wr_written;
  logic [NW-1:0]             wr_issued;
  logic [NW-1:0]             wr_clean;
  logic [NW-1:0]             wr_failed;
  logic [NW-1:0]             wr_reported;
  logic [NW-1:0]             wr_flushed;
  logic [NW-1:0]             wr_superseded;
  logic [NW-1:0][       3:0] wr_charges;
  logic [NW-1:0][    TW-1:0] wr_merge_stamp;
  logic [NW-1:0][    TW-1:0] wr_stamp;
  logic [NW-1:0][ AGE_W-1:0] wr_merge_age;
  logic [NW-1:0][ AGE_W-1:0] wr_issue_age;
  logic [NW-1:0][WAIT_W-1:0] wr_wait;
  logic [NW-1:0][    NR-1:0] wr_older_reads;
  logic [NW-1:0][    NW-1:0] wr_older_writes;
  logic [NW-1:0][    NW-1:0] wr_prior;

  // ==========================================================================
  // Inserts, with scrubs dropped against a queued write of their line
  // ==========================================================================
  logic                      scrub_drop;

  always_comb begin
    scrub_drop = 1'b0;
    for (int w = 0; w < NW; w++)
    if (ins_write && s_ins_scrub && wr_valid[w] && !wr_retire[w] && (wr_line[w] == ins_line))
      scrub_drop = 1'b1;
  end

  wire           ins_alloc = ins_write && !scrub_drop;
  wire  [IW-1:0] rd_slot = rd_free_idx;
  wire  [IW-1:0] wr_slot = wr_free_idx;

  // ==========================================================================
  // Rollback selection, as in Unit Interfaces, section 12
  // ==========================================================================
  logic [NR-1:0] rd_back;
  logic [NR-1:0] rd_fail_now;
  logic [NW-1:0] merge_back;
  logic [NW-1:0] merge_fail_now;
  logic [NW-1:0] wr_back;
  logic [TW-1:0] stamp;
  logic          old;

  wire           charge = rb_valid && rb_rd_en && rb_rd_count && rb_fail_valid;

  // writes and clean scrubs completed in this clock
  logic [NW-1:0] write_take;
  logic [NW-1:0] scrub_clean;

  always_comb begin
    for (int e = 0; e < NW; e++) begin
      write_take[e]  = cas_take && cas_wq && m_cas_write && (cas_entry == IW'(e));
      scrub_clean[e] = rmw_done_valid && !rmw_done_keep && (rmw_done_entry == IW'(e));
    end
  end

  always_comb begin
    rd_back = '0;
    rd_fail_now = '0;
    merge_back = '0;
    merge_fail_now = '0;
    wr_back = '0;
    stamp = '0;
    old = 1'b0;
    for (int e = 0; e < NR; e++) begin
      stamp = rd_on_slot[e] ? err_now : rd_stamp[e];
      old   = !rd_on_slot[e] && before_bound(rd_issue_age[e], err_now, rb_rd_since);
      if (rb_valid && rb_rd_en && rd_live[e] && rd_picked[e] && !rd_forwarded[e] &&
          !rd_failed[e] && !(rd_done_valid && (rd_done_entry == IW'(e))) &&
          (rb_rd_all || (!old && at_or_after(
              stamp, rb_rd_since
          )))) begin
        if (charge && !rb_fail_tag[`SCD_TAG_WRQ] && (rb_fail_tag[IW-1:0] == IW'(e)) &&
            (rd_charges[e] + 4'd1 >= retry_max))
          rd_fail_now[e] = 1'b1;
        else rd_back[e] = 1'b1;
      end
    end
    for (int e = 0; e < NW; e++) begin
      stamp = merge_on_slot[e] ? err_now : wr_merge_stamp[e];
      old   = !merge_on_slot[e] && before_bound(wr_merge_age[e], err_now, rb_rd_since);
      if (rb_valid && rb_rd_en && wr_valid[e] && wr_merge_out[e] && !wr_merged[e] &&
          !wr_failed[e] && !(rmw_done_valid && (rmw_done_entry == IW'(e))) &&
          (rb_rd_all || (!old && at_or_after(
              stamp, rb_rd_since
          )))) begin
        if (charge && rb_fail_tag[`SCD_TAG_WRQ] && (rb_fail_tag[IW-1:0] == IW'(e)) &&
            (wr_charges[e] + 4'd1 >= retry_max))
          merge_fail_now[e] = 1'b1;
        else merge_back[e] = 1'b1;
      end
      stamp = wr_on_slot[e] ? err_now : wr_stamp[e];
      old   = !wr_on_slot[e] && before_bound(wr_issue_age[e], err_now, rb_wr_since);
      if (rb_valid && rb_wr_en && wr_valid[e] && wr_written[e] && !wr_clean[e] &&
          !wr_retire[e] && !old && at_or_after(
              stamp, rb_wr_since
          ))
        wr_back[e] = 1'b1;
    end
  end

  // ==========================================================================
  // Retirement of a write: written and past its windows, or a clean scrub
  // ==========================================================================
  logic [NW-1:0] retire_ok;
  logic [NW-1:0] fwd_waits;
  logic [TW-1:0] held_for;

  // A read inserted behind a write of its line that can forward waits for
  // that forward, and the youngest such write stays until it is taken. The
  // younger writes are looked for only for a waiting read of a write that
  // can forward, because the loop over every pair of entries was a sixth of
  // the top-level run time.
  always_comb begin
    logic youngest;
    fwd_waits = '0;
    for (int w = 0; w < NW; w++) begin
      for (int r = 0; r < NR; r++) begin
        if (rd_live[r] && !rd_picked[r] && rd_sources[r][w] && (wr_whole[w] || wr_scrub[w] || ecc_on)) begin
          youngest = 1'b1;
          for (int o = 0; o < NW; o++) if (rd_sources[r][o] && wr_prior[o][w]) youngest = 1'b0;
          if (youngest) fwd_waits[w] = 1'b1;
        end
      end
    end
  end

  // A parity replay writes again every write of the parity window, so a
  // written entry is kept for the larger window (interface specification,
  // section 6.5). The scheduler takes a new window one clock after it is
  // set, so the smaller of the last two is the bound.
  wire  [TW-1:0] replay_window = (par_window > crc_window) ? par_window : crc_window;
  logic [TW-1:0] replay_window_d1;
  wire  [TW-1:0] retain_window = (replay_window_d1 < replay_window) ? replay_window_d1 :
      replay_window;

  always_ff @(posedge clk) begin
    if (!rst_n) replay_window_d1 <= '0;
    else replay_window_d1 <= replay_window;
  end

  always_comb begin
    retire_ok = '0;
    held_for  = '0;
    for (int e = 0; e < NW; e++) begin
      held_for = err_now - (wr_on_slot[e] ? err_now : wr_stamp[e]);
      // A halt's flush drops every write that has no merge read outstanding.
      retire_ok[e] = wr_valid[e] &&
          (wr_clean[e] || scrub_clean[e] || (err_flush && !(wr_merge_out[e] && !wr_merged[e])) ||
           (!err_freeze && !(fwd_valid && (fwd_wr_entry == IW'(e))) && !fwd_waits[e] &&
            wr_written[e] &&
            (wr_issued[e] || wr_on_slot[e]) &&
            ((!wr_on_slot[e] && (wr_issue_age[e] > AGE_W'(HALF))) ||
             ((held_for >= retain_window) && (held_for >= retain)))));
    end
  end

  // The halt flush also drops writes that were never written, among them
  // writes younger than a read that waits for a forward. Only a write freed
  // after its column command hides the older writes of its line, so that
  // such a read still forwards from the youngest write older than itself.
  logic [NW-1:0] retire_written;

  always_comb begin
    for (int e = 0; e < NW; e++)
    retire_written[e] = wr_retire[e] && (wr_written[e] || write_take[e]);
  end

  // ==========================================================================
  // DFI update hold
  // ==========================================================================
  // A controller or PHY update stops the bank unit, and the scheduler sees
  // it only as candidates refused. The hold is taken to last from a refusal
  // with nothing placed until the next placement, so that a clock with no
  // candidate on show does not count either.
  logic update_hold_reg;
  wire  update_hold = refused || (update_hold_reg && !any_take);

  always_ff @(posedge clk) begin
    if (!rst_n) update_hold_reg <= 1'b0;
    else update_hold_reg <= update_hold;
  end

  // ==========================================================================
  // Shadow update
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_live <= '0;
      rd_picked <= '0;
      rd_forwarded <= '0;
      rd_failed <= '0;
      rd_reported <= '0;
      rd_flushed <= '0;
      wr_valid <= '0;
      wr_scrub <= '0;
      wr_whole <= '0;
      wr_rmw <= '0;
      wr_merge_out <= '0;
      wr_merged <= '0;
      wr_written <= '0;
      wr_issued <= '0;
      wr_clean <= '0;
      wr_failed <= '0;
      wr_reported <= '0;
      wr_flushed <= '0;
      wr_superseded <= '0;
      for (int e = 0; e < NR; e++) begin
        rd_line[e] <= '0;
        rd_charges[e] <= '0;
        rd_stamp[e] <= '0;
        rd_issue_age[e] <= '0;
        rd_wait[e] <= '0;
        rd_older_writes[e] <= '0;
        rd_sources[e] <= '0;
        rd_age[e] <= '0;
        rd_before[e] <= '0;
      end
      for (int e = 0; e < NW; e++) begin
        wr_line[e] <= '0;
        wr_charges[e] <= '0;
        wr_merge_stamp[e] <= '0;
        wr_stamp[e] <= '0;
        wr_merge_age[e] <= '0;
        wr_issue_age[e] <= '0;
        wr_wait[e] <= '0;
        wr_older_reads[e] <= '0;
        wr_older_writes[e] <= '0;
        wr_prior[e] <= '0;
      end
    end else begin
      // reads
      for (int e = 0; e < NR; e++) begin
        if (rd_on_slot[e]) begin
          rd_stamp[e] <= err_now;
          rd_issue_age[e] <= AGE_W'(1);
        end else if (rd_issue_age[e] != AGE_MAX) begin
          rd_issue_age[e] <= rd_issue_age[e] + 1'b1;
        end
        // The wait also pauses while training or a drift measurement keeps
        // the rank in MPR or another training mode, because the bank unit
        // then refuses every scheduler command to that rank.
        if (!rd_picked[e] && !err_freeze && !err_rd_hold && !update_hold &&
            !rank_hold[rd_line[e][LINE_W-1]] && !mode_hold[rd_line[e][LINE_W-1]] &&
            (rd_wait[e] != '1))
          rd_wait[e] <= rd_wait[e] + 1'b1;
        // the age from insert goes on through holds and rollbacks
        if (rd_age[e] != '1) rd_age[e] <= rd_age[e] + 1'b1;
        if (cas_take && !cas_wq && (cas_entry == IW'(e))) rd_picked[e] <= 1'b1;
        if (fwd_take && (fwd_rd_entry == IW'(e))) begin
          rd_picked[e] <= 1'b1;
          rd_forwarded[e] <= 1'b1;
        end
        if (rd_back[e]) begin
          rd_picked[e] <= 1'b0;
          rd_wait[e]   <= '0;
          if (charge && !rb_fail_tag[`SCD_TAG_WRQ] && (rb_fail_tag[IW-1:0] == IW'(e)))
            rd_charges[e] <= rd_charges[e] + 4'd1;
        end
        if (rd_fail_now[e]) rd_failed[e] <= 1'b1;
        // A flush may end any read that has not been forwarded. Its report
        // stands for the pick, and the read completes with SLVERR.
        if (err_flush && rd_live[e] && !rd_forwarded[e] && !(fwd_take && (fwd_rd_entry == IW'(e))))
          rd_flushed[e] <= 1'b1;
        if (rd_fail_valid && !rd_fail_tag[`SCD_TAG_WRQ] && (rd_fail_tag[IW-1:0] == IW'(e))) begin
          rd_reported[e] <= 1'b1;
          if (rd_flushed[e]) rd_picked[e] <= 1'b1;
        end
        if (rd_done_valid && (rd_done_entry == IW'(e))) rd_live[e] <= 1'b0;
        for (int r = 0; r < NR; r++) if (ins_read && (rd_slot == IW'(r))) rd_before[e][r] <= 1'b0;
        for (int w = 0; w < NW; w++) begin
          if (wr_retire[w]) rd_older_writes[e][w] <= 1'b0;
          // a written write hides every older write of its line
          if (retire_written[w]) begin
            for (int o = 0; o < NW; o++) begin
              if (wr_prior[w][o]) begin
                rd_older_writes[e][o] <= 1'b0;
                rd_sources[e][o] <= 1'b0;
              end
            end
          end
          if (ins_alloc && (wr_slot == IW'(w))) begin
            rd_older_writes[e][w] <= 1'b0;
            rd_sources[e][w] <= 1'b0;
          end
        end
        if (ins_read && (rd_slot == IW'(e))) begin
          rd_line[e] <= ins_line;
          rd_live[e] <= 1'b1;
          rd_picked[e] <= 1'b0;
          rd_forwarded[e] <= 1'b0;
          rd_failed[e] <= 1'b0;
          rd_reported[e] <= 1'b0;
          rd_flushed[e] <= 1'b0;
          rd_charges[e] <= '0;
          rd_wait[e] <= '0;
          rd_age[e] <= '0;
          for (int r = 0; r < NR; r++)
          rd_before[e][r] <= rd_live[r] && (r != e) && !(rd_done_valid && (rd_done_entry == IW'(r)));
          for (int w = 0; w < NW; w++) begin
            rd_older_writes[e][w] <= wr_valid[w] && !wr_retire[w] && !wr_superseded[w] &&
                                     !wr_scrub[w] && (wr_line[w] == ins_line);
            rd_sources[e][w] <= wr_valid[w] && !wr_retire[w] && !wr_superseded[w] &&
                                (wr_line[w] == ins_line);
          end
        end
      end

      // writes
      for (int e = 0; e < NW; e++) begin
        if (merge_on_slot[e]) begin
          wr_merge_stamp[e] <= err_now;
          wr_merge_age[e] <= AGE_W'(1);
        end else if (wr_merge_age[e] != AGE_MAX) begin
          wr_merge_age[e] <= wr_merge_age[e] + 1'b1;
        end
        if (wr_on_slot[e]) begin
          wr_stamp[e] <= err_now;
          wr_issue_age[e] <= AGE_W'(1);
          wr_issued[e] <= 1'b1;
        end else if (wr_issue_age[e] != AGE_MAX) begin
          wr_issue_age[e] <= wr_issue_age[e] + 1'b1;
        end
        // A merge read waits under the read hold, a write does not.
        if (wr_valid[e] && !wr_written[e] && !wr_clean[e] && !err_freeze && !update_hold &&
            !(err_rd_hold && wr_rmw[e] && !wr_merged[e]) &&
            !rank_hold[wr_line[e][LINE_W-1]] && !mode_hold[wr_line[e][LINE_W-1]] &&
            (wr_wait[e] != '1))
          wr_wait[e] <= wr_wait[e] + 1'b1;
        if (cas_take && cas_wq && !m_cas_write && (cas_entry == IW'(e))) wr_merge_out[e] <= 1'b1;
        if (write_take[e]) wr_written[e] <= 1'b1;
        if (rmw_done_valid && (rmw_done_entry == IW'(e))) begin
          wr_merged[e] <= 1'b1;
          if (!rmw_done_keep) wr_clean[e] <= 1'b1;
        end
        if (merge_back[e]) begin
          wr_merge_out[e] <= 1'b0;
          wr_wait[e] <= '0;
          if (charge && rb_fail_tag[`SCD_TAG_WRQ] && (rb_fail_tag[IW-1:0] == IW'(e)))
            wr_charges[e] <= wr_charges[e] + 4'd1;
        end
        if (merge_fail_now[e]) wr_failed[e] <= 1'b1;
        if (err_flush && wr_valid[e] && wr_merge_out[e] && !wr_merged[e]) wr_flushed[e] <= 1'b1;
        if (rd_fail_valid && rd_fail_tag[`SCD_TAG_WRQ] && (rd_fail_tag[IW-1:0] == IW'(e)))
          wr_reported[e] <= 1'b1;
        if (wr_back[e]) begin
          wr_written[e] <= 1'b0;
          wr_issued[e] <= 1'b0;
          wr_wait[e] <= '0;
        end
        if (wr_retire[e]) wr_valid[e] <= 1'b0;
        for (int w = 0; w < NW; w++) if (retire_written[w] && wr_prior[w][e]) wr_superseded[e] <= 1'b1;
        for (int r = 0; r < NR; r++) begin
          if ((rd_done_valid && (rd_done_entry == IW'(r))) || (fwd_take && (fwd_rd_entry == IW'(r))))
            wr_older_reads[e][r] <= 1'b0;
        end
        // A rolled-back write is written again ahead of every younger write
        // of its line.
        for (int w = 0; w < NW; w++) begin
          if (write_take[w] || scrub_clean[w] || wr_retire[w]) wr_older_writes[e][w] <= 1'b0;
          if (wr_back[w] && wr_prior[e][w]) wr_older_writes[e][w] <= 1'b1;
          if (ins_alloc && (wr_slot == IW'(w))) begin
            wr_older_writes[e][w] <= 1'b0;
            wr_prior[e][w] <= 1'b0;
          end
        end
        if (ins_alloc && (wr_slot == IW'(e))) begin
          wr_line[e] <= ins_line;
          wr_valid[e] <= 1'b1;
          wr_merge_out[e] <= 1'b0;
          wr_merged[e] <= 1'b0;
          wr_written[e] <= 1'b0;
          wr_issued[e] <= 1'b0;
          wr_clean[e] <= 1'b0;
          wr_failed[e] <= 1'b0;
          wr_reported[e] <= 1'b0;
          wr_flushed[e] <= 1'b0;
          wr_superseded[e] <= 1'b0;
          wr_charges[e] <= '0;
          wr_wait[e] <= '0;
          wr_scrub[e] <= s_ins_scrub;
          wr_whole[e] <= s_ins_full && !s_ins_scrub;
          wr_rmw[e] <= ecc_on && !(s_ins_full && !s_ins_scrub);
          for (int r = 0; r < NR; r++)
          wr_older_reads[e][r] <= rd_live[r] && !rd_forwarded[r] &&
                                    !(rd_done_valid && (rd_done_entry == IW'(r))) &&
                                    !(fwd_take && (fwd_rd_entry == IW'(r))) &&
                                    (rd_line[r] == ins_line);
          for (int w = 0; w < NW; w++) begin
            wr_older_writes[e][w] <= wr_valid[w] && (w != e) && !wr_retire[w] &&
                                     !(wr_written[w] && !wr_back[w]) && !wr_clean[w] &&
                                     !write_take[w] && !scrub_clean[w] &&
                                     (wr_line[w] == ins_line);
            wr_prior[e][w] <= wr_valid[w] && (w != e) && !wr_retire[w] && (wr_line[w] == ins_line);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Late reads, as in the interface specification, section 6.4
  // ==========================================================================
  // A read is late once it has waited AGE_CAP clocks since its insert
  wire  [      15:0] age_cap = cfg_sched[`SCD_SCH_AGE_CAP];
  wire  [WAIT_W-1:0] late_at = WAIT_W'(age_cap);

  // A read is judged late two clocks after it qualifies, because the bank
  // reservation and the candidate register each take a clock. A late read
  // offered in the clock before is not judged, and a read placed while no
  // other read of the read queue was offered in the clock before is not
  // judged either, because the bus may then have just turned to reads.
  logic [    NR-1:0] late_now;
  logic [    NR-1:0] late_d1;
  logic [    NR-1:0] late_d2;
  logic [    NR-1:0] shown_d1;
  logic [    NR-1:0] could_late_d1;
  logic              read_shown_d1;

  always_comb begin
    for (int e = 0; e < NR; e++)
    late_now[e] = rd_live[e] && !rd_picked[e] && (rd_sources[e] == '0) && (rd_age[e] >= late_at);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_d1 <= '0;
      late_d2 <= '0;
      shown_d1 <= '0;
      could_late_d1 <= '0;
      read_shown_d1 <= 1'b0;
    end else begin
      late_d1 <= late_now;
      late_d2 <= late_d1 & late_now;
      read_shown_d1 <= m_cas_valid && !cas_wq;
      for (int e = 0; e < NR; e++) begin
        shown_d1[e] <= m_cas_valid && !cas_wq && (cas_entry == IW'(e));
        could_late_d1[e] <= rd_age[e] >= late_at;
      end
    end
  end

  logic late_passed;

  always_comb begin
    late_passed = 1'b0;
    for (int e = 0; e < NR; e++) begin
      if (cas_take && cas_read && read_shown_d1 && (cas_entry != IW'(e)) &&
          rd_before[cas_entry][e] && late_d2[e] && late_now[e] && !shown_d1[e] &&
          !could_late_d1[cas_entry] &&
          (rd_line[e][LINE_W-1:`SCD_ROW_W+`SCD_COL_W] ==
           rd_line[cas_entry][LINE_W-1:`SCD_ROW_W+`SCD_COL_W]))
        late_passed = 1'b1;
    end
  end

  // ==========================================================================
  // Rules
  // ==========================================================================
  logic [NR-1:0] rd_late;
  logic [NW-1:0] wr_late;
  logic          younger_source;
  logic          dram_too_early;
  logic          retire_bad;
  logic          done_bad;

  always_comb begin
    rd_late = '0;
    wr_late = '0;
    for (int e = 0; e < NR; e++)
    rd_late[e] = rd_live[e] && !rd_picked[e] && (rd_wait[e] > age_limit);
    for (int e = 0; e < NW; e++)
    wr_late[e] = wr_valid[e] && !wr_written[e] && !wr_clean[e] && (wr_wait[e] > age_limit);
  end

  // the youngest older write of the line, and no DRAM read while it is held
  always_comb begin
    younger_source = 1'b0;
    dram_too_early = 1'b0;
    for (int w = 0; w < NW; w++) begin
      if (rd_sources[fwd_rd_entry][w] && wr_prior[w][fwd_wr_entry]) younger_source = 1'b1;
      if (rd_older_writes[cas_entry][w] && wr_valid[w]) dram_too_early = 1'b1;
    end
  end

  always_comb begin
    retire_bad = 1'b0;
    for (int e = 0; e < NW; e++) if (wr_retire[e] && !retire_ok[e]) retire_bad = 1'b1;
  end

  always_comb begin
    done_bad = 1'b0;
    if (rd_done_valid && !(rd_live[rd_done_entry] && rd_picked[rd_done_entry])) done_bad = 1'b1;
    if (rmw_done_valid && !(wr_valid[rmw_done_entry] && wr_merge_out[rmw_done_entry] &&
                            !wr_merged[rmw_done_entry]))
      done_bad = 1'b1;
  end

  // exactly-once allocation, picks, completion and retirement
  assign viol_alloc = (ins_read && rd_live[rd_slot] &&
                       !(rd_done_valid && (rd_done_entry == rd_slot))) ||
                      (ins_alloc && wr_valid[wr_slot] && !wr_retire[wr_slot]);
  assign viol_read_pick = cas_read && (!rd_live[cas_entry] || rd_picked[cas_entry]);
  assign viol_write_pick = cas_wr && (!wr_valid[cas_entry] || wr_written[cas_entry] ||
                                      wr_clean[cas_entry] || (wr_rmw[cas_entry] &&
                                      !wr_merged[cas_entry]));
  assign viol_merge_pick = cas_merge &&
      (!wr_valid[cas_entry] || !wr_rmw[cas_entry] || wr_merge_out[cas_entry] ||
       wr_written[cas_entry]);
  assign viol_forward_pick = fwd_valid && (!rd_live[fwd_rd_entry] || rd_picked[fwd_rd_entry]);
  assign viol_done = done_bad;
  assign viol_retire = retire_bad;
  assign viol_fail_report = rd_fail_valid &&
      (rd_fail_tag[`SCD_TAG_WRQ] ?
           !(wr_valid[rd_fail_tag[IW-1:0]] &&
             (wr_failed[rd_fail_tag[IW-1:0]] || wr_flushed[rd_fail_tag[IW-1:0]]) &&
             !wr_merged[rd_fail_tag[IW-1:0]] && !wr_reported[rd_fail_tag[IW-1:0]]) :
           !(rd_live[rd_fail_tag[IW-1:0]] &&
             (rd_failed[rd_fail_tag[IW-1:0]] || rd_flushed[rd_fail_tag[IW-1:0]]) &&
             !rd_reported[rd_fail_tag[IW-1:0]]));

  // holds of the error unit and the rank
  assign viol_hold = (err_freeze && (m_cas_valid || m_act_valid || m_pre_valid)) ||
                     (err_rd_hold && m_cas_valid && !m_cas_write) ||
                     (m_cas_valid && rank_hold[m_cas_rank]) ||
                     (m_act_valid && rank_hold[m_act_rank]) ||
                     (m_pre_valid && rank_hold[m_pre_rank]);

  // same-line order
  assign viol_read_after_write = cas_read && dram_too_early;
  assign viol_forward_source = fwd_valid &&
      (!wr_valid[fwd_wr_entry] || wr_superseded[fwd_wr_entry] ||
       !(wr_whole[fwd_wr_entry] || (ecc_on && wr_merged[fwd_wr_entry] && !wr_clean[fwd_wr_entry])) ||
       (wr_line[fwd_wr_entry] != rd_line[fwd_rd_entry]) ||
       !rd_sources[fwd_rd_entry][fwd_wr_entry] ||
       younger_source);
  assign viol_write_after_read = cas_wr && (wr_older_reads[cas_entry] != '0);
  assign viol_write_after_write = cas_wr && (wr_older_writes[cas_entry] != '0);

  // age bound
  assign viol_age = (rd_late != '0) || (wr_late != '0);

  // a younger read of its bank placed ahead of a late read
  assign viol_late = late_passed;

endmodule
