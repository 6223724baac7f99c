// ============================================================================
// scd_err_halt.v : channel halt and re-initialization request
// ============================================================================
`include "scd_defs.vh"

module scd_err_halt (
    input wire clk,
    input wire rst_n,

    // software requests
    input wire abandon,
    input wire init_start,
    input wire init_done,

    // controller state
    input wire rd_inflight,
    input wire queues_empty,
    input wire seq_open,
    input wire train_idle,

    // holds and requests
    output wire freeze,
    output wire flush,
    output wire seq_hold,
    output wire close,
    output wire init_restart,
    output wire halted
);

  // ==========================================================================
  // States
  // ==========================================================================
  localparam [2:0] ST_RUN = 3'd0;
  localparam [2:0] ST_STOP = 3'd1;
  localparam [2:0] ST_HALTED = 3'd2;
  localparam [2:0] ST_CLOSE = 3'd3;
  localparam [2:0] ST_RESTART = 3'd4;

  // A line granted just before the close reaches the queues two clocks
  // later, and queues_empty trails the queues by one more.
  localparam [2:0] SETTLE = 3'd4;

  reg  [2:0] state_reg;
  reg  [2:0] state_next;
  reg  [2:0] settle_reg;
  reg        reinit_reg;

  wire       running = (state_reg == ST_RUN);
  wire       stop_ask = running && init_done && (abandon || init_start);
  wire       stopped = (state_reg == ST_STOP) && !rd_inflight && !seq_open;
  wire       reinit_ask = init_start && (init_done || !running) && (state_reg != ST_RESTART);

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_RUN: begin
        if (stop_ask) begin
          state_next = ST_STOP;
        end
      end

      // Placement is frozen, and the reads already on the bus drain before
      // any queue entry is ended.
      ST_STOP: begin
        if (stopped) begin
          state_next = ST_HALTED;
        end
      end

      ST_HALTED: begin
        if (reinit_reg) begin
          state_next = ST_CLOSE;
        end
      end

      // An ended training step or drift measurement writes its taps back
      // while the channel is closed, so the PHY is not initialized again
      // under a tap write and training is idle at the restart.
      ST_CLOSE: begin
        if ((settle_reg == SETTLE) && queues_empty && train_idle) begin
          state_next = ST_RESTART;
        end
      end

      ST_RESTART: begin
        state_next = ST_RUN;
      end

      default: state_next = ST_RUN;
    endcase
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= ST_RUN;
      settle_reg <= 3'd0;
      reinit_reg <= 1'b0;
    end else begin
      state_reg <= state_next;

      if (state_reg != ST_CLOSE) begin
        settle_reg <= 3'd0;
      end else if (settle_reg != SETTLE) begin
        settle_reg <= settle_reg + 3'd1;
      end

      if (state_reg == ST_RESTART) begin
        reinit_reg <= 1'b0;
      end else if (reinit_ask) begin
        reinit_reg <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // The alert sequencer is held in reset from the clock in which the halt
  // takes over, which is a clock with no maintenance request left open. The
  // freeze lasts through the restart clock, so that the initialization's
  // rank hold is up before the scheduler may place again.
  assign freeze       = !running;
  assign flush        = (state_reg == ST_HALTED) || (state_reg == ST_CLOSE);
  assign seq_hold     = stopped || flush || (state_reg == ST_RESTART);
  assign close        = (state_reg == ST_CLOSE) || (state_reg == ST_RESTART);
  assign init_restart = (state_reg == ST_RESTART);
  assign halted       = !running;

endmodule
