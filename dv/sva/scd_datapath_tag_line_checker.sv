// ============================================================================
// scd_datapath_tag_line_checker.sv : release queue head assertions
// ============================================================================
`include "scd_defs.vh"

module scd_datapath_tag_line_checker #(
    parameter LINE_DEPTH = 16,
    parameter LINE_W     = 648
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              queue_write,
    input logic                              queue_pop,
    input logic                              queue_s_ready,
    input logic                              queue_m_valid,
    input logic [                LINE_W-1:0] line_word,
    input logic [                LINE_W-1:0] queue_m_data,
    input logic [$clog2(LINE_DEPTH + 1)-1:0] count_reg
);

  // Plain queue of the pushed lines
  localparam PTR_W = $clog2(LINE_DEPTH);

  logic [LINE_W-1:0] model_mem       [LINE_DEPTH];
  logic [ PTR_W-1:0] model_wr_reg;
  logic [ PTR_W-1:0] model_rd_reg;
  logic [   PTR_W:0] model_count_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_wr_reg    <= '0;
      model_rd_reg    <= '0;
      model_count_reg <= '0;
    end else begin
      if (queue_write && queue_s_ready) begin
        model_mem[model_wr_reg] <= line_word;
        model_wr_reg            <= model_wr_reg + 1'b1;
      end
      if (queue_pop && queue_m_valid) begin
        model_rd_reg <= model_rd_reg + 1'b1;
      end
      model_count_reg <= model_count_reg + (PTR_W + 1)'(queue_write && queue_s_ready) -
          (PTR_W + 1)'(queue_pop && queue_m_valid);
    end
  end

  a_line_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg == model_count_reg);

  a_line_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_m_valid |-> (queue_m_data == model_mem[model_rd_reg]));

endmodule

bind scd_datapath_tag_line scd_datapath_tag_line_checker #(
    .LINE_DEPTH(LINE_DEPTH),
    .LINE_W    (LINE_W)
) u_scd_datapath_tag_line_checker (.*);
