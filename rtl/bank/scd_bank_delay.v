// ============================================================================
// scd_bank_delay.v : timer load values for a placed command
// ============================================================================
`include "scd_defs.vh"

module scd_bank_delay #(
    parameter WIDTH = 8,
    parameter COUNT = 1
) (
    input  wire [      COUNT*WIDTH-1:0] delay,
    input  wire [      `SCD_PHASES-1:0] phase,
    output reg  [      COUNT*WIDTH-1:0] rem,
    output reg  [COUNT*`SCD_PHASES-1:0] mask,
    output reg  [COUNT*`SCD_PHASES-1:0] soon
);

  // --------------------------------------------------------------------------
  // Candidates per phase, selected by the one-hot placed phase
  // --------------------------------------------------------------------------
  // A command at phase p with delay D allows the next one from CK p + D, that
  // is p + D - 4 CK into the next clock. The soon mask gives the legal phases
  // of the clock after that.
  localparam [WIDTH-1:0] FOUR = 4;

  integer           k;
  integer           p;
  integer           q;
  reg     [WIDTH:0] sum;

  always @(*) begin
    rem  = {COUNT * WIDTH{1'b0}};
    mask = {COUNT * `SCD_PHASES{1'b0}};
    soon = {COUNT * `SCD_PHASES{1'b0}};
    sum  = {(WIDTH + 1) {1'b0}};
    q    = 0;
    for (k = 0; k < COUNT; k = k + 1) begin
      for (p = 0; p < `SCD_PHASES; p = p + 1) begin
        sum = {1'b0, delay[k*WIDTH+:WIDTH]} + p[WIDTH:0];
        if (phase[p]) begin
          if (sum > 4) begin
            rem[k*WIDTH+:WIDTH] = sum[WIDTH-1:0] - FOUR;
          end
          for (q = 0; q < `SCD_PHASES; q = q + 1) begin
            mask[k*`SCD_PHASES+q] = (sum <= q[WIDTH:0] + 4);
            soon[k*`SCD_PHASES+q] = (sum <= q[WIDTH:0] + 8);
          end
        end
      end
    end
  end

endmodule
