// ============================================================================
// scd_cover_arb.sv : arbiter and scrub race cover points
// ============================================================================
`include "scd_defs.vh"

module scd_cover_arb (
    input logic                           clk,
    input logic                           rst_n,
    input logic [`SCD_PORTS-1:0]          s_line_valid,
    input logic                           m_ins_valid,
    input logic                           m_ins_urgent,
    input logic                           info_wr_en,
    input logic                           info_wr_write,
    input logic [`SCD_REQ_PORT_W-1:0]     info_wr_port,
    input logic [`SCD_LINE_ADDR_W-1:0]    info_wr_addr,
    input logic [`SCD_LINE_MASK_W-1:0]    wdb_wr_mask
);
  localparam int RECENT = 8;

  // a scrub and a partial write of one line this close are in the queues together
  localparam longint RACE_GAP = 64;

  wire scrub_ins   = info_wr_en && info_wr_write && info_wr_port == `SCD_PORT_SCRUB;
  wire partial_ins = info_wr_en && info_wr_write && info_wr_port != `SCD_PORT_SCRUB && wdb_wr_mask != '1;

  // ==========================================================================
  // Recent scrubs and partial writes
  // ==========================================================================
  longint                       now;
  logic [`SCD_LINE_ADDR_W-1:0]  scrub_line;
  longint                       scrub_time;
  logic [`SCD_LINE_ADDR_W-1:0]  partial_line[RECENT];
  longint                       partial_time[RECENT];
  int                           partial_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      now          <= 0;
      scrub_time   <= -1000;
      partial_next <= 0;
      for (int i = 0; i < RECENT; i++) partial_time[i] <= -1000;
    end else begin
      now <= now + 1;
      if (scrub_ins) begin
        scrub_line <= info_wr_addr;
        scrub_time <= now;
      end
      if (partial_ins) begin
        partial_line[partial_next] <= info_wr_addr;
        partial_time[partial_next] <= now;
        partial_next               <= (partial_next + 1) % RECENT;
      end
    end
  end

  bit scrub_after_partial;

  always_comb begin
    scrub_after_partial = 0;
    for (int i = 0; i < RECENT; i++)
      if (scrub_ins && partial_line[i] == info_wr_addr && now - partial_time[i] <= RACE_GAP)
        scrub_after_partial = 1;
  end

  // ==========================================================================
  // Ports and races
  // ==========================================================================
  cover_arb_four_ports: cover property (@(posedge clk) disable iff (!rst_n) s_line_valid == '1);
  cover_arb_urgent: cover property (@(posedge clk) disable iff (!rst_n) m_ins_valid && m_ins_urgent);
  cover_ecc_rmw_scrub_race_write_first: cover property (@(posedge clk) disable iff (!rst_n) scrub_after_partial);
  cover_ecc_rmw_scrub_race_scrub_first: cover property (@(posedge clk) disable iff (!rst_n)
                                                        partial_ins && scrub_line == info_wr_addr &&
                                                        now - scrub_time <= RACE_GAP);
endmodule
