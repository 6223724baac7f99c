// ============================================================================
// scd_sched_fwd.v : forward request and forward wait hold
// ============================================================================
`include "scd_defs.vh"

module scd_sched_fwd (
    input wire clk,
    input wire rst_n,

    input wire [           7:0] fwd_wait,
    input wire                  rq_fwd_found,
    input wire [`SCD_IDX_W-1:0] rq_fwd_index,
    input wire [`SCD_IDX_W-1:0] rq_fwd_src,
    input wire                  fwd_ready,

    output reg                  fwd_valid_reg,
    output reg [`SCD_IDX_W-1:0] fwd_rd_reg,
    output reg [`SCD_IDX_W-1:0] fwd_wr_reg,
    output reg                  fwd_hold_reg
);

  // ==========================================================================
  // Forward request, held until taken
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      fwd_valid_reg <= 1'b0;
      fwd_rd_reg    <= {`SCD_IDX_W{1'b0}};
      fwd_wr_reg    <= {`SCD_IDX_W{1'b0}};
    end else if (!fwd_valid_reg || fwd_ready) begin
      fwd_valid_reg <= rq_fwd_found;
      fwd_rd_reg    <= rq_fwd_index;
      fwd_wr_reg    <= rq_fwd_src;
    end
  end

  // ==========================================================================
  // Forward wait: hold back one write column command
  // ==========================================================================
  reg [7:0] fwd_wait_reg;

  always @(posedge clk) begin
    if (!rst_n || !fwd_valid_reg || fwd_ready) begin
      fwd_wait_reg <= 8'd0;
      fwd_hold_reg <= 1'b0;
    end else if (fwd_wait_reg >= fwd_wait) begin
      fwd_wait_reg <= 8'd0;
      fwd_hold_reg <= 1'b1;
    end else begin
      fwd_wait_reg <= fwd_wait_reg + 8'd1;
      fwd_hold_reg <= 1'b0;
    end
  end

endmodule
