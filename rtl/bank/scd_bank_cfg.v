// ============================================================================
// scd_bank_cfg.v : derived command delays from the timing registers
// ============================================================================
`include "scd_defs.vh"

module scd_bank_cfg #(
    parameter WCRC_EN = 1
) (
    input  wire                      clk,
    input  wire                      rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // REFI, DLLK and spare fields are other units' own
    input  wire [`SCD_CFG_TIM_W-1:0] cfg_tim,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // only the CRC, DM and refresh-granularity bits apply here
    input  wire [   `SCD_FEAT_W-1:0] cfg_feat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               7:0] cfg_rdlat_r0,
    input  wire [               7:0] cfg_rdlat_r1,
    // single timings
    output reg  [               7:0] d_rcd,
    output reg  [               7:0] d_ras,
    output reg  [               9:0] d_rc,
    output reg  [               7:0] d_rtp,
    output reg  [               7:0] d_rp,
    output reg  [               7:0] d_rrd_l,
    output reg  [               7:0] d_rrd_s,
    output reg  [               7:0] d_faw,
    output reg  [               7:0] d_ccd_s,
    output reg  [               7:0] d_ccd_l,
    output reg  [               7:0] d_rr,
    output reg  [               7:0] d_ww,
    output reg  [               7:0] d_rtw,
    output reg  [               7:0] d_mod,
    output reg  [               7:0] d_mod_pda,
    output reg  [               7:0] d_mod_gear,
    output reg  [               7:0] d_mrd_pda,
    output reg  [               7:0] d_mrd,
    output reg  [               7:0] d_cke,
    output reg  [               7:0] d_ckesr,
    // sums over the data burst
    output reg  [               9:0] d_wr,
    output reg  [               9:0] d_apr,
    output reg  [               9:0] d_apw,
    output reg  [               9:0] d_wtr_l,
    output reg  [               9:0] d_wtr_s,
    output reg  [               9:0] d_r2r,
    output reg  [               9:0] d_w2w,
    output reg  [               9:0] d_w2r,
    output reg  [               9:0] d_rdpd,
    output reg  [               9:0] d_busy_rd,
    output reg  [               9:0] d_busy_wr,
    // read runs
    output reg  [               9:0] d_rdlat0,
    output reg  [               9:0] d_rdlat1,
    output reg  [               9:0] d_run_01,
    output reg  [               9:0] d_run_10,
    // long timings
    output reg  [              15:0] d_rfc,
    output reg  [              15:0] d_xs,
    output reg  [              15:0] d_xsdll,
    output reg  [              15:0] d_xp,
    output reg  [              15:0] d_xpr,
    output reg  [              15:0] d_zqinit,
    output reg  [              15:0] d_zqcs
);

  // --------------------------------------------------------------------------
  // Fields
  // --------------------------------------------------------------------------
  // The bus-idle count adds the slot register and the DFI output register,
  // two clocks, to the DRAM latency.
  localparam [9:0] PIPE_CK = 10'd8;
  localparam [9:0] BURST_CK = 10'd4;

  wire [ 7:0] tim_rl = cfg_tim[`SCD_TIM_RL];
  wire [ 7:0] tim_wl = cfg_tim[`SCD_TIM_WL];
  wire [ 7:0] tim_pl = cfg_tim[`SCD_TIM_PL];
  wire [ 7:0] tim_ccd_s = cfg_tim[`SCD_TIM_CCD_S];
  wire        crc_on = (WCRC_EN != 0) & cfg_feat[`SCD_FEAT_WCRC];
  wire        crc_dm = crc_on & cfg_feat[`SCD_FEAT_DM];
  wire [ 9:0] burst_wr = crc_on ? 10'd5 : 10'd4;

  // Write recovery and write-to-read take the TIM12 values while write CRC
  // and DM are both on.
  wire [ 7:0] tim_wr = crc_dm ? cfg_tim[`SCD_TIM_WR_CRC_DM] : cfg_tim[`SCD_TIM_WR];
  wire [ 7:0] tim_wtr_s = crc_dm ? cfg_tim[`SCD_TIM_WTR_S_CRC_DM] : cfg_tim[`SCD_TIM_WTR_S];
  wire [ 7:0] tim_wtr_l = crc_dm ? cfg_tim[`SCD_TIM_WTR_L_CRC_DM] : cfg_tim[`SCD_TIM_WTR_L];
  wire [ 9:0] wl_burst = {2'b00, tim_wl} + burst_wr;
  wire [ 9:0] w2r_full = wl_burst + {2'b00, cfg_tim[`SCD_TIM_W2R_RANK]};

  // A read after a write of the rank waits tCCD_S also where WL, the burst
  // and tWTR_S add up to less.
  wire [ 9:0] wtr_s_full = wl_burst + {2'b00, tim_wtr_s};
  wire [ 9:0] ccd_s_ext = {2'b00, tim_ccd_s};
  wire [ 9:0] mod_pda_full = wl_burst + {2'b00, cfg_tim[`SCD_TIM_MOD]};
  wire [ 8:0] mod_gear_full = {1'b0, cfg_tim[`SCD_TIM_MOD]} + 9'd4;

  // An MRS after a PDA MRS waits tMRD as well, which the fields allow to be
  // longer than the PDA wait.
  wire [ 7:0] mod_pda_sat = (mod_pda_full > 10'd255) ? 8'd255 : mod_pda_full[7:0];
  wire [ 7:0] tim_mrd = cfg_tim[`SCD_TIM_MRD];
  wire [ 9:0] rl_ext = {2'b00, tim_rl};
  wire [ 1:0] fgr = cfg_feat[`SCD_FEAT_FGR];

  // The precharge of an RDA or WRA starts no earlier than tRAS after the ACT,
  // so the next ACT of the bank waits tRAS + tRP where that exceeds tRC
  // (JESD79-4, READ and WRITE with auto-precharge).
  wire [ 9:0] ras_rp = {2'b00, cfg_tim[`SCD_TIM_RAS]} + {2'b00, cfg_tim[`SCD_TIM_RP]};
  wire [ 9:0] rc_ext = {2'b00, cfg_tim[`SCD_TIM_RC]};

  // A read after a full run starts its burst at least one CK after the run
  // ends. Across ranks the wait is shifted by the difference of their RDLAT.
  wire [ 9:0] rdlat_r0 = {2'b00, cfg_rdlat_r0};
  wire [ 9:0] rdlat_r1 = {2'b00, cfg_rdlat_r1};
  wire [ 9:0] run_end_r0 = rdlat_r0 + BURST_CK + 10'd1;
  wire [ 9:0] run_end_r1 = rdlat_r1 + BURST_CK + 10'd1;

  reg  [15:0] rfc_sel;

  always @(*) begin
    case (fgr)
      `SCD_FGR_2X: rfc_sel = cfg_tim[`SCD_TIM_RFC2];
      `SCD_FGR_4X: rfc_sel = cfg_tim[`SCD_TIM_RFC4];
      default:     rfc_sel = cfg_tim[`SCD_TIM_RFC1];
    endcase
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      d_rcd      <= 8'd0;
      d_ras      <= 8'd0;
      d_rc       <= 10'd0;
      d_rtp      <= 8'd0;
      d_rp       <= 8'd0;
      d_rrd_l    <= 8'd0;
      d_rrd_s    <= 8'd0;
      d_faw      <= 8'd0;
      d_ccd_s    <= 8'd0;
      d_ccd_l    <= 8'd0;
      d_rr       <= 8'd0;
      d_ww       <= 8'd0;
      d_rtw      <= 8'd0;
      d_mod      <= 8'd0;
      d_mod_pda  <= 8'd0;
      d_mod_gear <= 8'd0;
      d_mrd_pda  <= 8'd0;
      d_mrd      <= 8'd0;
      d_cke      <= 8'd0;
      d_ckesr    <= 8'd0;
      d_wr       <= 10'd0;
      d_apr      <= 10'd0;
      d_apw      <= 10'd0;
      d_wtr_l    <= 10'd0;
      d_wtr_s    <= 10'd0;
      d_r2r      <= 10'd0;
      d_w2w      <= 10'd0;
      d_w2r      <= 10'd0;
      d_rdpd     <= 10'd0;
      d_busy_rd  <= 10'd0;
      d_busy_wr  <= 10'd0;
      d_rdlat0   <= 10'd0;
      d_rdlat1   <= 10'd0;
      d_run_01   <= 10'd0;
      d_run_10   <= 10'd0;
      d_rfc      <= 16'd0;
      d_xs       <= 16'd0;
      d_xsdll    <= 16'd0;
      d_xp       <= 16'd0;
      d_xpr      <= 16'd0;
      d_zqinit   <= 16'd0;
      d_zqcs     <= 16'd0;
    end else begin
      d_rcd      <= cfg_tim[`SCD_TIM_RCD];
      d_ras      <= cfg_tim[`SCD_TIM_RAS];
      d_rc       <= (ras_rp > rc_ext) ? ras_rp : rc_ext;
      d_rtp      <= cfg_tim[`SCD_TIM_RTP];
      d_rp       <= cfg_tim[`SCD_TIM_RP];
      d_rrd_l    <= cfg_tim[`SCD_TIM_RRD_L];
      d_rrd_s    <= cfg_tim[`SCD_TIM_RRD_S];
      d_faw      <= cfg_tim[`SCD_TIM_FAW];
      d_ccd_s    <= tim_ccd_s;
      d_ccd_l    <= cfg_tim[`SCD_TIM_CCD_L];
      d_rr       <= (tim_ccd_s > 8'd4) ? tim_ccd_s : 8'd4;
      d_ww       <= (tim_ccd_s > burst_wr[7:0]) ? tim_ccd_s : burst_wr[7:0];
      d_rtw      <= cfg_tim[`SCD_TIM_RTW];
      d_mod      <= cfg_tim[`SCD_TIM_MOD];
      d_mod_pda  <= mod_pda_sat;
      d_mod_gear <= mod_gear_full[8] ? 8'd255 : mod_gear_full[7:0];
      d_mrd_pda  <= (mod_pda_sat > tim_mrd) ? mod_pda_sat : tim_mrd;
      d_mrd      <= cfg_tim[`SCD_TIM_MRD];
      d_cke      <= cfg_tim[`SCD_TIM_CKE];
      d_ckesr    <= cfg_tim[`SCD_TIM_CKESR];
      d_wr       <= wl_burst + {2'b00, tim_wr};
      d_apr      <= {2'b00, cfg_tim[`SCD_TIM_RTP]} + {2'b00, cfg_tim[`SCD_TIM_RP]};
      d_apw      <= wl_burst + {2'b00, tim_wr} + {2'b00, cfg_tim[`SCD_TIM_RP]};
      d_wtr_l    <= wl_burst + {2'b00, tim_wtr_l};
      d_wtr_s    <= (wtr_s_full > ccd_s_ext) ? wtr_s_full : ccd_s_ext;
      d_r2r      <= BURST_CK + {2'b00, cfg_tim[`SCD_TIM_R2R_RANK]};
      d_w2w      <= burst_wr + {2'b00, cfg_tim[`SCD_TIM_W2W_RANK]};
      d_w2r      <= (w2r_full > rl_ext) ? w2r_full - rl_ext : 10'd0;
      d_rdpd     <= rl_ext + BURST_CK + 10'd1;
      d_busy_rd  <= rl_ext + {2'b00, tim_pl} + BURST_CK + PIPE_CK;
      d_busy_wr  <= wl_burst + {2'b00, tim_pl} + PIPE_CK;
      d_rdlat0   <= rdlat_r0;
      d_rdlat1   <= rdlat_r1;
      d_run_01   <= (run_end_r0 > rdlat_r1) ? run_end_r0 - rdlat_r1 : 10'd0;
      d_run_10   <= (run_end_r1 > rdlat_r0) ? run_end_r1 - rdlat_r0 : 10'd0;
      d_rfc      <= rfc_sel;
      d_xs       <= cfg_tim[`SCD_TIM_XS];
      d_xsdll    <= cfg_tim[`SCD_TIM_XSDLL];
      d_xp       <= {8'd0, cfg_tim[`SCD_TIM_XP]};
      d_xpr      <= cfg_tim[`SCD_TIM_XPR];
      d_zqinit   <= cfg_tim[`SCD_TIM_ZQINIT];
      d_zqcs     <= cfg_tim[`SCD_TIM_ZQCS];
    end
  end

endmodule
