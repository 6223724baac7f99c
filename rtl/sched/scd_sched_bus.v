// ============================================================================
// scd_sched_bus.v : bus direction, watermarks and turn timers
// ============================================================================
module scd_sched_bus #(
    parameter COUNT_W = 6,
    parameter STALL_W = 5
) (
    input wire clk,
    input wire rst_n,

    input wire [        7:0] wr_high,
    input wire [        7:0] wr_low,
    input wire [COUNT_W-1:0] write_count,

    // queue status
    input wire rq_ready_any,
    input wire rq_dram_any,
    input wire rq_late_any,
    input wire wq_write_ready_any,
    input wire wq_write_any,
    input wire wq_write_late_any,
    input wire wq_rmw_any,
    input wire wq_rmw_late_any,
    input wire wq_act_found,
    input wire cas_fire,

    // direction state
    output reg               write_mode_reg,
    output reg               write_any_reg,
    output reg               drain_reg,
    output reg               tail_reg,
    output reg [STALL_W-1:0] stall_reg
);

  // Writes take the bus at the high watermark (a drain, left at the low
  // watermark) or while no read is ready and a write is. Ages are compared
  // only inside a direction. A late entry of the other direction turns the
  // bus once the current direction has placed MIN_RUN column commands, and
  // a direction that holds late entries keeps the bus for MIN_RUN column
  // commands after a turn. Late entries of both directions then alternate
  // in runs instead of turning the bus for every entry that ages.
  //
  // A drain ends early in its last TAIL_LINES writes when no write had an
  // activate candidate or an open row in the previous clock and reads are
  // waiting, so that the activate slots go to reads instead of waiting for
  // the busy banks of the last few writes.
  //
  // The bus also turns when the current direction has placed no column
  // command for STALL_LIMIT clocks and the other one has work, because a
  // late hit of one direction can hold the bank that a late miss of the
  // other needs.
  localparam [STALL_W-1:0] STALL_LIMIT = 5'd16;
  localparam RUN_W = 4;
  localparam [RUN_W-1:0] MIN_RUN = 4'd8;
  localparam [7:0] TAIL_LINES = 8'd4;

  reg write_stuck_reg;
  reg [RUN_W-1:0] run_reg;
  wire [COUNT_W+7:0] write_total = {8'd0, write_count};
  wire write_high = (wr_high != 8'd0) & (write_total >= {{COUNT_W{1'b0}}, wr_high});
  wire write_low = (write_total <= {{COUNT_W{1'b0}}, wr_low});
  wire write_tail = (write_total <= {{COUNT_W{1'b0}}, wr_low} + {{COUNT_W{1'b0}}, TAIL_LINES});
  wire stalled = (stall_reg >= STALL_LIMIT);
  wire run_done = (run_reg == MIN_RUN);

  // A late merge read counts as a late read, so a stream of full writes
  // cannot keep the bus from it.
  wire read_late_any = rq_late_any | wq_rmw_late_any;
  wire hold_read = ~run_done & read_late_any;
  wire hold_write = ~run_done & wq_write_late_any;
  wire drain_stuck = drain_reg & write_tail & write_stuck_reg & rq_dram_any;

  wire to_write = wq_write_any & (stalled | (wq_write_late_any & run_done) | (~hold_read &
      (write_high | (~rq_ready_any & wq_write_ready_any))));
  wire to_read = ~wq_write_any | (stalled & (rq_dram_any | wq_rmw_any)) |
      (read_late_any & run_done) | drain_stuck |
      (~hold_write & (drain_reg ? write_low : (rq_ready_any & (~wq_write_ready_any | write_low))));

  always @(posedge clk) begin
    if (!rst_n) begin
      write_mode_reg  <= 1'b0;
      drain_reg       <= 1'b0;
      write_any_reg   <= 1'b0;
      stall_reg       <= {STALL_W{1'b0}};
      run_reg         <= {RUN_W{1'b0}};
      tail_reg        <= 1'b0;
      write_stuck_reg <= 1'b0;
    end else begin
      write_any_reg <= wq_write_any;
      if (!write_mode_reg) begin
        if (to_write) begin
          write_mode_reg <= 1'b1;
          drain_reg      <= write_high;
        end
      end else if (to_read) begin
        write_mode_reg <= 1'b0;
        drain_reg      <= 1'b0;
      end else if (write_high) begin
        drain_reg <= 1'b1;
      end
      tail_reg        <= write_mode_reg & drain_reg & write_tail & ~to_read;
      write_stuck_reg <= ~wq_act_found & ~wq_write_ready_any;
      if (cas_fire || (write_mode_reg ? to_read : to_write)) stall_reg <= {STALL_W{1'b0}};
      else if (!stalled) stall_reg <= stall_reg + {{(STALL_W - 1) {1'b0}}, 1'b1};
      if (write_mode_reg ? to_read : to_write) run_reg <= {RUN_W{1'b0}};
      else if (cas_fire && !run_done) run_reg <= run_reg + {{(RUN_W - 1) {1'b0}}, 1'b1};
    end
  end

endmodule
