// ============================================================================
// scd_bank_timer.v : down-counter of remaining CK with phase masks
// ============================================================================
`include "scd_defs.vh"

module scd_bank_timer #(
    parameter WIDTH = 8
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   a_upd,
    input  wire [      WIDTH-1:0] a_rem,
    input  wire [`SCD_PHASES-1:0] a_mask,
    input  wire [`SCD_PHASES-1:0] a_soon,
    input  wire                   b_upd,
    input  wire [      WIDTH-1:0] b_rem,
    input  wire [`SCD_PHASES-1:0] b_mask,
    input  wire [`SCD_PHASES-1:0] b_soon,
    input  wire                   r_upd,
    input  wire [      WIDTH-1:0] r_rem,
    input  wire [`SCD_PHASES-1:0] r_mask,
    input  wire [`SCD_PHASES-1:0] r_soon,
    output wire [`SCD_PHASES-1:0] mask,
    output wire [`SCD_PHASES-1:0] soon
);

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  // rem_reg holds the CK still to wait, counted from phase 0 of the current
  // clock. Phase q of the current clock is legal when q >= rem_reg. The two
  // masks hold the legal phases of the current clock and of the next one.
  localparam [WIDTH-1:0] FOUR = 4;

  reg  [WIDTH-1:0] rem_reg;
  reg  [WIDTH-1:0] rem_next;
  reg  [      3:0] mask_reg;
  reg  [      3:0] soon_reg;

  wire             rem_ge4 = |rem_reg[WIDTH-1:2];
  wire [WIDTH-1:0] rem_dec = rem_ge4 ? rem_reg - FOUR : {WIDTH{1'b0}};

  // --------------------------------------------------------------------------
  // Masks of the next two clocks without a new command
  // --------------------------------------------------------------------------
  wire             high_zero = ~|rem_reg[WIDTH-1:4];
  wire [      3:0] rem_low = rem_reg[3:0];
  wire [      3:0] idle_mask;
  wire [      3:0] hint;

  genvar q;
  generate
    for (q = 0; q < 4; q = q + 1) begin : g_phase
      assign idle_mask[q] = high_zero & (rem_low <= q + 4);
      assign hint[q]      = high_zero & (rem_low <= q + 8);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Update
  // --------------------------------------------------------------------------
  // The two command sources never load one timer in the same clock. The
  // restart after a timing load comes last, because it is formed from
  // registers only and no command is placed in its clock.
  wire [WIDTH-1:0] rem_idle = r_upd ? r_rem : rem_dec;
  wire [      3:0] mask_idle = r_upd ? r_mask : idle_mask;
  wire [      3:0] soon_idle = r_upd ? r_soon : hint;

  always @(*) begin
    rem_next = a_upd ? a_rem : b_upd ? b_rem : rem_idle;
  end

  wire [3:0] mask_next;
  wire [3:0] soon_next;

  assign mask_next = a_upd ? a_mask : b_upd ? b_mask : mask_idle;
  assign soon_next = a_upd ? a_soon : b_upd ? b_soon : soon_idle;
  assign mask      = mask_reg;
  assign soon      = soon_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rem_reg  <= {WIDTH{1'b0}};
      mask_reg <= 4'b1111;
      soon_reg <= 4'b1111;
    end else begin
      rem_reg  <= rem_next;
      mask_reg <= mask_next;
      soon_reg <= soon_next;
    end
  end

endmodule
