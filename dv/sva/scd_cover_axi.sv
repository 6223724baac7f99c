// ============================================================================
// scd_cover_axi.sv : AXI port and reset cover points
// ============================================================================
`include "scd_defs.vh"

module scd_cover_axi (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [`SCD_PORTS-1:0]                 awvalid,
    input logic [`SCD_PORTS-1:0]                 awready,
    input logic [`SCD_PORTS*`SCD_AXI_ADDR_W-1:0] awaddr,
    input logic [`SCD_PORTS*`SCD_AXI_LEN_W-1:0]  awlen,
    input logic [`SCD_PORTS*3-1:0]               awsize,
    input logic [`SCD_PORTS*2-1:0]               awburst,
    input logic [`SCD_PORTS-1:0]                 awlock,
    input logic [`SCD_PORTS-1:0]                 wvalid,
    input logic [`SCD_PORTS-1:0]                 wready,
    input logic [`SCD_PORTS-1:0]                 bvalid,
    input logic [`SCD_PORTS-1:0]                 bready,
    input logic [`SCD_PORTS-1:0]                 arvalid,
    input logic [`SCD_PORTS-1:0]                 arready,
    input logic [`SCD_PORTS*`SCD_AXI_ADDR_W-1:0] araddr,
    input logic [`SCD_PORTS*`SCD_AXI_LEN_W-1:0]  arlen,
    input logic [`SCD_PORTS*3-1:0]               arsize,
    input logic [`SCD_PORTS*2-1:0]               arburst,
    input logic [`SCD_PORTS-1:0]                 arlock,
    input logic [`SCD_PORTS-1:0]                 rvalid,
    input logic [`SCD_PORTS-1:0]                 rready,
    input logic                                  psel
);
  localparam int PORTS = `SCD_PORTS;
  localparam int AW    = `SCD_AXI_ADDR_W;
  localparam int LW    = `SCD_AXI_LEN_W;

  // ==========================================================================
  // Accepted bursts
  // ==========================================================================
  typedef struct packed {
    logic          valid;
    logic [AW-1:0] addr;
    logic [LW-1:0] len;
    logic [2:0]    size;
    logic [1:0]    burst;
    logic          lock;
  } burst_t;

  burst_t aw_go[PORTS];
  burst_t ar_go[PORTS];

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      aw_go[p] = '{awvalid[p] && awready[p], awaddr[p*AW+:AW], awlen[p*LW+:LW], awsize[p*3+:3],
                   awburst[p*2+:2], awlock[p]};
      ar_go[p] = '{arvalid[p] && arready[p], araddr[p*AW+:AW], arlen[p*LW+:LW], arsize[p*3+:3],
                   arburst[p*2+:2], arlock[p]};
    end
  end

  function automatic bit wrap_of(burst_t b, int len);
    return b.valid && b.burst == `SCD_BURST_WRAP && b.size == 3'd5 && int'(b.len) == len;
  endfunction

  function automatic bit crosses_4k(burst_t b);
    return b.valid && b.burst == `SCD_BURST_INCR && b.size == 3'd5 &&
        int'(b.addr[11:5]) + int'(b.len) + 1 > 128;
  endfunction

  logic [PORTS-1:0] wrap2, wrap4, wrap8, wrap16, wrap_upper_write, incr_page, narrow, cross_page, exclusive;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      wrap2[p]            = wrap_of(aw_go[p], 1) || wrap_of(ar_go[p], 1);
      wrap4[p]            = wrap_of(aw_go[p], 3) || wrap_of(ar_go[p], 3);
      wrap8[p]            = wrap_of(aw_go[p], 7) || wrap_of(ar_go[p], 7);
      wrap16[p]           = wrap_of(aw_go[p], 15) || wrap_of(ar_go[p], 15);
      wrap_upper_write[p] = aw_go[p].valid && aw_go[p].burst == `SCD_BURST_WRAP && aw_go[p].size == 3'd5 &&
          aw_go[p].len >= 3 && aw_go[p].addr[5];
      incr_page[p]        = (aw_go[p].valid && aw_go[p].burst == `SCD_BURST_INCR && aw_go[p].size == 3'd5 &&
                             aw_go[p].len == 127 && aw_go[p].addr[11:0] == 12'h0) ||
          (ar_go[p].valid && ar_go[p].burst == `SCD_BURST_INCR && ar_go[p].size == 3'd5 &&
           ar_go[p].len == 127 && ar_go[p].addr[11:0] == 12'h0);
      narrow[p]           = (aw_go[p].valid && aw_go[p].size != 3'd5) || (ar_go[p].valid && ar_go[p].size != 3'd5);
      cross_page[p]       = crosses_4k(aw_go[p]) || crosses_4k(ar_go[p]);
      exclusive[p]        = (aw_go[p].valid && aw_go[p].lock) || (ar_go[p].valid && ar_go[p].lock);
    end
  end

  // ==========================================================================
  // Reset history
  // ==========================================================================
  // Counters stand in for $past, which is unreliable at time 0. The first
  // clock after reset is the second edge with rst_n high, because the edge
  // that samples rst_n high still sees every ready at its reset value.
  int high_clocks = 0;
  int busy_clocks = 0;
  bit reset_in_traffic = 0;

  always @(posedge clk) begin
    high_clocks <= rst_n ? high_clocks + 1 : 0;
    if (rst_n) busy_clocks <= |{awvalid, wvalid, arvalid, rvalid, bvalid} ? busy_clocks + 1 : 0;
    if (!rst_n && high_clocks > 0) reset_in_traffic <= busy_clocks > 0;
  end

  wire first_clock = rst_n && high_clocks == 1;

  // ==========================================================================
  // Burst types and lengths
  // ==========================================================================
  cover_axi_wrap_2: cover property (@(posedge clk) disable iff (!rst_n) |wrap2);
  cover_axi_wrap_4: cover property (@(posedge clk) disable iff (!rst_n) |wrap4);
  cover_axi_wrap_8: cover property (@(posedge clk) disable iff (!rst_n) |wrap8);
  cover_axi_wrap_16: cover property (@(posedge clk) disable iff (!rst_n) |wrap16);
  cover_axi_wrap_upper_write: cover property (@(posedge clk) disable iff (!rst_n) |wrap_upper_write);
  cover_axi_incr_page: cover property (@(posedge clk) disable iff (!rst_n) |incr_page);
  cover_axi_narrow: cover property (@(posedge clk) disable iff (!rst_n) |narrow);
  cover_axi_cross_4k: cover property (@(posedge clk) disable iff (!rst_n) |cross_page);
  cover_axi_exclusive: cover property (@(posedge clk) disable iff (!rst_n) |exclusive);

  // ==========================================================================
  // Backpressure on every channel
  // ==========================================================================
  cover_axi_aw_stall: cover property (@(posedge clk) disable iff (!rst_n) |(awvalid & ~awready));
  cover_axi_w_stall: cover property (@(posedge clk) disable iff (!rst_n) |(wvalid & ~wready));
  cover_axi_ar_stall: cover property (@(posedge clk) disable iff (!rst_n) |(arvalid & ~arready));
  cover_axi_r_stall: cover property (@(posedge clk) disable iff (!rst_n) |(rvalid & ~rready));
  cover_axi_b_stall: cover property (@(posedge clk) disable iff (!rst_n) |(bvalid & ~bready));

  // ==========================================================================
  // Reset in traffic and the first clock after it
  // ==========================================================================
  cover_reset_mid_traffic: cover property (@(posedge clk) disable iff (!rst_n) first_clock && reset_in_traffic);
  cover_reset_first_access: cover property (@(posedge clk) disable iff (!rst_n)
                                            first_clock && (|awvalid || |arvalid || psel));
endmodule
