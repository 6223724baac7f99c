// ============================================================================
// scd_reset_map.v : sync reset flops as flop plus kept reset gate
// ============================================================================
// The reset term of every flop with a synchronous reset or set is placed as
// its own AND2 or OR2 cell in front of the flop. Folded into the next-state
// logic by ABC, the reset could land inside a complex gate whose other inputs
// are unknown, and a gate-level simulation started from X would then never
// leave reset.

// ----------------------------------------------------------------------------
// Reset or set only
// ----------------------------------------------------------------------------
(* techmap_celltype = "$_SDFF_PP0_ $_SDFF_PP1_ $_SDFF_PN0_ $_SDFF_PN1_" *)
module scd_reset_map_sdff (
    input  wire C,
    input  wire D,
    input  wire R,
    output wire Q
);
  parameter _TECHMAP_CELLTYPE_ = "";

  localparam RESET_LOW = _TECHMAP_CELLTYPE_[23:16] == "N";
  localparam RESET_ONE = _TECHMAP_CELLTYPE_[15:8] == "1";

  wire reset_on = RESET_LOW ? ~R : R;
  wire forced;

  generate
    if (RESET_ONE) begin : g_set
      OR2x2_ASAP7_75t_R reset_gate (
          .A(D),
          .B(reset_on),
          .Y(forced)
      );
    end else begin : g_reset
      AND2x2_ASAP7_75t_R reset_gate (
          .A(D),
          .B(~reset_on),
          .Y(forced)
      );
    end
  endgenerate

  \$_DFF_P_ flop (
      .C(C),
      .D(forced),
      .Q(Q)
  );
endmodule

// ----------------------------------------------------------------------------
// Reset over enable
// ----------------------------------------------------------------------------
(* techmap_celltype = "$_SDFFE_PP0P_ $_SDFFE_PP1P_ $_SDFFE_PN0P_ $_SDFFE_PN1P_ $_SDFFE_PP0N_ $_SDFFE_PP1N_ $_SDFFE_PN0N_ $_SDFFE_PN1N_" *)
module scd_reset_map_sdffe (
    input  wire C,
    input  wire D,
    input  wire E,
    input  wire R,
    output wire Q
);
  parameter _TECHMAP_CELLTYPE_ = "";

  localparam RESET_LOW  = _TECHMAP_CELLTYPE_[31:24] == "N";
  localparam RESET_ONE  = _TECHMAP_CELLTYPE_[23:16] == "1";
  localparam ENABLE_LOW = _TECHMAP_CELLTYPE_[15:8] == "N";

  wire reset_on = RESET_LOW ? ~R : R;
  wire enable_on = ENABLE_LOW ? ~E : E;
  wire next = enable_on ? D : Q;
  wire forced;

  generate
    if (RESET_ONE) begin : g_set
      OR2x2_ASAP7_75t_R reset_gate (
          .A(next),
          .B(reset_on),
          .Y(forced)
      );
    end else begin : g_reset
      AND2x2_ASAP7_75t_R reset_gate (
          .A(next),
          .B(~reset_on),
          .Y(forced)
      );
    end
  endgenerate

  \$_DFF_P_ flop (
      .C(C),
      .D(forced),
      .Q(Q)
  );
endmodule

// ----------------------------------------------------------------------------
// Enable over reset
// ----------------------------------------------------------------------------
(* techmap_celltype = "$_SDFFCE_PP0P_ $_SDFFCE_PP1P_ $_SDFFCE_PN0P_ $_SDFFCE_PN1P_ $_SDFFCE_PP0N_ $_SDFFCE_PP1N_ $_SDFFCE_PN0N_ $_SDFFCE_PN1N_" *)
module scd_reset_map_sdffce (
    input  wire C,
    input  wire D,
    input  wire E,
    input  wire R,
    output wire Q
);
  parameter _TECHMAP_CELLTYPE_ = "";

  localparam RESET_LOW  = _TECHMAP_CELLTYPE_[31:24] == "N";
  localparam RESET_ONE  = _TECHMAP_CELLTYPE_[23:16] == "1";
  localparam ENABLE_LOW = _TECHMAP_CELLTYPE_[15:8] == "N";

  wire reset_on = RESET_LOW ? ~R : R;
  wire enable_on = ENABLE_LOW ? ~E : E;
  wire forced;

  generate
    if (RESET_ONE) begin : g_set
      OR2x2_ASAP7_75t_R reset_gate (
          .A(D),
          .B(reset_on),
          .Y(forced)
      );
    end else begin : g_reset
      AND2x2_ASAP7_75t_R reset_gate (
          .A(D),
          .B(~reset_on),
          .Y(forced)
      );
    end
  endgenerate

  \$_DFF_P_ flop (
      .C(C),
      .D(enable_on ? forced : Q),
      .Q(Q)
  );
endmodule
