// ============================================================================
// scd_cover_sched.sv : scheduler cover points
// ============================================================================
`include "scd_defs.vh"

module scd_cover_sched #(
    parameter int RANKS           = 2,
    parameter int BANKS_PER_GROUP = 4,
    parameter int RD_ENTRIES      = 64,
    parameter int WR_ENTRIES      = 48
) (
    input logic                                                           clk,
    input logic                                                           rst_n,
    input logic [`SCD_CFG_SCH_W-1:0]                                      cfg_sched,
    input logic [`SCD_FEAT_W-1:0]                                         cfg_feat,
    input logic                                                           s_ins_valid,
    input logic                                                           s_ins_write,
    input logic                                                           s_ins_full,
    input logic                                                           s_ins_scrub,
    input logic [`SCD_IDX_W-1:0]                                          rd_free_idx,
    input logic [`SCD_IDX_W-1:0]                                          wr_free_idx,
    input logic [RANKS*`SCD_BANK_GROUPS*BANKS_PER_GROUP*`SCD_ROW_W-1:0]   bank_row,
    input logic                                                           m_cas_valid,
    input logic                                                           m_cas_write,
    input logic [`SCD_TAG_W-1:0]                                          m_cas_tag,
    input logic                                                           m_cas_rank,
    input logic [`SCD_BG_W-1:0]                                           m_cas_bg,
    input logic [`SCD_BA_W-1:0]                                           m_cas_ba,
    input logic                                                           m_cas_ap,
    input logic                                                           cas_accept,
    input logic                                                           m_act_valid,
    input logic                                                           m_act_rank,
    input logic [`SCD_BG_W-1:0]                                           m_act_bg,
    input logic [`SCD_BA_W-1:0]                                           m_act_ba,
    input logic [`SCD_ROW_W-1:0]                                          m_act_row,
    input logic                                                           act_accept,
    input logic                                                           m_pre_valid,
    input logic                                                           m_pre_rank,
    input logic [`SCD_BG_W-1:0]                                           m_pre_bg,
    input logic [`SCD_BA_W-1:0]                                           m_pre_ba,
    input logic                                                           pre_accept,
    input logic                                                           fwd_valid,
    input logic                                                           fwd_ready
);
  localparam int BANKS = RANKS * `SCD_BANK_GROUPS * BANKS_PER_GROUP;
  localparam int ROW_W = `SCD_ROW_W;

  // a PRE this recent before an ACT of another row counts as a conflict
  localparam longint CONFLICT_GAP = 32;

  function automatic int bank_of(logic rank, logic [`SCD_BG_W-1:0] bg, logic [`SCD_BA_W-1:0] ba);
    return (int'(rank) * `SCD_BANK_GROUPS + int'(bg)) * BANKS_PER_GROUP + int'(ba);
  endfunction

  wire cas_go = m_cas_valid && cas_accept;
  wire act_go = m_act_valid && act_accept;
  wire pre_go = m_pre_valid && pre_accept;
  wire cas_wrq = m_cas_tag[`SCD_TAG_WRQ];
  wire [`SCD_IDX_W-1:0] cas_entry = m_cas_tag[`SCD_IDX_W-1:0];

  int cas_bank, act_bank, pre_bank;

  always_comb begin
    cas_bank = bank_of(m_cas_rank, m_cas_bg, m_cas_ba);
    act_bank = bank_of(m_act_rank, m_act_bg, m_act_ba);
    pre_bank = bank_of(m_pre_rank, m_pre_bg, m_pre_ba);
  end

  // ==========================================================================
  // Bank history
  // ==========================================================================
  longint            now;
  bit [BANKS-1:0]    row_used;
  bit [BANKS-1:0]    closed_seen;
  logic [ROW_W-1:0]  closed_row [BANKS];
  longint            closed_time[BANKS];

  always @(posedge clk) begin
    if (!rst_n) begin
      now         <= 0;
      row_used    <= '0;
      closed_seen <= '0;
    end else begin
      now <= now + 1;
      if (pre_go) begin
        closed_seen[pre_bank] <= 1'b1;
        closed_row[pre_bank]  <= bank_row[pre_bank*ROW_W+:ROW_W];
        closed_time[pre_bank] <= now;
      end
      if (cas_go) begin
        row_used[cas_bank] <= !m_cas_ap;
        if (m_cas_ap) begin
          closed_seen[cas_bank] <= 1'b1;
          closed_row[cas_bank]  <= bank_row[cas_bank*ROW_W+:ROW_W];
          closed_time[cas_bank] <= now;
        end
      end
      if (act_go) begin
        row_used[act_bank]    <= 1'b0;
        closed_seen[act_bank] <= 1'b0;
      end
    end
  end

  wire act_after_close = closed_seen[act_bank] && now - closed_time[act_bank] <= CONFLICT_GAP;

  // ==========================================================================
  // Queue depth and direction
  // ==========================================================================
  // Depths count inserts against accepted column commands, so a rollback
  // leaves them low; they are clamped at zero and only steer cover points.
  int     wr_depth, rd_depth;
  bit     last_valid, last_write, last_rank;
  longint rd_born[RD_ENTRIES];
  longint wr_born[WR_ENTRIES];
  int     wr_hi, wr_lo;
  longint age_cap, cas_age;

  always_comb begin
    wr_hi   = int'(cfg_sched[`SCD_SCH_WR_HI]);
    wr_lo   = int'(cfg_sched[`SCD_SCH_WR_LO]);
    age_cap = longint'(cfg_sched[`SCD_SCH_AGE_CAP]);
    cas_age = cas_wrq ? now - wr_born[cas_entry % WR_ENTRIES] : now - rd_born[cas_entry % RD_ENTRIES];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_depth   <= 0;
      rd_depth   <= 0;
      last_valid <= 1'b0;
      last_write <= 1'b0;
      last_rank  <= 1'b0;
    end else begin
      int w, r;
      w = wr_depth;
      r = rd_depth;
      if (s_ins_valid && s_ins_write && !s_ins_scrub) w++;
      if (s_ins_valid && !s_ins_write) r++;
      if (cas_go && m_cas_write && w > 0) w--;
      if (cas_go && !m_cas_write && !cas_wrq && r > 0) r--;
      wr_depth <= w;
      rd_depth <= r;
      if (s_ins_valid && s_ins_write) wr_born[wr_free_idx % WR_ENTRIES] <= now;
      if (s_ins_valid && !s_ins_write) rd_born[rd_free_idx % RD_ENTRIES] <= now;
      if (cas_go) begin
        last_valid <= 1'b1;
        last_write <= m_cas_write;
        last_rank  <= m_cas_rank;
      end
    end
  end

  wire turn_to_write = cas_go && m_cas_write && last_valid && !last_write;
  wire turn_to_read  = cas_go && !m_cas_write && last_valid && last_write;

  // ==========================================================================
  // Page policy
  // ==========================================================================
  cover_sched_page_hit: cover property (@(posedge clk) disable iff (!rst_n) cas_go && row_used[cas_bank]);
  cover_sched_page_miss: cover property (@(posedge clk) disable iff (!rst_n) act_go && !act_after_close);
  cover_sched_page_conflict: cover property (@(posedge clk) disable iff (!rst_n)
                                             act_go && act_after_close && closed_row[act_bank] != m_act_row);
  cover_sched_auto_precharge: cover property (@(posedge clk) disable iff (!rst_n) cas_go && m_cas_ap);

  // ==========================================================================
  // Write drain, turnaround and age
  // ==========================================================================
  cover_sched_drain_enter: cover property (@(posedge clk) disable iff (!rst_n)
                                           turn_to_write && wr_hi > 0 && wr_depth >= wr_hi && rd_depth > 0);
  cover_sched_drain_exit: cover property (@(posedge clk) disable iff (!rst_n)
                                          turn_to_read && wr_depth > 0 && wr_depth <= wr_lo);
  cover_sched_read_to_write: cover property (@(posedge clk) disable iff (!rst_n)
                                             turn_to_write && m_cas_rank == last_rank);
  cover_sched_write_to_read: cover property (@(posedge clk) disable iff (!rst_n)
                                             turn_to_read && m_cas_rank == last_rank);
  cover_sched_age_cap: cover property (@(posedge clk) disable iff (!rst_n)
                                       cas_go && age_cap > 0 && cas_age >= age_cap);

  // ==========================================================================
  // Forwarding, ranks, gear-down and partial writes
  // ==========================================================================
  cover_sched_raw_forward: cover property (@(posedge clk) disable iff (!rst_n) fwd_valid && fwd_ready);
  cover_sched_rank_switch: cover property (@(posedge clk) disable iff (!rst_n)
                                           cas_go && last_valid && m_cas_rank != last_rank);
  cover_sched_gear_down: cover property (@(posedge clk) disable iff (!rst_n)
                                         cas_go && cfg_feat[`SCD_FEAT_GEAR_DOWN]);
  cover_ecc_rmw_partial: cover property (@(posedge clk) disable iff (!rst_n)
                                         s_ins_valid && s_ins_write && !s_ins_full && !s_ins_scrub &&
                                         cfg_feat[`SCD_FEAT_ECC]);
endmodule
