// ============================================================================
// scd_sched_wrq_sum.v : write queue summaries, counts and free pick
// ============================================================================
`include "scd_defs.vh"

module scd_sched_wrq_sum #(
    parameter RANKS   = 2,
    parameter ENTRIES = 48,
    parameter BANKS   = 32,
    parameter BANK_W  = 5,
    parameter COUNT_W = $clog2(ENTRIES + 1),
    parameter MERGE_W = 3
) (
    input wire clk,
    input wire rst_n,

    // entry flags
    input wire [ENTRIES*BANK_W-1:0] bank_flat,
    input wire [       ENTRIES-1:0] rank_flat,
    input wire [       ENTRIES-1:0] live,
    input wire [       ENTRIES-1:0] waiting,
    input wire [       ENTRIES-1:0] write_ok,
    input wire [       ENTRIES-1:0] rmw_ok,
    input wire [       ENTRIES-1:0] late,
    input wire [       ENTRIES-1:0] hit_now,
    input wire [       ENTRIES-1:0] hit_pending,
    input wire [       ENTRIES-1:0] miss_pending,
    input wire [       ENTRIES-1:0] reserving,
    input wire [       ENTRIES-1:0] early_hit,
    input wire [       ENTRIES-1:0] free_next,
    input wire [       ENTRIES-1:0] read_back,
    input wire [       ENTRIES-1:0] write_back,
    input wire [       ENTRIES-1:0] report,

    // count events
    input wire               ins_valid,
    input wire               write_issue,
    input wire [ENTRIES-1:0] dropped,

    // bank summaries
    output wire [BANKS-1:0] bank_hit,
    output wire [BANKS-1:0] bank_hit2,
    output wire [BANKS-1:0] bank_miss,
    output wire [BANKS-1:0] bank_late_miss,
    output wire [BANKS-1:0] bank_late_hit,
    output wire [BANKS-1:0] bank_early_hit,

    // status
    output wire                  write_ready_any,
    output wire                  write_any,
    output wire                  write_late_any,
    output wire                  rmw_any,
    output wire                  rmw_late_any,
    output wire                  live_any,
    output wire [     RANKS-1:0] rank_pending,
    output reg  [   COUNT_W-1:0] pending_count,
    output wire [   MERGE_W-1:0] merge_back,
    output wire                  fail_any,
    output wire [`SCD_IDX_W-1:0] fail_index,
    output reg                   free_ge1,
    output reg                   free_ge2,
    output reg  [`SCD_IDX_W-1:0] free_index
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
      .late_miss     (reserving),
      .late_hit      (late & hit_now),
      .early_hit     (early_hit),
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
  assign write_ready_any = |(write_ok & hit_now);
  assign write_any       = |write_ok;
  assign write_late_any  = |(write_ok & late);
  assign rmw_any         = |rmw_ok;
  assign rmw_late_any    = |(rmw_ok & late);
  assign live_any        = |live;

  genvar gr;
  generate
    for (gr = 0; gr < RANKS; gr = gr + 1) begin : g_rank
      localparam RANK_ID = gr;
      assign rank_pending[gr] = |(waiting & ((RANK_ID == 1) ? rank_flat : ~rank_flat));
    end
  endgenerate

  // ==========================================================================
  // Watermark count
  // ==========================================================================
  // Every count event is registered and added in the next clock, so the
  // count register and its output see no insert, issue or free of the
  // current clock. The output is the register plus the registered events,
  // which is the exact count of waiting entries in every clock.
  wire [COUNT_W-1:0] write_back_count;
  wire [COUNT_W-1:0] drop_count;

  scd_sched_count #(
      .WIDTH  (ENTRIES),
      .COUNT_W(COUNT_W)
  ) u_write_back (
      .flag (write_back),
      .count(write_back_count)
  );

  // A scrub merge frees one entry, while a halt flush can free many at once.
  scd_sched_count #(
      .WIDTH  (ENTRIES),
      .COUNT_W(COUNT_W)
  ) u_drop (
      .flag (dropped),
      .count(drop_count)
  );

  reg [COUNT_W-1:0] count_reg;
  reg               ins_reg;
  reg               issue_reg;
  reg [COUNT_W-1:0] back_reg;
  reg [COUNT_W-1:0] drop_reg;

  always @* begin
    pending_count = count_reg + {{(COUNT_W - 1) {1'b0}}, ins_reg} + back_reg -
        {{(COUNT_W - 1) {1'b0}}, issue_reg} - drop_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
      ins_reg   <= 1'b0;
      issue_reg <= 1'b0;
      back_reg  <= {COUNT_W{1'b0}};
      drop_reg  <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= pending_count;
      ins_reg   <= ins_valid;
      issue_reg <= write_issue;
      back_reg  <= write_back_count;
      drop_reg  <= drop_count;
    end
  end

  // Merge reads rolled back; at most the merge limit is ever outstanding
  scd_sched_count #(
      .WIDTH  (ENTRIES),
      .COUNT_W(MERGE_W)
  ) u_merge_back (
      .flag (read_back),
      .count(merge_back)
  );

  // ==========================================================================
  // Failed merge reads, one reported per clock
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
  // Free entry, registered for the arbiter
  // ==========================================================================
  // Two picks from the entry states, one with the entry on offer and one
  // without it. The insert only selects between them, so the line match that
  // decides a scrub drop reaches the free registers through one multiplexer.
  wire [ENTRIES-1:0] offer_hot;

  genvar gf;
  generate
    for (gf = 0; gf < ENTRIES; gf = gf + 1) begin : g_offer
      localparam [`SCD_IDX_W-1:0] OFFER_ID = gf;
      assign offer_hot[gf] = (free_index == OFFER_ID);
    end
  endgenerate

  wire                  keep_any;
  wire                  keep_two;
  wire [`SCD_IDX_W-1:0] keep_first;
  wire                  taken_any;
  wire                  taken_two;
  wire [`SCD_IDX_W-1:0] taken_first;

  // free_next holds the entries free now and those freeing in this clock
  scd_sched_first #(
      .WIDTH  (ENTRIES),
      .INDEX_W(`SCD_IDX_W)
  ) u_free (
      .flag (free_next),
      .any  (keep_any),
      .two  (keep_two),
      .index(keep_first)
  );

  scd_sched_first #(
      .WIDTH  (ENTRIES),
      .INDEX_W(`SCD_IDX_W)
  ) u_free_taken (
      .flag ((free_next & live) | (~live & ~offer_hot)),
      .any  (taken_any),
      .two  (taken_two),
      .index(taken_first)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      free_ge1   <= 1'b0;
      free_ge2   <= 1'b0;
      free_index <= {`SCD_IDX_W{1'b0}};
    end else if (ins_valid) begin
      free_ge1   <= taken_any;
      free_ge2   <= taken_two;
      free_index <= taken_first;
    end else begin
      free_ge1   <= keep_any;
      free_ge2   <= keep_two;
      free_index <= keep_first;
    end
  end

endmodule
