// ============================================================================
// scd_asap7_macro_sim.v : ASAP7 register file macro simulation models
// ============================================================================
// The platform's own register file models do not compile. These hold
// rdata_out while ren_in is low, as the RAM wrapper assumes, and turn the
// whole array or the read word to X on an unknown enable or address, so a
// gate-level reset check cannot pass on an optimistic X.

module scd_asap7_regfile_sim #(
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
  reg     [BITS-1:0] mem  [0:WORD_DEPTH-1];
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

// Macros of the platform

module fakeregfile_32x46 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output wire [45:0] rdata_out
);
  scd_asap7_regfile_sim #(
      .BITS      (46),
      .WORD_DEPTH(32),
      .ADDR_WIDTH(5)
  ) u_model (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );
endmodule

module fakeregfile_64x64 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output wire [63:0] rdata_out
);
  scd_asap7_regfile_sim #(
      .BITS      (64),
      .WORD_DEPTH(64),
      .ADDR_WIDTH(6)
  ) u_model (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );
endmodule

module fakeregfile_128x64 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output wire [63:0] rdata_out
);
  scd_asap7_regfile_sim #(
      .BITS      (64),
      .WORD_DEPTH(128),
      .ADDR_WIDTH(7)
  ) u_model (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );
endmodule
