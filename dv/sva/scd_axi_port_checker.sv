// ============================================================================
// scd_axi_port_checker.sv : AXI port handshake and ROB assertions
// ============================================================================
`include "scd_defs.vh"

module scd_axi_port_checker #(
    parameter [`SCD_REQ_PORT_W-1:0] PORT_ID = 3'd0
) (
    input logic                        clk,
    input logic                        rst_n,
    // AXI
    input logic [   `SCD_AXI_ID_W-1:0] awid,
    input logic [ `SCD_AXI_ADDR_W-1:0] awaddr,
    input logic [  `SCD_AXI_LEN_W-1:0] awlen,
    input logic                        awvalid,
    input logic                        awready,
    input logic [ `SCD_AXI_DATA_W-1:0] wdata,
    input logic [ `SCD_AXI_STRB_W-1:0] wstrb,
    input logic                        wvalid,
    input logic                        wready,
    input logic [   `SCD_AXI_ID_W-1:0] bid,
    input logic [                 1:0] bresp,
    input logic                        bvalid,
    input logic                        bready,
    input logic [   `SCD_AXI_ID_W-1:0] arid,
    input logic [ `SCD_AXI_ADDR_W-1:0] araddr,
    input logic [  `SCD_AXI_LEN_W-1:0] arlen,
    input logic                        arvalid,
    input logic                        arready,
    input logic [   `SCD_AXI_ID_W-1:0] rid,
    input logic [ `SCD_AXI_DATA_W-1:0] rdata,
    input logic [                 1:0] rresp,
    input logic                        rlast,
    input logic                        rvalid,
    input logic                        rready,
    // line requests
    input logic                        line_valid,
    input logic                        line_ready,
    input logic                        line_write,
    input logic [`SCD_LINE_ADDR_W-1:0] line_addr,
    input logic [ `SCD_ROB_SLOT_W-1:0] line_slot,
    input logic [     `SCD_LINE_W-1:0] line_data,
    input logic [`SCD_LINE_MASK_W-1:0] line_mask,
    // read return
    input logic                        rret_valid,
    input logic [ `SCD_REQ_PORT_W-1:0] rret_port,
    input logic [ `SCD_ROB_SLOT_W-1:0] rret_slot,
    // reorder buffer state
    input logic                        rob_alloc,
    input logic [ `SCD_ROB_SLOT_W-1:0] rob_alloc_slot,
    input logic                        rob_space,
    input logic [  `SCD_ROB_SLOTS-1:0] reserved,
    input logic [  `SCD_ROB_SLOTS-1:0] filled,
    input logic                        rob_write,
    input logic                        fold_held,
    input logic [ `SCD_ROB_SLOT_W-1:0] fold_slot,
    // queues
    input logic                        hold_push,
    input logic                        hold_ready,
    input logic                        line_push,
    input logic                        line_fifo_ready
);

  localparam SLOT_W = `SCD_ROB_SLOT_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Readies are checked in the reset clocks themselves, so these two are not
  // disabled by reset.
  a_ready_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !arready && !awready && !wready);

  // Registered here rather than with $past, which is undefined in the first
  // sampled clock.
  /* verilator lint_off PROCASSINIT */  // the checker needs a known first value
  bit was_in_reset = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) was_in_reset <= !rst_n;

  a_valid_low_after_reset :
  assert property (disable iff (1'b0) was_in_reset |-> !rvalid && !bvalid && !line_valid);

  // ==========================================================================
  // Slave outputs hold until accepted
  // ==========================================================================
  a_r_stable :
  assert property (rvalid && !rready |=> rvalid && $stable({rid, rdata, rresp, rlast}));

  a_b_stable :
  assert property (bvalid && !bready |=> bvalid && $stable({bid, bresp}));

  logic [`SCD_LINE_W+`SCD_LINE_MASK_W+`SCD_LINE_ADDR_W+`SCD_ROB_SLOT_W:0] line_payload;

  assign line_payload = {line_write, line_addr, line_slot, line_data, line_mask};

  a_line_stable :
  assert property (line_valid && !line_ready |=> line_valid && $stable(line_payload));

  // ==========================================================================
  // Master inputs hold until accepted
  // ==========================================================================
  a_ar_stable :
  assert property (arvalid && !arready |=> arvalid && $stable({arid, araddr, arlen}));

  a_aw_stable :
  assert property (awvalid && !awready |=> awvalid && $stable({awid, awaddr, awlen}));

  a_w_stable :
  assert property (wvalid && !wready |=> wvalid && $stable({wdata, wstrb}));

  // ==========================================================================
  // R bursts are contiguous
  // ==========================================================================
  logic                     in_burst_reg;
  logic [`SCD_AXI_ID_W-1:0] burst_id_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_burst_reg <= 1'b0;
      burst_id_reg <= '0;
    end else if (rvalid && rready) begin
      in_burst_reg <= !rlast;
      burst_id_reg <= rid;
    end
  end

  a_r_contiguous :
  assert property (rvalid && in_burst_reg |-> rid == burst_id_reg);

  // ==========================================================================
  // Reorder buffer
  // ==========================================================================
  a_slot_free_on_alloc :
  assert property (rob_alloc |-> !reserved[rob_alloc_slot]);

  a_read_line_slot :
  assert property (rob_alloc |=> line_valid && !line_write && line_slot == $past(rob_alloc_slot));

  a_rret_reserved :
  assert property (rret_valid && rret_port == PORT_ID |->
      reserved[rret_slot] && !filled[rret_slot]);

  a_write_reserved :
  assert property (rob_write |-> reserved[rret_slot]);

  a_filled_subset :
  assert property ((filled & ~reserved) == '0);

  // A WRAP read from an upper half keeps its first line until the last beat.
  a_fold_slot_held :
  assert property (fold_held |-> reserved[fold_slot] && filled[fold_slot]);

  // A slot is offered only while one is free.
  a_space_when_free :
  assert property (rob_space == !(&reserved));

  // ==========================================================================
  // Queues never overflow
  // ==========================================================================
  a_hold_room :
  assert property (hold_push |-> hold_ready);

  a_line_room :
  assert property (line_push |-> line_fifo_ready);

endmodule

bind scd_axi_port scd_axi_port_checker #(
    .PORT_ID(PORT_ID)
) u_scd_axi_port_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .awid           (s_axi_awid),
    .awaddr         (s_axi_awaddr),
    .awlen          (s_axi_awlen),
    .awvalid        (s_axi_awvalid),
    .awready        (s_axi_awready),
    .wdata          (s_axi_wdata),
    .wstrb          (s_axi_wstrb),
    .wvalid         (s_axi_wvalid),
    .wready         (s_axi_wready),
    .bid            (s_axi_bid),
    .bresp          (s_axi_bresp),
    .bvalid         (s_axi_bvalid),
    .bready         (s_axi_bready),
    .arid           (s_axi_arid),
    .araddr         (s_axi_araddr),
    .arlen          (s_axi_arlen),
    .arvalid        (s_axi_arvalid),
    .arready        (s_axi_arready),
    .rid            (s_axi_rid),
    .rdata          (s_axi_rdata),
    .rresp          (s_axi_rresp),
    .rlast          (s_axi_rlast),
    .rvalid         (s_axi_rvalid),
    .rready         (s_axi_rready),
    .line_valid     (m_line_valid),
    .line_ready     (m_line_ready),
    .line_write     (m_line_write),
    .line_addr      (m_line_addr),
    .line_slot      (m_line_slot),
    .line_data      (m_line_data),
    .line_mask      (m_line_mask),
    .rret_valid     (rret_valid),
    .rret_port      (rret_port),
    .rret_slot      (rret_slot),
    .rob_alloc      (rd_grant),
    .rob_alloc_slot (rob_alloc_slot),
    .rob_space      (rob_space),
    .reserved       (u_rd_ret.reserved_reg),
    .filled         (u_rd_ret.filled_reg),
    .rob_write      (u_rd_ret.rob_write),
    .fold_held      (u_rd_ret.started_reg && u_rd_ret.cur_fold_reg),
    .fold_slot      (u_rd_ret.fold_slot_reg),
    .hold_push      (u_rd_ret.hold_push),
    .hold_ready     (u_rd_ret.hold_ready),
    .line_push      (u_wr.u_line_fifo.s_valid),
    .line_fifo_ready(u_wr.line_ready)
);
