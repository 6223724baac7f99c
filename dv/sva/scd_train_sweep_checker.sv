// ============================================================================
// scd_train_sweep_checker.sv : result writes only from accepted windows
// ============================================================================
`include "scd_defs.vh"

module scd_train_sweep_checker (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         sweep_end,
    input logic [`SCD_DQ_BYTES-1:0]     lane_wr_mask,
    input logic [`SCD_DQ_BYTES-1:0]     lane_pending,
    input logic [    `SCD_DQ_W-1:0]     rdq_wr_mask,
    input logic [  `SCD_DQ_W*3-1:0]     codes,
    input logic [    `SCD_DQ_W-1:0]     used
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  genvar g;
  generate
    for (g = 0; g < `SCD_DQ_W; g = g + 1) begin : g_bit
      a_bit_result_accepted :
      assert property (rdq_wr_mask[g] |-> sweep_end && codes[g*3+:3] == 3'd0 && used[g])
      else $error("RDQ result of bit %0d written from a failed window", g);
    end
    for (g = 0; g < `SCD_DQ_BYTES; g = g + 1) begin : g_lane
      a_lane_result_accepted :
      assert property (lane_wr_mask[g] |-> sweep_end && codes[g*24+:3] == 3'd0 && used[g*8])
      else $error("result of lane %0d written from a failed window", g);

      a_failed_lane_not_written :
      assert property (lane_pending[g] |-> !lane_wr_mask[g])
      else $error("failed lane %0d given a result", g);
    end
  endgenerate

endmodule
