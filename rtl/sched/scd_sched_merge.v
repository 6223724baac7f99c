// ============================================================================
// scd_sched_merge.v : merge read credits and write hold
// ============================================================================
module scd_sched_merge #(
    parameter MERGE_W = 3
) (
    input wire clk,
    input wire rst_n,

    input wire               cas_valid,
    input wire               cas_queue,
    input wire               cas_write,
    input wire               cas_fire,
    input wire               rmw_done_valid,
    input wire [MERGE_W-1:0] merge_back,

    output wire               merge_room,
    output reg                merge_hold_reg,
    output reg  [MERGE_W-1:0] merge_count_reg
);

  // Read-modify-write and scrub reads are counted from column accept to
  // rmw_done, and at most MERGE_LIMIT are out, so the data path's merge
  // queue of eight lines cannot overflow. The merge needs a buffer read in
  // a clock with no WR on the slot bus and a buffer write in a clock with no
  // new line, and both of those win. When a merge is owed and none has
  // completed for MERGE_WAIT clocks, write column commands and write inserts
  // are held back for up to MERGE_HOLD clocks so that it can finish.
  localparam [MERGE_W-1:0] MERGE_LIMIT = 3'd4;
  localparam WAIT_W = 6;
  localparam [WAIT_W-1:0] MERGE_WAIT = 6'd32;
  localparam [WAIT_W-1:0] MERGE_HOLD = 6'd8;

  reg  [WAIT_W-1:0] merge_wait_reg;

  wire              merge_issue = cas_fire & cas_queue & ~cas_write;
  wire              merge_shown = cas_valid & cas_queue & ~cas_write;
  wire [ MERGE_W:0] merge_used = {1'b0, merge_count_reg} + {{MERGE_W{1'b0}}, merge_shown};
  wire              merge_owed = (merge_count_reg != {MERGE_W{1'b0}});
  wire [WAIT_W-1:0] merge_phase_end = merge_hold_reg ? MERGE_HOLD - 1'b1 : MERGE_WAIT - 1'b1;

  assign merge_room = (merge_used < {1'b0, MERGE_LIMIT});

  always @(posedge clk) begin
    if (!rst_n) merge_count_reg <= {MERGE_W{1'b0}};
    else
      merge_count_reg <= merge_count_reg + {{(MERGE_W - 1) {1'b0}}, merge_issue} -
          {{(MERGE_W - 1) {1'b0}}, rmw_done_valid} - merge_back;
  end

  always @(posedge clk) begin
    if (!rst_n || !merge_owed || rmw_done_valid) begin
      merge_wait_reg <= {WAIT_W{1'b0}};
      merge_hold_reg <= 1'b0;
    end else if (merge_wait_reg == merge_phase_end) begin
      merge_wait_reg <= {WAIT_W{1'b0}};
      merge_hold_reg <= ~merge_hold_reg;
    end else begin
      merge_wait_reg <= merge_wait_reg + {{(WAIT_W - 1) {1'b0}}, 1'b1};
    end
  end

endmodule
