// ============================================================================
// scd_bank_timer_array.v : array of phase-mask down-counters
// ============================================================================
`include "scd_defs.vh"
`include "scd_bank_defs.vh"

module scd_bank_timer_array #(
    parameter COUNT  = 1,
    // 5-bit width of each timer, timer 0 lowest
    parameter WIDTHS = {COUNT{5'd8}},
    // load source of each timer for its scheduler and maintenance updates
    parameter A_SRC  = {COUNT{`SCD_BSRC_IDLE}},
    parameter B_SRC  = {COUNT{`SCD_BSRC_IDLE}},
    // restart source of each timer at a timing load
    parameter R_SRC  = {COUNT{`SCD_BSRC_IDLE}}
) (
    input  wire                               clk,
    input  wire                               rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // each array reads only its own sources
    input  wire [         `SCD_BSRC_N*16-1:0] src_rem,
    input  wire [`SCD_BSRC_N*`SCD_PHASES-1:0] src_mask,
    input  wire [`SCD_BSRC_N*`SCD_PHASES-1:0] src_soon,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                  COUNT-1:0] a_upd,
    input  wire [                  COUNT-1:0] b_upd,
    /* verilator lint_off UNUSEDSIGNAL */  // each array reads only its own restarts
    input  wire [        `SCD_BSRC_RST_N-1:0] restart,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [      COUNT*`SCD_PHASES-1:0] mask,
    output wire [      COUNT*`SCD_PHASES-1:0] soon
);

  localparam NP = `SCD_PHASES;
  localparam SRC_W = `SCD_BSRC_W;

  genvar k;
  generate
    for (k = 0; k < COUNT; k = k + 1) begin : g_timer
      localparam WIDTH = WIDTHS[k*5+:5];
      localparam [SRC_W-1:0] A = A_SRC[k*SRC_W+:SRC_W];
      localparam [SRC_W-1:0] B = B_SRC[k*SRC_W+:SRC_W];
      localparam [SRC_W-1:0] R = R_SRC[k*SRC_W+:SRC_W];
      localparam R_ON = (R != `SCD_BSRC_IDLE);
      localparam R_BIT = R_ON ? R - `SCD_BSRC_R8_BASE : 0;

      scd_bank_timer #(
          .WIDTH(WIDTH)
      ) u_timer (
          .clk   (clk),
          .rst_n (rst_n),
          .a_upd (a_upd[k]),
          .a_rem (src_rem[A*16+:WIDTH]),
          .a_mask(src_mask[A*NP+:NP]),
          .a_soon(src_soon[A*NP+:NP]),
          .b_upd (b_upd[k]),
          .b_rem (src_rem[B*16+:WIDTH]),
          .b_mask(src_mask[B*NP+:NP]),
          .b_soon(src_soon[B*NP+:NP]),
          .r_upd (R_ON && restart[R_BIT]),
          .r_rem (src_rem[R*16+:WIDTH]),
          .r_mask(src_mask[R*NP+:NP]),
          .r_soon(src_soon[R*NP+:NP]),
          .mask  (mask[k*NP+:NP]),
          .soon  (soon[k*NP+:NP])
      );
    end
  endgenerate

endmodule
