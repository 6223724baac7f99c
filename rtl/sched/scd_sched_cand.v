// ============================================================================
// scd_sched_cand.v : column and activate picks across the queues
// ============================================================================
`include "scd_defs.vh"

module scd_sched_cand #(
    parameter BANKS  = 32,
    parameter BANK_W = 5
) (
    input wire clk,
    input wire rst_n,

    input wire             pick_drop,
    input wire             write_mode,
    input wire             tail,
    input wire             act_fire,
    input wire [BANKS-1:0] ap_bank,
    input wire [BANKS-1:0] hit_any,
    input wire [BANKS-1:0] miss_any,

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

    // insert bypass
    input wire                  bypass,
    input wire [`SCD_IDX_W-1:0] ins_index,
    input wire                  ins_rank,
    input wire [ `SCD_BG_W-1:0] ins_bg,
    input wire [ `SCD_BA_W-1:0] ins_ba,
    input wire [`SCD_COL_W-1:0] ins_col,
    input wire [    BANK_W-1:0] ins_bank,

    // column candidate
    output reg                  cas_valid_reg,
    output reg                  cas_write_reg,
    output reg                  cas_queue_reg,
    output reg [`SCD_IDX_W-1:0] cas_index_reg,
    output reg                  cas_rank_reg,
    output reg [ `SCD_BG_W-1:0] cas_bg_reg,
    output reg [ `SCD_BA_W-1:0] cas_ba_reg,
    output reg [`SCD_COL_W-1:0] cas_col_reg,
    output reg [    BANK_W-1:0] cas_bank_reg,
    output reg [     BANKS-1:0] cas_ap_bank_reg,

    // activate candidate
    output reg                  act_valid_reg,
    output reg                  act_rank_reg,
    output reg [ `SCD_BG_W-1:0] act_bg_reg,
    output reg [ `SCD_BA_W-1:0] act_ba_reg,
    output reg [`SCD_ROW_W-1:0] act_row_reg,
    output reg [    BANK_W-1:0] act_bank_reg
);

  // ==========================================================================
  // Column pick with the empty-queue bypass
  // ==========================================================================
  // Equal levels go to the queue of the bus direction, except that late
  // reads and late merge reads take turns.
  reg  late_turn_reg;
  wire cas_tie = wq_cas_found & rq_cas_found & (wq_cas_level == rq_cas_level);
  wire late_tie = cas_tie & (wq_cas_level == 2'd3);
  wire tie_to_wq = late_tie ? late_turn_reg : write_mode;

  always @(posedge clk) begin
    if (!rst_n) late_turn_reg <= 1'b0;
    else if (late_tie) late_turn_reg <= ~late_turn_reg;
  end

  wire cas_take_wq = wq_cas_found & (~rq_cas_found | (wq_cas_level > rq_cas_level) |
                                     (cas_tie & tie_to_wq));
  wire cas_next_valid = rq_cas_found | wq_cas_found | bypass;
  wire [BANK_W-1:0] cas_next_bank = cas_take_wq ? wq_cas_bank : rq_cas_found ? rq_cas_bank : ins_bank;

  always @(posedge clk) begin
    if (!rst_n) begin
      cas_valid_reg   <= 1'b0;
      cas_write_reg   <= 1'b0;
      cas_queue_reg   <= 1'b0;
      cas_index_reg   <= {`SCD_IDX_W{1'b0}};
      cas_rank_reg    <= 1'b0;
      cas_bg_reg      <= {`SCD_BG_W{1'b0}};
      cas_ba_reg      <= {`SCD_BA_W{1'b0}};
      cas_col_reg     <= {`SCD_COL_W{1'b0}};
      cas_bank_reg    <= {BANK_W{1'b0}};
      cas_ap_bank_reg <= {BANKS{1'b0}};
    end else begin
      cas_valid_reg <= cas_next_valid & ~pick_drop;
      cas_bank_reg <= cas_next_bank;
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
        cas_index_reg <= ins_index;
        cas_rank_reg  <= ins_rank;
        cas_bg_reg    <= ins_bg;
        cas_ba_reg    <= ins_ba;
        cas_col_reg   <= ins_col;
      end
    end
  end

  // ==========================================================================
  // Activate pick
  // ==========================================================================
  // The queue of the bus direction has the activate, and the other queue
  // fills the slots it leaves. In the tail of a drain the read queue goes
  // first, so that rows for the reads are open when the bus turns.
  //
  // A late miss of the bus direction in the write queue (a late write, or a
  // late merge read while the bus reads) goes ahead of every read that is
  // not late, in the tail too. Late reads and late merge reads take turns.
  // The turn passes only when its activate is placed, so that a refused
  // activate does not give it away.
  reg  act_turn_reg;
  reg  act_tie_reg;
  reg  act_queue_reg;

  wire act_late_tie = ~write_mode & rq_act_late & wq_act_late;
  wire act_late_wq = wq_act_late & (write_mode | ~rq_act_late | act_turn_reg);
  wire act_take_wq = wq_act_found & (~rq_act_found | (write_mode & ~tail) | act_late_wq);

  always @(posedge clk) begin
    if (!rst_n) begin
      act_turn_reg  <= 1'b0;
      act_tie_reg   <= 1'b0;
      act_queue_reg <= 1'b0;
    end else begin
      act_tie_reg   <= act_late_tie;
      act_queue_reg <= act_take_wq;
      if (act_fire && act_tie_reg) act_turn_reg <= ~act_queue_reg;
    end
  end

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

endmodule
