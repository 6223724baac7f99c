// ============================================================================
// scd_sched_bank_ok.v : per-bank row events, permissions and timers
// ============================================================================
`include "scd_defs.vh"

module scd_sched_bank_ok #(
    parameter RANKS           = 2,
    parameter BANKS_PER_GROUP = 4,
    parameter BANKS           = RANKS * `SCD_BANK_GROUPS * BANKS_PER_GROUP,
    parameter BANK_W          = $clog2(BANKS),
    parameter PAGE_W          = 16
) (
    input wire clk,
    input wire rst_n,

    input wire [PAGE_W-1:0] page_timeout,

    // slot bus
    input wire [           `SCD_PHASES-1:0] slot_valid,
    input wire [`SCD_PHASES*`SCD_CMD_W-1:0] slot_cmd,
    input wire [           `SCD_PHASES-1:0] slot_rank,
    input wire [ `SCD_PHASES*`SCD_BG_W-1:0] slot_bg,
    input wire [ `SCD_PHASES*`SCD_BA_W-1:0] slot_ba,

    // rank holds and bank state
    input wire [RANKS-1:0] rank_hold,
    input wire [BANKS-1:0] bank_open,
    input wire [BANKS-1:0] bank_rd_ok,
    input wire [BANKS-1:0] bank_wr_ok,
    input wire [BANKS-1:0] bank_act_ok,
    input wire [BANKS-1:0] bank_pre_ok,
    input wire [BANKS-1:0] hit_any,
    input wire [BANKS-1:0] reserved,
    input wire [BANKS-1:0] early_hit,
    input wire             cas_refused,

    // candidates on show
    input wire              cas_valid,
    input wire              cas_queue,
    input wire [BANK_W-1:0] cas_bank,
    input wire [ BANKS-1:0] cas_ap_bank,
    input wire              cas_fire,
    input wire              act_valid,
    input wire [BANK_W-1:0] act_bank,
    input wire              act_fire,
    input wire              pre_valid,
    input wire [BANK_W-1:0] pre_bank,
    input wire              pre_fire,

    // per-bank results
    output wire [BANKS-1:0] bank_clear,
    output wire [BANKS-1:0] cas_rd_bank_ok,
    output wire [BANKS-1:0] cas_wr_bank_ok,
    output wire [BANKS-1:0] act_bank_ok,
    output wire [BANKS-1:0] pre_bank_base,
    output wire [BANKS-1:0] reserve_spent,
    output reg  [BANKS-1:0] last_read_reg,
    output wire [BANKS-1:0] reserve_expired,
    output wire [BANKS-1:0] page_expired
);

  localparam BA_BITS = $clog2(BANKS_PER_GROUP);
  localparam GROUP_W = BANK_W - BA_BITS;
  localparam RANK_SHIFT = BA_BITS + `SCD_BG_W;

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

  wire [BANKS-1:0] pre_clear = pre_fire ? bank_one_hot(pre_bank) : {BANKS{1'b0}};
  wire [BANKS-1:0] ap_clear = cas_fire ? (bank_one_hot(cas_bank) & cas_ap_bank) : {BANKS{1'b0}};
  assign bank_clear = slot_clear | pre_clear | ap_clear;

  // ==========================================================================
  // Per-bank permissions
  // ==========================================================================
  // The candidates on show are not yet in the bank unit's hints, so their
  // effects are masked here: the bank group of a column command (tCCD_L),
  // the group of an activate (tRRD_L), and every bank they touch. A read
  // that the bank unit refuses in this clock masks no column command.
  wire [GROUP_W-1:0] cas_group = cas_bank[BANK_W-1:BA_BITS];
  wire [GROUP_W-1:0] act_group = act_bank[BANK_W-1:BA_BITS];

  // The precharge pick sees the rank hold one clock late, which keeps the
  // hold input off the pick path. The shown precharge is still masked with
  // the hold of the clock it is placed in, so a held rank never gets one and
  // each edge of a hold costs at most one clock of precharge picks.
  reg  [  RANKS-1:0] rank_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) rank_hold_reg <= {RANKS{1'b1}};
    else rank_hold_reg <= rank_hold;
  end

  wire [BANKS-1:0] hold_bank;

  genvar gb;
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK_ID = gb;
      localparam integer GROUP_NUM = gb >> BA_BITS;
      localparam [GROUP_W-1:0] GROUP_ID = GROUP_NUM[GROUP_W-1:0];
      localparam RANK_ID = gb >> RANK_SHIFT;

      wire shown_cas_bank = cas_valid & (cas_bank == BANK_ID);
      wire shown_act_bank = act_valid & (act_bank == BANK_ID);
      wire shown_pre_bank = pre_valid & (pre_bank == BANK_ID);
      wire shown_cas_group = cas_valid & (cas_group == GROUP_ID);
      wire placed_cas_bank = shown_cas_bank & ~cas_refused;
      wire placed_cas_group = shown_cas_group & ~cas_refused;
      wire shown_act_group = act_valid & (act_group == GROUP_ID);
      wire cas_block = placed_cas_group | shown_pre_bank | shown_act_bank |
          (placed_cas_bank & cas_ap_bank[gb]);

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
  // Reservation count
  // ==========================================================================
  // A reserved bank grants RESERVE_LIMIT column commands to the late hits
  // of its open row, counted from the reservation or from its last
  // activate, and the count then holds. A spent bank takes column commands
  // only from its early hits, the late hits that no late miss of the bus
  // direction is older than. Once none is left the bank is closed for the
  // miss, so a stream of younger late hits cannot hold it, and older late
  // hits are served from the open row before the miss.
  localparam RESERVE_W = 2;
  localparam [RESERVE_W-1:0] RESERVE_LIMIT = 2'd3;

  reg [BANKS*RESERVE_W-1:0] reserve_count_reg;

  // queue of the last column command
  always @(posedge clk) begin
    if (!rst_n) last_read_reg <= {BANKS{1'b0}};
    else if (cas_fire) last_read_reg[cas_bank] <= ~cas_queue;
  end

  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_reserve
      localparam [BANK_W-1:0] BANK_ID = gb;
      wire [RESERVE_W-1:0] count = reserve_count_reg[gb*RESERVE_W+:RESERVE_W];
      wire reset_count = !reserved[gb] || (act_fire && (act_bank == BANK_ID));
      assign reserve_spent[gb]   = reserved[gb] & (count == RESERVE_LIMIT);
      assign reserve_expired[gb] = reserve_spent[gb] & ~early_hit[gb];
      always @(posedge clk) begin
        if (!rst_n || reset_count) reserve_count_reg[gb*RESERVE_W+:RESERVE_W] <= {RESERVE_W{1'b0}};
        else if (cas_fire && (cas_bank == BANK_ID) && (count != RESERVE_LIMIT))
          reserve_count_reg[gb*RESERVE_W+:RESERVE_W] <= count + {{(RESERVE_W - 1) {1'b0}}, 1'b1};
      end
    end
  endgenerate

  // ==========================================================================
  // Page timeout
  // ==========================================================================
  reg [BANKS*PAGE_W-1:0] page_count_reg;

  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_page
      localparam [BANK_W-1:0] BANK_ID = gb;
      wire [PAGE_W-1:0] count = page_count_reg[gb*PAGE_W+:PAGE_W];
      wire reload = ~bank_open[gb] | hit_any[gb] | (cas_valid & (cas_bank == BANK_ID));

      assign page_expired[gb] = (count == {PAGE_W{1'b0}});

      always @(posedge clk) begin
        if (!rst_n) page_count_reg[gb*PAGE_W+:PAGE_W] <= {PAGE_W{1'b0}};
        else if (reload) page_count_reg[gb*PAGE_W+:PAGE_W] <= page_timeout;
        else if (!page_expired[gb])
          page_count_reg[gb*PAGE_W+:PAGE_W] <= count - {{(PAGE_W - 1) {1'b0}}, 1'b1};
      end
    end
  endgenerate

endmodule
