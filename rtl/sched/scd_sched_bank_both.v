// ============================================================================
// scd_sched_bank_both.v : bank summaries over both scheduler queues
// ============================================================================
`include "scd_defs.vh"

module scd_sched_bank_both #(
    parameter BANKS = 32
) (
    input wire clk,
    input wire rst_n,
    input wire write_mode,

    // per-queue summaries
    input wire [BANKS-1:0] rq_bank_hit,
    input wire [BANKS-1:0] rq_bank_hit2,
    input wire [BANKS-1:0] rq_bank_miss,
    input wire [BANKS-1:0] rq_bank_late_miss,
    input wire [BANKS-1:0] rq_bank_late_hit,
    input wire [BANKS-1:0] rq_bank_early_hit,
    input wire [BANKS-1:0] wq_bank_hit,
    input wire [BANKS-1:0] wq_bank_hit2,
    input wire [BANKS-1:0] wq_bank_miss,
    input wire [BANKS-1:0] wq_bank_late_miss,
    input wire [BANKS-1:0] wq_bank_late_hit,
    input wire [BANKS-1:0] wq_bank_early_hit,
    input wire [BANKS-1:0] act_bank_ok,
    input wire [BANKS-1:0] reserve_spent,
    input wire [BANKS-1:0] last_read,

    // merged summaries
    output wire [BANKS-1:0] hit_any,
    output wire [BANKS-1:0] miss_any,
    output wire [BANKS-1:0] late_hit_any,
    output wire [BANKS-1:0] ap_bank,
    output reg  [BANKS-1:0] reserved_reg,
    output reg  [BANKS-1:0] early_hit_reg,
    output reg  [BANKS-1:0] rq_late_miss_reg,
    output reg  [BANKS-1:0] wq_late_miss_reg,
    output wire [BANKS-1:0] rq_act_bank_ok,
    output wire [BANKS-1:0] wq_act_bank_ok
);

  reg  [BANKS-1:0] rq_miss_reg;
  reg  [BANKS-1:0] wq_miss_reg;
  reg  [BANKS-1:0] rq_yield_reg;
  reg  [BANKS-1:0] wq_yield_reg;

  wire [BANKS-1:0] hit_two = rq_bank_hit2 | wq_bank_hit2 | (rq_bank_hit & wq_bank_hit);
  wire [BANKS-1:0] late_miss_any = (rq_bank_late_miss & {BANKS{~write_mode}}) | wq_bank_late_miss;

  assign hit_any      = rq_bank_hit | wq_bank_hit;
  assign miss_any     = rq_bank_miss | wq_bank_miss;
  assign late_hit_any = rq_bank_late_hit | wq_bank_late_hit;

  // Auto-precharge when the picked hit is the last one and a miss waits.
  assign ap_bank      = ~hit_two & miss_any;

  // A late miss of the bus direction reserves its bank, and younger hits
  // stop. Late hits of the bus direction that are older than every late
  // miss of the bank keep it open until they are served. The age order of
  // the two queues is not known, so a late miss of one queue counts as
  // older than every hit of the other.
  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_reg     <= {BANKS{1'b0}};
      early_hit_reg    <= {BANKS{1'b0}};
      rq_late_miss_reg <= {BANKS{1'b0}};
      wq_late_miss_reg <= {BANKS{1'b0}};
      rq_miss_reg      <= {BANKS{1'b0}};
      wq_miss_reg      <= {BANKS{1'b0}};
    end else begin
      reserved_reg     <= late_miss_any;
      early_hit_reg    <= (rq_bank_early_hit & {BANKS{~write_mode}}) | wq_bank_early_hit;
      rq_late_miss_reg <= rq_bank_late_miss & {BANKS{~write_mode}};
      wq_late_miss_reg <= wq_bank_late_miss;
      rq_miss_reg      <= rq_bank_miss;
      wq_miss_reg      <= wq_bank_miss;
    end
  end

  // A spent bank gives its activate to a late miss of the queue that did
  // not take its last column command. Each queue counts the late misses of
  // the other as older, so without this turn a stream of late reads would
  // reopen its own row after every third read and hold off a late merge
  // read of another row for as long as the stream lasts. A bank with late
  // misses in both queues takes turns the same way, because late reads of
  // one row each never spend a reservation.
  wire [BANKS-1:0] both_late = rq_late_miss_reg & wq_late_miss_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rq_yield_reg <= {BANKS{1'b0}};
      wq_yield_reg <= {BANKS{1'b0}};
    end else begin
      rq_yield_reg <= (reserve_spent | both_late) & last_read & wq_late_miss_reg;
      wq_yield_reg <= (reserve_spent | both_late) & ~last_read & rq_late_miss_reg;
    end
  end

  // A queue off the bus direction opens rows only in banks where the bus
  // direction had no pending miss in the previous clock, so that its row
  // cannot hold a bank the bus direction needs. Merge reads are opened
  // past pending reads in a bank that the read queue yields, and a late
  // merge read past the reads of its bank while none of them is late.
  wire [BANKS-1:0] merge_first = wq_late_miss_reg & ~rq_late_miss_reg;

  assign rq_act_bank_ok = act_bank_ok & ~(wq_miss_reg & {BANKS{write_mode}}) & ~rq_yield_reg;
  assign wq_act_bank_ok = act_bank_ok &
      ~(rq_miss_reg & {BANKS{~write_mode}} & ~rq_yield_reg & ~merge_first) & ~wq_yield_reg;

endmodule
