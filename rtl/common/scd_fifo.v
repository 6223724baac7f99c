// ============================================================================
// scd_fifo.v : synchronous valid/ready FIFO
// ============================================================================
module scd_fifo #(
    parameter WIDTH          = 8,
    parameter DEPTH          = 4,
    parameter WRITE_ON_READY = 0,
    parameter PTR_W          = $clog2(DEPTH),
    parameter COUNT_W        = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [COUNT_W-1:0] count
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] count_reg;

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  assign s_ready = (count_reg != DEPTH[COUNT_W-1:0]);
  assign m_valid = (count_reg != {COUNT_W{1'b0}});
  assign m_data  = mem_reg[rd_ptr_reg];
  assign count   = count_reg;

  // Pointers and occupancy
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // Storage
  // With WRITE_ON_READY the free entry at the write pointer is written in
  // every clock with s_ready, and a push only moves the pointer, so a late
  // s_valid drives no data enable.
  wire mem_write = WRITE_ON_READY ? s_ready : push;

  always @(posedge clk) begin
    if (mem_write) begin
      mem_reg[wr_ptr_reg] <= s_data;
    end
  end

endmodule
