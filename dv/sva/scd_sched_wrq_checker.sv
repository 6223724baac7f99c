// ============================================================================
// scd_sched_wrq_checker.sv : write queue invariants
// ============================================================================
`include "scd_defs.vh"

module scd_sched_wrq_checker #(
    parameter ENTRIES = 48,
    parameter COUNT_W = 7
) (
    input logic               clk,
    input logic               rst_n,
    input logic [ENTRIES-1:0] waiting,
    input logic [COUNT_W-1:0] pending_count,
    input logic               freeze,
    input logic               flush,
    input logic [ENTRIES-1:0] done_state,
    input logic [ENTRIES-1:0] full,
    input logic [ENTRIES-1:0] freeing,
    input logic [ENTRIES-1:0] write_back,
    input logic               cas_issue,
    input logic [ENTRIES-1:0] cas_issue_one_hot,
    input logic [ENTRIES-1:0] live,
    input logic               free_ge1,
    input logic               free_ge2,
    input logic [`SCD_IDX_W-1:0] free_index
);

  // Watermark count equals the entries still owing their write
  a_pending_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending_count == COUNT_W'($countones(waiting)));

  // No write retires while frozen, unless a halt flushes the queues
  a_freeze_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
      freeze && !flush |-> !(|(freeing & done_state)));

  // A rolled-back write is written again before it retires
  logic [ENTRIES-1:0] redo;
  wire  [ENTRIES-1:0] write_issue = {ENTRIES{cas_issue}} & cas_issue_one_hot & full & ~done_state;

  always_ff @(posedge clk) begin
    if (!rst_n) redo <= '0;
    else redo <= (redo | write_back) & ~write_issue & ~({ENTRIES{flush}} & freeing);
  end

  a_redo_before_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flush |-> !(|(redo & freeing & done_state)));

  // Offered entry is the lowest free one, counted from the entry states.
  // The free registers hold their reset value in the first clock after reset.
  logic started;

  always_ff @(posedge clk) started <= rst_n;

  function automatic int lowest_free(logic [ENTRIES-1:0] used);
    for (int i = 0; i < ENTRIES; i++) if (!used[i]) return i;
    return 0;
  endfunction

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n || !started)
      free_ge1 == ($countones(~live) >= 1) && free_ge2 == ($countones(~live) >= 2));

  a_free_index :
  assert property (@(posedge clk) disable iff (!rst_n || !started)
      free_ge1 |-> 32'(free_index) == lowest_free(live));

endmodule

bind scd_sched_wrq scd_sched_wrq_checker #(
    .ENTRIES(ENTRIES),
    .COUNT_W(COUNT_W)
) u_scd_sched_wrq_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .waiting          (waiting),
    .pending_count    (pending_count),
    .freeze           (freeze),
    .flush            (flush),
    .done_state       (done_state),
    .full             (full),
    .freeing          (freeing),
    .write_back       (write_back),
    .cas_issue        (cas_issue),
    .cas_issue_one_hot(cas_issue_one_hot),
    .live             (live),
    .free_ge1         (free_ge1),
    .free_ge2         (free_ge2),
    .free_index       (free_index)
);
