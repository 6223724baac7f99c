// ============================================================================
// scd_datapath_wr.v : write data buffer and outgoing write beats
// ============================================================================
`include "scd_defs.vh"

module scd_datapath_wr #(
    parameter ECC_EN     = 1,
    parameter DBI_EN     = 1,
    parameter WCRC_EN    = 1,
    parameter WR_ENTRIES = 48
) (
    input wire clk,
    input wire rst_n,

    /* verilator lint_off UNUSEDSIGNAL */  // ECC, CRC, DM and write DBI enables only
    input wire [  `SCD_FEAT_W-1:0] cfg_feat,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`SCD_DQ_BYTES-1:0] pda_mask,

    // Training bursts
    input wire [ `SCD_BURST_W-1:0] trn_wdata,
    input wire [`SCD_DQ_BYTES-1:0] trn_pda_mask,

    // New lines from the arbiter
    input wire                        wdb_wr_en,
    /* verilator lint_off UNUSEDSIGNAL */  // upper bits unused in small builds
    input wire [      `SCD_IDX_W-1:0] wdb_wr_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [     `SCD_LINE_W-1:0] wdb_wr_data,
    input wire [`SCD_LINE_MASK_W-1:0] wdb_wr_mask,

    // Merge write-back, full mask
    input wire                   mrg_wr_en,
    /* verilator lint_off UNUSEDSIGNAL */  // upper bits unused in small builds
    input wire [ `SCD_IDX_W-1:0] mrg_wr_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`SCD_LINE_W-1:0] mrg_wr_data,
    input wire                   mrg_wr_poison,

    // Merge read request
    input  wire                  mrg_rd_req,
    /* verilator lint_off UNUSEDSIGNAL */  // upper bits unused in small builds
    input  wire [`SCD_IDX_W-1:0] mrg_rd_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                  mrg_rd_gnt,

    // Slot bus
    input wire [           `SCD_PHASES-1:0] slot_valid,
    input wire [`SCD_PHASES*`SCD_CMD_W-1:0] slot_cmd,
    input wire [`SCD_PHASES*`SCD_SRC_W-1:0] slot_src,
    input wire [`SCD_PHASES*`SCD_TAG_W-1:0] slot_tag,

    // Forward read request
    input  wire                  fwd_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // upper bits unused in small builds
    input  wire [`SCD_IDX_W-1:0] fwd_wr_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                  fwd_space,
    output wire                  fwd_ready,

    // Buffer read data, valid in the clock after the read
    output wire [     `SCD_LINE_W-1:0] wdb_rd_data,
    output wire [`SCD_LINE_MASK_W-1:0] wdb_rd_mask,
    output wire                        wdb_rd_poison,

    // Write beats to the DFI unit
    output reg                         m_wbeat_valid,
    output reg [                  1:0] m_wbeat_phase,
    output reg [     `SCD_BURST_W-1:0] m_wbeat_data,
    output reg [`SCD_BURST_MASK_W-1:0] m_wbeat_mask_n,
    output reg                         m_wbeat_bl10,
    output reg [`SCD_PHASE_DATA_W-1:0] m_wbeat_tail_data,
    output reg [`SCD_PHASE_MASK_W-1:0] m_wbeat_tail_mask_n
);

  // ==========================================================================
  // Sizes and fields
  // ==========================================================================
  localparam WDB_ADDR_W = $clog2(WR_ENTRIES);
  localparam WDB_W = `SCD_LINE_W + `SCD_LINE_MASK_W + 1;
  localparam WDB_DATA_LSB = 0;
  localparam WDB_MASK_LSB = `SCD_LINE_W;
  localparam WDB_POISON = `SCD_LINE_W + `SCD_LINE_MASK_W;
  localparam LANES = `SCD_DQ_BYTES;
  localparam [7:0] POISON_FLIP = 8'h03;

  // ==========================================================================
  // Slot bus decode
  // ==========================================================================
  reg                      wr_hit;
  reg                      pda_hit;
  reg                      train_hit;
  reg                      err_hit;
  reg     [           1:0] hit_phase;
  /* verilator lint_off UNUSEDSIGNAL */  // upper index bits are unused in small builds
  reg     [`SCD_IDX_W-1:0] hit_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  integer                  p;
  always @(*) begin
    wr_hit    = 1'b0;
    pda_hit   = 1'b0;
    train_hit = 1'b0;
    err_hit   = 1'b0;
    hit_phase = 2'd0;
    hit_slot  = {`SCD_IDX_W{1'b0}};
    for (p = `SCD_PHASES - 1; p >= 0; p = p - 1) begin
      if (slot_valid[p] &&
          ((slot_cmd[p*`SCD_CMD_W+:`SCD_CMD_W] == `SCD_CMD_WR) ||
           (slot_cmd[p*`SCD_CMD_W+:`SCD_CMD_W] == `SCD_CMD_WRA))) begin
        wr_hit    = 1'b1;
        pda_hit   = 1'b0;
        train_hit = (slot_src[p*`SCD_SRC_W+:`SCD_SRC_W] == `SCD_SRC_TRAIN);
        err_hit   = 1'b0;
        hit_phase = p[1:0];
        hit_slot  = slot_tag[p*`SCD_TAG_W+:`SCD_IDX_W];
      end else if (slot_valid[p] && !wr_hit &&
                   (slot_cmd[p*`SCD_CMD_W+:`SCD_CMD_W] == `SCD_CMD_MRS) &&
                   ((slot_src[p*`SCD_SRC_W+:`SCD_SRC_W] == `SCD_SRC_INIT) ||
                    (slot_src[p*`SCD_SRC_W+:`SCD_SRC_W] == `SCD_SRC_TRAIN) ||
                    (slot_src[p*`SCD_SRC_W+:`SCD_SRC_W] == `SCD_SRC_ERR)) &&
                   slot_tag[p*`SCD_TAG_W+`SCD_TAG_PDA]) begin
        pda_hit   = 1'b1;
        train_hit = (slot_src[p*`SCD_SRC_W+:`SCD_SRC_W] == `SCD_SRC_TRAIN);
        err_hit   = (slot_src[p*`SCD_SRC_W+:`SCD_SRC_W] == `SCD_SRC_ERR);
        hit_phase = p[1:0];
        hit_slot  = slot_tag[p*`SCD_TAG_W+:`SCD_IDX_W];
      end
    end
  end

  // ==========================================================================
  // Buffer ports
  // ==========================================================================
  // Read port: outgoing writes, then merges, then forwards
  wire                  merge_read = mrg_rd_req && !wr_hit;
  wire                  fwd_read = fwd_valid && fwd_ready;
  wire [WDB_ADDR_W-1:0] rd_addr;

  assign mrg_rd_gnt = merge_read;
  assign fwd_ready = !wr_hit && !merge_read && fwd_space;
  assign rd_addr    = wr_hit ? hit_slot[WDB_ADDR_W-1:0] :
                      merge_read ? mrg_rd_slot[WDB_ADDR_W-1:0] :
                      fwd_wr_entry[WDB_ADDR_W-1:0];

  // Write port: new lines win, the merge unit never asks in the same clock
  wire                  ram_wr_en = wdb_wr_en || mrg_wr_en;
  wire [WDB_ADDR_W-1:0] ram_wr_addr;
  wire [     WDB_W-1:0] ram_wr_data;
  wire [     WDB_W-1:0] ram_rd_data;

  assign ram_wr_addr = wdb_wr_en ? wdb_wr_slot[WDB_ADDR_W-1:0] : mrg_wr_slot[WDB_ADDR_W-1:0];
  assign ram_wr_data = wdb_wr_en ? {1'b0, wdb_wr_mask, wdb_wr_data} :
                       {mrg_wr_poison, {`SCD_LINE_MASK_W{1'b1}}, mrg_wr_data};

  scd_ram_1r1w #(
      .DEPTH(WR_ENTRIES),
      .WIDTH(WDB_W)
  ) u_wdb (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (wr_hit || merge_read || fwd_read),
      .rd_addr(rd_addr),
      .rd_data(ram_rd_data)
  );

  assign wdb_rd_data   = ram_rd_data[WDB_DATA_LSB+:`SCD_LINE_W];
  assign wdb_rd_mask   = ram_rd_data[WDB_MASK_LSB+:`SCD_LINE_MASK_W];
  assign wdb_rd_poison = ram_rd_data[WDB_POISON];

  // ==========================================================================
  // Burst stage: buffer read in flight
  // ==========================================================================
  reg       burst_valid_reg;
  reg       burst_pda_reg;
  reg       burst_train_reg;
  reg       burst_err_reg;
  reg [1:0] burst_phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_valid_reg <= 1'b0;
      burst_pda_reg   <= 1'b0;
      burst_train_reg <= 1'b0;
      burst_err_reg   <= 1'b0;
      burst_phase_reg <= 2'd0;
    end else begin
      burst_valid_reg <= wr_hit || pda_hit;
      burst_pda_reg   <= pda_hit;
      burst_train_reg <= train_hit;
      burst_err_reg   <= err_hit;
      burst_phase_reg <= hit_phase;
    end
  end

  // Feature selects
  wire ecc_on = (ECC_EN != 0) && cfg_feat[`SCD_FEAT_ECC];
  wire dm_on = cfg_feat[`SCD_FEAT_DM];
  wire wdbi_on = (DBI_EN != 0) && cfg_feat[`SCD_FEAT_WDBI] && !dm_on;
  wire crc_on = (WCRC_EN != 0) && cfg_feat[`SCD_FEAT_WCRC];

  // ==========================================================================
  // Encode stage: SECDED check byte per beat
  // ==========================================================================
  wire [`SCD_BURST_W-1:0] enc_data;
  wire [`SCD_BURST_MASK_W-1:0] enc_written;

  genvar b;
  genvar l;
  generate
    for (b = 0; b < `SCD_BEATS; b = b + 1) begin : g_beat
      wire [`SCD_DATA_W-1:0] beat_data = wdb_rd_data[b*`SCD_DATA_W+:`SCD_DATA_W];
      wire [7:0] beat_mask = wdb_rd_mask[b*8+:8];
      wire [`SCD_ECC_W-1:0] beat_check;

      if (ECC_EN != 0) begin : g_ecc
        wire [`SCD_ECC_W-1:0] code;

        scd_secded_enc u_enc (
            .data (beat_data),
            .check(code)
        );

        // A poisoned line keeps an uncorrectable pattern in the DRAM
        assign beat_check = !ecc_on ? {`SCD_ECC_W{1'b0}} :
                            wdb_rd_poison ? (code ^ POISON_FLIP) : code;
      end else begin : g_no_ecc
        assign beat_check = {`SCD_ECC_W{1'b0}};
      end

      assign enc_data[b*`SCD_DQ_W+:`SCD_DQ_W] = {beat_check, beat_data};

      // With ECC off the check lane is never written
      assign enc_written[b*LANES+:LANES] = {ecc_on ? (|beat_mask) : 1'b0, beat_mask};
    end
  endgenerate

  // ==========================================================================
  // Source select: encoded line or training burst
  // ==========================================================================
  wire [`SCD_BURST_W-1:0] burst_data = burst_train_reg ? trn_wdata : enc_data;
  wire [`SCD_BURST_MASK_W-1:0] burst_written = burst_train_reg ? {`SCD_BURST_MASK_W{1'b1}} :
                                                                    enc_written;
  // The error unit's PDA MRS restores MR3 on every device
  wire [`SCD_DQ_BYTES-1:0] burst_pda_mask = burst_train_reg ? trn_pda_mask :
                                            burst_err_reg ? {`SCD_DQ_BYTES{1'b1}} : pda_mask;

  // ==========================================================================
  // DBI stage: write inversion per lane and beat
  // ==========================================================================
  wire [`SCD_BURST_W-1:0] dbi_data;
  wire [`SCD_BURST_MASK_W-1:0] dbi_n;

  generate
    for (l = 0; l < `SCD_BEATS * LANES; l = l + 1) begin : g_lane
      if (DBI_EN != 0) begin : g_dbi
        scd_dbi u_dbi (
            .enable  (wdbi_on),
            .data    (burst_data[l*8+:8]),
            .data_out(dbi_data[l*8+:8]),
            .dbi_n   (dbi_n[l])
        );
      end else begin : g_no_dbi
        assign dbi_data[l*8+:8] = burst_data[l*8+:8];
        assign dbi_n[l]         = 1'b1;
      end
    end
  endgenerate

  // ==========================================================================
  // Frame stage: PDA override and mask pins
  // ==========================================================================
  reg [`SCD_BURST_W-1:0] frame_data;
  reg [`SCD_BURST_MASK_W-1:0] frame_mask_n;

  integer beat;
  integer lane;
  always @(*) begin
    frame_data   = dbi_data;
    frame_mask_n = {`SCD_BURST_MASK_W{1'b1}};
    beat         = 0;
    lane         = 0;
    if (burst_pda_reg) begin
      for (beat = 0; beat < `SCD_BEATS; beat = beat + 1) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          frame_data[(beat*LANES+lane)*8+:8] = {7'h7f, !burst_pda_mask[lane]};
        end
      end
    end else if (dm_on) begin
      frame_mask_n = burst_written;
    end else if (wdbi_on) begin
      frame_mask_n = dbi_n;
    end
  end

  // ==========================================================================
  // CRC stage: BL10 tail per device
  // ==========================================================================
  // Beat 8 carries CRC bit k on DQk and a high DM_n/DBI_n pin, and beat 9
  // is all ones. A PDA burst is framed the same way.
  localparam BEAT_W = `SCD_DQ_W;

  wire [BEAT_W-1:0] crc_beat;

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_crc
      if (WCRC_EN != 0) begin : g_wcrc
        reg     [63:0] lane_data;
        reg     [ 7:0] lane_mask_n;
        integer        transfer;

        always @(*) begin
          for (transfer = 0; transfer < `SCD_BEATS; transfer = transfer + 1) begin
            lane_data[transfer*8+:8] = frame_data[(transfer*LANES+l)*8+:8];
            lane_mask_n[transfer]    = frame_mask_n[transfer*LANES+l];
          end
        end

        scd_wcrc u_wcrc (
            .mask_on(dm_on || wdbi_on),
            .data   (lane_data),
            .mask_n (lane_mask_n),
            .crc    (crc_beat[l*8+:8])
        );
      end else begin : g_no_wcrc
        assign crc_beat[l*8+:8] = 8'hff;
      end
    end
  endgenerate

  // ==========================================================================
  // Output register
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      m_wbeat_valid <= 1'b0;
      m_wbeat_phase <= 2'd0;
      m_wbeat_bl10  <= 1'b0;
    end else begin
      m_wbeat_valid <= burst_valid_reg;
      m_wbeat_phase <= burst_phase_reg;
      m_wbeat_bl10  <= burst_valid_reg && crc_on;
    end
  end

  always @(posedge clk) begin
    if (burst_valid_reg) begin
      m_wbeat_data        <= frame_data;
      m_wbeat_mask_n      <= frame_mask_n;
      m_wbeat_tail_data   <= {{BEAT_W{1'b1}}, crc_beat};
      m_wbeat_tail_mask_n <= {`SCD_PHASE_MASK_W{1'b1}};
    end
  end

endmodule
