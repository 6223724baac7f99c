// ============================================================================
// scd_cover_dfi.sv : DFI update, training port and register cover points
// ============================================================================
`include "scd_defs.vh"

module scd_cover_dfi (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            ctrlupd_req,
    input logic                            ctrlupd_ack,
    input logic                            phyupd_req,
    input logic                            phyupd_ack,
    input logic                            tap_valid,
    input logic                            tap_ready,
    input logic [2:0]                      tap_kind,
    input logic [7:0]                      tap_value,
    input logic                            psel,
    input logic                            penable,
    input logic                            pwrite,
    input logic                            pready,
    input logic [`SCD_APB_ADDR_W-1:0]      paddr,
    input logic [31:0]                     prdata
);
  localparam logic [`SCD_APB_ADDR_W-1:0] TRN_FAIL_LO = 12'h440;
  localparam logic [`SCD_APB_ADDR_W-1:0] TRN_FAIL_HI = 12'h45C;
  localparam logic [2:0] TAP_RDOFS = 3'd4;
  localparam logic [2:0] FAIL_ISLANDS = 3'd3;

  bit islands_read;

  always_comb begin
    islands_read = 0;
    if (psel && penable && pready && !pwrite && paddr >= TRN_FAIL_LO && paddr <= TRN_FAIL_HI)
      for (int lane = 0; lane < `SCD_DQ_BYTES; lane++)
        if (prdata[3*lane+:3] == FAIL_ISLANDS) islands_read = 1;
  end

  // ==========================================================================
  // DFI update handshakes
  // ==========================================================================
  cover_dfi_ctrlupd: cover property (@(posedge clk) disable iff (!rst_n) ctrlupd_req && ctrlupd_ack);
  cover_dfi_phyupd: cover property (@(posedge clk) disable iff (!rst_n) phyupd_req && phyupd_ack);

  // ==========================================================================
  // Training results and drift taps
  // ==========================================================================
  cover_train_two_islands: cover property (@(posedge clk) disable iff (!rst_n) islands_read);
  cover_drift_rdofs_tap: cover property (@(posedge clk) disable iff (!rst_n)
                                         tap_valid && tap_ready && tap_kind == TAP_RDOFS && tap_value != 8'h0);
endmodule
