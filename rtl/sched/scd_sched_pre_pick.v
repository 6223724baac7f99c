// ============================================================================
// scd_sched_pre_pick.v : precharge pick register and stale drop
// ============================================================================
`include "scd_defs.vh"

module scd_sched_pre_pick #(
    parameter BANKS  = 32,
    parameter BANK_W = 5
) (
    input wire clk,
    input wire rst_n,

    // per-bank state
    input  wire [BANKS-1:0] bank_base,
    input  wire [BANKS-1:0] hit_any,
    input  wire [BANKS-1:0] late_hit_any,
    input  wire [BANKS-1:0] miss_any,
    input  wire [BANKS-1:0] reserved,
    input  wire [BANKS-1:0] reserve_expired,
    input  wire [BANKS-1:0] page_expired,
    output wire [BANKS-1:0] entry_ok,

    // queue picks
    input wire              rq_found,
    input wire [       1:0] rq_level,
    input wire [BANK_W-1:0] rq_bank,
    input wire              wq_found,
    input wire [       1:0] wq_level,
    input wire [BANK_W-1:0] wq_bank,
    input wire              write_mode,
    input wire              pick_drop,

    // column candidate on show
    input wire              cas_valid,
    input wire [BANK_W-1:0] cas_bank,

    // precharge candidate
    output wire              pre_valid,
    output wire [BANK_W-1:0] pre_bank
);

  // ==========================================================================
  // Bank summaries of the previous clock
  // ==========================================================================
  // The queue picks read the hit and miss summaries one clock late, so the
  // summary trees and the age pick are not in one path. A bank whose hits
  // or misses changed in that clock can be picked wrongly, and the exact
  // permission registered beside the pick drops it before it is offered.
  reg [BANKS-1:0] hit_any_reg;
  reg [BANKS-1:0] late_hit_any_reg;
  reg [BANKS-1:0] miss_any_reg;
  reg [BANKS-1:0] exact_ok_reg;

  wire [BANKS-1:0] exact_ok = bank_base & (~hit_any | (reserved & (~late_hit_any |
      reserve_expired)));

  always @(posedge clk) begin
    if (!rst_n) begin
      hit_any_reg      <= {BANKS{1'b0}};
      late_hit_any_reg <= {BANKS{1'b0}};
      miss_any_reg     <= {BANKS{1'b0}};
      exact_ok_reg     <= {BANKS{1'b0}};
    end else begin
      hit_any_reg      <= hit_any;
      late_hit_any_reg <= late_hit_any;
      miss_any_reg     <= miss_any;
      exact_ok_reg     <= exact_ok;
    end
  end

  // A late miss reserves its bank: it may be precharged even with hits
  // pending, unless a late hit still needs it.
  assign entry_ok = bank_base & (~hit_any_reg | (reserved & (~late_hit_any_reg | reserve_expired)));

  // ==========================================================================
  // Idle pages
  // ==========================================================================
  wire [ BANKS-1:0] timeout_req = bank_base & ~hit_any_reg & ~miss_any_reg & page_expired;
  wire              timeout_found;
  /* verilator lint_off UNUSEDSIGNAL */  // only one idle page is closed per clock
  wire              timeout_two;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BANK_W-1:0] timeout_bank;

  scd_sched_first #(
      .WIDTH  (BANKS),
      .INDEX_W(BANK_W)
  ) u_timeout (
      .flag (timeout_req),
      .any  (timeout_found),
      .two  (timeout_two),
      .index(timeout_bank)
  );

  // ==========================================================================
  // Pick: conflicts first, then idle pages
  // ==========================================================================
  wire take_wq = wq_found & (~rq_found | (wq_level > rq_level) |
                             ((wq_level == rq_level) & write_mode));
  wire [BANK_W-1:0] next_bank = take_wq ? wq_bank : rq_found ? rq_bank : timeout_bank;
  wire next_valid = rq_found | wq_found | timeout_found;

  reg pick_valid_reg;
  reg [BANK_W-1:0] pick_bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
      pick_bank_reg  <= {BANK_W{1'b0}};
    end else begin
      pick_valid_reg <= next_valid & ~pick_drop;
      pick_bank_reg  <= next_bank;
    end
  end

  // ==========================================================================
  // Stale drop
  // ==========================================================================
  // The pick is shown only if its bank was allowed by the exact summaries
  // of the clock it was made in. The column candidate of that clock is
  // compared here from its register, which keeps the column pick out of
  // this path and leaves the result unchanged.
  wire stale = ~exact_ok_reg[pick_bank_reg];
  wire cas_same = cas_valid & (cas_bank == pick_bank_reg);

  assign pre_valid = pick_valid_reg & ~stale & ~cas_same;
  assign pre_bank  = pick_bank_reg;

endmodule
