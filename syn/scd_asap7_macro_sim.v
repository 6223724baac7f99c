// ============================================================================
// scd_asap7_macro_sim.v : ASAP7 register file macro simulation models
// ============================================================================
// The platform's own register file models do not compile. These hold
// rdata_out while ren_in is low, as the RAM wrapper assumes, and turn the
// whole array or the read word to X on an unknown enable or address, so a
// gate-level reset check cannot pass on an optimistic X.

module fakeregfile_32x46 #(
    parameter BITS       = 46,
    parameter WORD_DEPTH = 32,
    parameter ADDR_WIDTH = 5
) (
    input  wire                  wclk,
    input  wire                  wen_in,
    input  wire [ADDR_WIDTH-1:0] waddr_in,
    input  wire [      BITS-1:0] wdata_in,
    input  wire [      BITS-1:0] wmask_in,
    input  wire                  rclk,
    input  wire                  ren_in,
    input  wire [ADDR_WIDTH-1:0] raddr_in,
    output reg  [      BITS-1:0] rdata_out
);
  reg     [BITS-1:0] mem[0:WORD_DEPTH-1];
  integer            word;

  always @(posedge wclk) begin
    if (wen_in === 1'bx || (wen_in === 1'b1 && ^waddr_in === 1'bx)) begin
      for (word = 0; word < WORD_DEPTH; word = word + 1) begin
        mem[word] <= {BITS{1'bx}};
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'bx || (ren_in === 1'b1 && ^raddr_in === 1'bx)) begin
      rdata_out <= {BITS{1'bx}};
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end
endmodule

module fakeregfile_64x64 #(
    parameter BITS       = 64,
    parameter WORD_DEPTH = 64,
    parameter ADDR_WIDTH = 6
) (
    input  wire                  wclk,
    input  wire                  wen_in,
    input  wire [ADDR_WIDTH-1:0] waddr_in,
    input  wire [      BITS-1:0] wdata_in,
    input  wire [      BITS-1:0] wmask_in,
    input  wire                  rclk,
    input  wire                  ren_in,
    input  wire [ADDR_WIDTH-1:0] raddr_in,
    output reg  [      BITS-1:0] rdata_out
);
  reg     [BITS-1:0] mem[0:WORD_DEPTH-1];
  integer            word;

  always @(posedge wclk) begin
    if (wen_in === 1'bx || (wen_in === 1'b1 && ^waddr_in === 1'bx)) begin
      for (word = 0; word < WORD_DEPTH; word = word + 1) begin
        mem[word] <= {BITS{1'bx}};
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'bx || (ren_in === 1'b1 && ^raddr_in === 1'bx)) begin
      rdata_out <= {BITS{1'bx}};
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end
endmodule

module fakeregfile_128x64 #(
    parameter BITS       = 64,
    parameter WORD_DEPTH = 128,
    parameter ADDR_WIDTH = 7
) (
    input  wire                  wclk,
    input  wire                  wen_in,
    input  wire [ADDR_WIDTH-1:0] waddr_in,
    input  wire [      BITS-1:0] wdata_in,
    input  wire [      BITS-1:0] wmask_in,
    input  wire                  rclk,
    input  wire                  ren_in,
    input  wire [ADDR_WIDTH-1:0] raddr_in,
    output reg  [      BITS-1:0] rdata_out
);
  reg     [BITS-1:0] mem[0:WORD_DEPTH-1];
  integer            word;

  always @(posedge wclk) begin
    if (wen_in === 1'bx || (wen_in === 1'b1 && ^waddr_in === 1'bx)) begin
      for (word = 0; word < WORD_DEPTH; word = word + 1) begin
        mem[word] <= {BITS{1'bx}};
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'bx || (ren_in === 1'b1 && ^raddr_in === 1'bx)) begin
      rdata_out <= {BITS{1'bx}};
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end
endmodule
