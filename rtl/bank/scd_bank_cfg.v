// ============================================================================
// scd_bank_cfg.v : derived command delays from the timing registers
// ============================================================================
`include "scd_defs.vh"
`include "scd_bank_defs.vh"

module scd_bank_cfg #(
    parameter WCRC_EN = 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // REFI, DLLK and spare fields are other units' own
    input  wire [ `SCD_CFG_TIM_W-1:0] cfg_tim,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // only the CRC, DM and refresh-granularity bits apply here
    input  wire [    `SCD_FEAT_W-1:0] cfg_feat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                7:0] cfg_rdlat_r0,
    input  wire [                7:0] cfg_rdlat_r1,
    // a command was issued since reset
    input  wire                       issued,
    // single timings
    output reg  [                7:0] d_rcd,
    output reg  [                7:0] d_ras,
    output reg  [                9:0] d_rc,
    output reg  [                7:0] d_rtp,
    output reg  [                7:0] d_rp,
    output reg  [                7:0] d_rrd_l,
    output reg  [                7:0] d_rrd_s,
    output reg  [                7:0] d_faw,
    output reg  [                7:0] d_ccd_s,
    output reg  [                7:0] d_ccd_l,
    output reg  [                7:0] d_rr,
    output reg  [                7:0] d_ww,
    output reg  [                7:0] d_rtw,
    output reg  [                7:0] d_mod,
    output reg  [                7:0] d_mod_pda,
    output reg  [                7:0] d_mod_gear,
    output reg  [                7:0] d_mrd_pda,
    output reg  [                7:0] d_mrd,
    output reg  [                7:0] d_cke,
    output reg  [                7:0] d_ckesr,
    // sums over the data burst
    output reg  [                9:0] d_wr,
    output reg  [                9:0] d_apr,
    output reg  [                9:0] d_apw,
    output reg  [                9:0] d_wtr_l,
    output reg  [                9:0] d_wtr_s,
    output reg  [                9:0] d_r2r,
    output reg  [                9:0] d_w2w,
    output reg  [                9:0] d_w2r,
    output reg  [                9:0] d_rdpd,
    output reg  [                9:0] d_busy_rd,
    output reg  [                9:0] d_busy_wr,
    // read runs
    output reg  [                9:0] d_rdlat0,
    output reg  [                9:0] d_rdlat1,
    output reg  [                9:0] d_run_01,
    output reg  [                9:0] d_run_10,
    // long timings
    output reg  [               15:0] d_rfc,
    output reg  [               15:0] d_xs,
    output reg  [               15:0] d_xsdll,
    output reg  [               15:0] d_xp,
    output reg  [               15:0] d_xpr,
    output reg  [               15:0] d_zqinit,
    output reg  [               15:0] d_zqcs,
    // restarts after a timing load, and the placement hold around them
    output reg  [`SCD_BSRC_RST_N-1:0] restart,
    output reg  [                9:0] r_ap,
    output reg  [                7:0] r_ww,
    output reg  [                7:0] r_mod,
    output reg  [                7:0] r_mrd,
    output reg  [                7:0] r_cke,
    output reg  [               15:0] r_any,
    output wire                       load_hold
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
  wire [ 9:0] mod_pda_full = wl_burst + {2'b00, cfg_tim[`SCD_TIM_MOD]};
  wire [ 8:0] mod_gear_full = {1'b0, cfg_tim[`SCD_TIM_MOD]} + 9'd4;
  wire [ 9:0] rl_ext = {2'b00, tim_rl};
  wire [ 1:0] fgr = cfg_feat[`SCD_FEAT_FGR];

  // A read after a write of the rank waits tCCD_S also where WL, the burst
  // and tWTR_S add up to less.
  wire [ 9:0] wtr_s_full = wl_burst + {2'b00, tim_wtr_s};
  wire [ 9:0] ccd_s_ext = {2'b00, tim_ccd_s};

  // An MRS after a PDA MRS waits tMRD as well, which the fields allow to be
  // longer than the PDA wait.
  wire [ 7:0] mod_pda_sat = (mod_pda_full > 10'd255) ? 8'd255 : mod_pda_full[7:0];
  wire [ 7:0] tim_mrd = cfg_tim[`SCD_TIM_MRD];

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
  // Delays of the current fields
  // --------------------------------------------------------------------------
  wire [ 7:0] rcd_next = cfg_tim[`SCD_TIM_RCD];
  wire [ 7:0] ras_next = cfg_tim[`SCD_TIM_RAS];
  wire [ 9:0] rc_next = (ras_rp > rc_ext) ? ras_rp : rc_ext;
  wire [ 7:0] rtp_next = cfg_tim[`SCD_TIM_RTP];
  wire [ 7:0] rp_next = cfg_tim[`SCD_TIM_RP];
  wire [ 7:0] rrd_l_next = cfg_tim[`SCD_TIM_RRD_L];
  wire [ 7:0] rrd_s_next = cfg_tim[`SCD_TIM_RRD_S];
  wire [ 7:0] faw_next = cfg_tim[`SCD_TIM_FAW];
  wire [ 7:0] ccd_s_next = tim_ccd_s;
  wire [ 7:0] ccd_l_next = cfg_tim[`SCD_TIM_CCD_L];
  wire [ 7:0] rr_next = (tim_ccd_s > 8'd4) ? tim_ccd_s : 8'd4;
  wire [ 7:0] ww_next = (tim_ccd_s > burst_wr[7:0]) ? tim_ccd_s : burst_wr[7:0];
  wire [ 7:0] rtw_next = cfg_tim[`SCD_TIM_RTW];
  wire [ 7:0] mod_next = cfg_tim[`SCD_TIM_MOD];
  wire [ 7:0] mod_pda_next = mod_pda_sat;
  wire [ 7:0] mod_gear_next = mod_gear_full[8] ? 8'd255 : mod_gear_full[7:0];
  wire [ 7:0] mrd_next = tim_mrd;
  wire [ 7:0] mrd_pda_next = (mod_pda_sat > tim_mrd) ? mod_pda_sat : tim_mrd;
  wire [ 7:0] cke_next = cfg_tim[`SCD_TIM_CKE];
  wire [ 7:0] ckesr_next = cfg_tim[`SCD_TIM_CKESR];
  wire [ 9:0] wr_next = wl_burst + {2'b00, tim_wr};
  wire [ 9:0] apr_next = {2'b00, cfg_tim[`SCD_TIM_RTP]} + {2'b00, cfg_tim[`SCD_TIM_RP]};
  wire [ 9:0] apw_next = wl_burst + {2'b00, tim_wr} + {2'b00, cfg_tim[`SCD_TIM_RP]};
  wire [ 9:0] wtr_l_next = wl_burst + {2'b00, tim_wtr_l};
  wire [ 9:0] wtr_s_next = (wtr_s_full > ccd_s_ext) ? wtr_s_full : ccd_s_ext;
  wire [ 9:0] r2r_next = BURST_CK + {2'b00, cfg_tim[`SCD_TIM_R2R_RANK]};
  wire [ 9:0] w2w_next = burst_wr + {2'b00, cfg_tim[`SCD_TIM_W2W_RANK]};
  wire [ 9:0] w2r_next = (w2r_full > rl_ext) ? w2r_full - rl_ext : 10'd0;
  wire [ 9:0] rdpd_next = rl_ext + BURST_CK + 10'd1;
  wire [15:0] rfc_next = rfc_sel;
  wire [15:0] xs_next = cfg_tim[`SCD_TIM_XS];
  wire [15:0] xsdll_next = cfg_tim[`SCD_TIM_XSDLL];
  wire [15:0] xp_next = {8'd0, cfg_tim[`SCD_TIM_XP]};
  wire [15:0] xpr_next = cfg_tim[`SCD_TIM_XPR];
  wire [15:0] zqinit_next = cfg_tim[`SCD_TIM_ZQINIT];
  wire [15:0] zqcs_next = cfg_tim[`SCD_TIM_ZQCS];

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
      d_rcd      <= rcd_next;
      d_ras      <= ras_next;
      d_rc       <= rc_next;
      d_rtp      <= rtp_next;
      d_rp       <= rp_next;
      d_rrd_l    <= rrd_l_next;
      d_rrd_s    <= rrd_s_next;
      d_faw      <= faw_next;
      d_ccd_s    <= ccd_s_next;
      d_ccd_l    <= ccd_l_next;
      d_rr       <= rr_next;
      d_ww       <= ww_next;
      d_rtw      <= rtw_next;
      d_mod      <= mod_next;
      d_mod_pda  <= mod_pda_next;
      d_mod_gear <= mod_gear_next;
      d_mrd_pda  <= mrd_pda_next;
      d_mrd      <= mrd_next;
      d_cke      <= cke_next;
      d_ckesr    <= ckesr_next;
      d_wr       <= wr_next;
      d_apr      <= apr_next;
      d_apw      <= apw_next;
      d_wtr_l    <= wtr_l_next;
      d_wtr_s    <= wtr_s_next;
      d_r2r      <= r2r_next;
      d_w2w      <= w2w_next;
      d_w2r      <= w2r_next;
      d_rdpd     <= rdpd_next;
      d_busy_rd  <= rl_ext + {2'b00, tim_pl} + BURST_CK + PIPE_CK;
      d_busy_wr  <= wl_burst + {2'b00, tim_pl} + PIPE_CK;
      d_rdlat0   <= rdlat_r0;
      d_rdlat1   <= rdlat_r1;
      d_run_01   <= (run_end_r0 > rdlat_r1) ? run_end_r0 - rdlat_r1 : 10'd0;
      d_run_10   <= (run_end_r1 > rdlat_r0) ? run_end_r1 - rdlat_r0 : 10'd0;
      d_rfc      <= rfc_next;
      d_xs       <= xs_next;
      d_xsdll    <= xsdll_next;
      d_xp       <= xp_next;
      d_xpr      <= xpr_next;
      d_zqinit   <= zqinit_next;
      d_zqcs     <= zqcs_next;
    end
  end

  // --------------------------------------------------------------------------
  // Raised delays
  // --------------------------------------------------------------------------
  // A timing load raises a delay when a derived delay grows. The register
  // apply loads only when no timer runs, so a command placed before the load
  // has met its old delays, but it can still be closer than a raised one.
  // Each raised delay therefore restarts its timers with the new value,
  // counted from the restart clock, and the placement holds until the
  // restarted timers show. Delays of the reset load are not raised, because
  // no command was issued before them.
  localparam L_RCD = 0;
  localparam L_RAS = 1;
  localparam L_RC = 2;
  localparam L_RTP = 3;
  localparam L_RP = 4;
  localparam L_RRDL = 5;
  localparam L_RRDS = 6;
  localparam L_FAW = 7;
  localparam L_CCDS = 8;
  localparam L_CCDL = 9;
  localparam L_RR = 10;
  localparam L_WW = 11;
  localparam L_RTW = 12;
  localparam L_MOD = 13;
  localparam L_MODPDA = 14;
  localparam L_MODGEAR = 15;
  localparam L_MRD = 16;
  localparam L_CKE = 17;
  localparam L_CKESR = 18;
  localparam L_WR = 19;
  localparam L_APR = 20;
  localparam L_APW = 21;
  localparam L_WTRL = 22;
  localparam L_WTRS = 23;
  localparam L_R2R = 24;
  localparam L_W2W = 25;
  localparam L_W2R = 26;
  localparam L_RDPD = 27;
  localparam L_RFC = 28;
  localparam L_XS = 29;
  localparam L_XSDLL = 30;
  localparam L_XP = 31;
  localparam L_XPR = 32;
  localparam L_ZQINIT = 33;
  localparam L_ZQCS = 34;
  localparam L_MRDPDA = 35;
  localparam L_N = 36;

  wire [L_N-1:0] raise_next;

  assign raise_next[L_RCD]     = rcd_next > d_rcd;
  assign raise_next[L_RAS]     = ras_next > d_ras;
  assign raise_next[L_RC]      = rc_next > d_rc;
  assign raise_next[L_RTP]     = rtp_next > d_rtp;
  assign raise_next[L_RP]      = rp_next > d_rp;
  assign raise_next[L_RRDL]    = rrd_l_next > d_rrd_l;
  assign raise_next[L_RRDS]    = rrd_s_next > d_rrd_s;
  assign raise_next[L_FAW]     = faw_next > d_faw;
  assign raise_next[L_CCDS]    = ccd_s_next > d_ccd_s;
  assign raise_next[L_CCDL]    = ccd_l_next > d_ccd_l;
  assign raise_next[L_RR]      = rr_next > d_rr;
  assign raise_next[L_WW]      = ww_next > d_ww;
  assign raise_next[L_RTW]     = rtw_next > d_rtw;
  assign raise_next[L_MOD]     = mod_next > d_mod;
  assign raise_next[L_MODPDA]  = mod_pda_next > d_mod_pda;
  assign raise_next[L_MODGEAR] = mod_gear_next > d_mod_gear;
  assign raise_next[L_MRD]     = mrd_next > d_mrd;
  assign raise_next[L_CKE]     = cke_next > d_cke;
  assign raise_next[L_CKESR]   = ckesr_next > d_ckesr;
  assign raise_next[L_WR]      = wr_next > d_wr;
  assign raise_next[L_APR]     = apr_next > d_apr;
  assign raise_next[L_APW]     = apw_next > d_apw;
  assign raise_next[L_WTRL]    = wtr_l_next > d_wtr_l;
  assign raise_next[L_WTRS]    = wtr_s_next > d_wtr_s;
  assign raise_next[L_R2R]     = r2r_next > d_r2r;
  assign raise_next[L_W2W]     = w2w_next > d_w2w;
  assign raise_next[L_W2R]     = w2r_next > d_w2r;
  assign raise_next[L_RDPD]    = rdpd_next > d_rdpd;
  assign raise_next[L_RFC]     = rfc_next > d_rfc;
  assign raise_next[L_XS]      = xs_next > d_xs;
  assign raise_next[L_XSDLL]   = xsdll_next > d_xsdll;
  assign raise_next[L_XP]      = xp_next > d_xp;
  assign raise_next[L_XPR]     = xpr_next > d_xpr;
  assign raise_next[L_ZQINIT]  = zqinit_next > d_zqinit;
  assign raise_next[L_ZQCS]    = zqcs_next > d_zqcs;
  assign raise_next[L_MRDPDA]  = mrd_pda_next > d_mrd_pda;

  reg [L_N-1:0] raise_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      raise_reg <= {L_N{1'b0}};
    end else begin
      raise_reg <= raise_next & {L_N{issued}};
    end
  end

  // The hold, registered by the placement, covers the clocks of the raise
  // and of the restart.
  assign load_hold = (issued & (|raise_next)) | (|raise_reg);

  // --------------------------------------------------------------------------
  // Restarts, one clock after the raise
  // --------------------------------------------------------------------------
  // A timer loaded from several delays restarts with the largest raised one.
  localparam Q_RCD = `SCD_BSRC_R_RCD - `SCD_BSRC_R8_BASE;
  localparam Q_RAS = `SCD_BSRC_R_RAS - `SCD_BSRC_R8_BASE;
  localparam Q_RTP = `SCD_BSRC_R_RTP - `SCD_BSRC_R8_BASE;
  localparam Q_RP = `SCD_BSRC_R_RP - `SCD_BSRC_R8_BASE;
  localparam Q_RRDL = `SCD_BSRC_R_RRDL - `SCD_BSRC_R8_BASE;
  localparam Q_CCDL = `SCD_BSRC_R_CCDL - `SCD_BSRC_R8_BASE;
  localparam Q_RRDS = `SCD_BSRC_R_RRDS - `SCD_BSRC_R8_BASE;
  localparam Q_RR = `SCD_BSRC_R_RR - `SCD_BSRC_R8_BASE;
  localparam Q_WW = `SCD_BSRC_R_WW - `SCD_BSRC_R8_BASE;
  localparam Q_MOD = `SCD_BSRC_R_MOD - `SCD_BSRC_R8_BASE;
  localparam Q_MRD = `SCD_BSRC_R_MRD - `SCD_BSRC_R8_BASE;
  localparam Q_CKE = `SCD_BSRC_R_CKE - `SCD_BSRC_R8_BASE;
  localparam Q_FAW = `SCD_BSRC_R_FAW - `SCD_BSRC_R8_BASE;
  localparam Q_RTW = `SCD_BSRC_R_RTW - `SCD_BSRC_R8_BASE;
  localparam Q_RC = `SCD_BSRC_R_RC - `SCD_BSRC_R8_BASE;
  localparam Q_WR = `SCD_BSRC_R_WR - `SCD_BSRC_R8_BASE;
  localparam Q_AP = `SCD_BSRC_R_AP - `SCD_BSRC_R8_BASE;
  localparam Q_WTRL = `SCD_BSRC_R_WTRL - `SCD_BSRC_R8_BASE;
  localparam Q_WTRS = `SCD_BSRC_R_WTRS - `SCD_BSRC_R8_BASE;
  localparam Q_R2R = `SCD_BSRC_R_R2R - `SCD_BSRC_R8_BASE;
  localparam Q_W2W = `SCD_BSRC_R_W2W - `SCD_BSRC_R8_BASE;
  localparam Q_W2R = `SCD_BSRC_R_W2R - `SCD_BSRC_R8_BASE;
  localparam Q_RDPD = `SCD_BSRC_R_RDPD - `SCD_BSRC_R8_BASE;
  localparam Q_ANY = `SCD_BSRC_R_ANY - `SCD_BSRC_R8_BASE;
  localparam Q_DLL = `SCD_BSRC_R_DLL - `SCD_BSRC_R8_BASE;

  function automatic [15:0] larger;
    input [15:0] a;
    input [15:0] b;
    begin
      larger = (a > b) ? a : b;
    end
  endfunction

  // raised delay, zero when not raised
  function automatic [15:0] raised;
    input on;
    input [15:0] value;
    begin
      raised = on ? value : 16'd0;
    end
  endfunction

  wire any_raised = |{raise_reg[L_RFC], raise_reg[L_XS], raise_reg[L_XP], raise_reg[L_XPR],
                      raise_reg[L_ZQINIT], raise_reg[L_ZQCS]};
  reg [`SCD_BSRC_RST_N-1:0] restart_next;

  always @(*) begin
    restart_next = {`SCD_BSRC_RST_N{1'b0}};
    restart_next[Q_RCD] = raise_reg[L_RCD];
    restart_next[Q_RAS] = raise_reg[L_RAS];
    restart_next[Q_RTP] = raise_reg[L_RTP];
    restart_next[Q_RP] = raise_reg[L_RP];
    restart_next[Q_RRDL] = raise_reg[L_RRDL];
    restart_next[Q_CCDL] = raise_reg[L_CCDL];
    restart_next[Q_RRDS] = raise_reg[L_RRDS];
    restart_next[Q_RR] = raise_reg[L_RR];
    restart_next[Q_WW] = raise_reg[L_WW] | raise_reg[L_CCDS];
    restart_next[Q_MOD] = raise_reg[L_MOD] | raise_reg[L_MODPDA] | raise_reg[L_MODGEAR];
    restart_next[Q_MRD] = raise_reg[L_MRD] | raise_reg[L_MRDPDA] | raise_reg[L_MODGEAR];
    restart_next[Q_CKE] = raise_reg[L_CKE] | raise_reg[L_CKESR];
    restart_next[Q_FAW] = raise_reg[L_FAW];
    restart_next[Q_RTW] = raise_reg[L_RTW];
    restart_next[Q_RC] = raise_reg[L_RC];
    restart_next[Q_WR] = raise_reg[L_WR];
    restart_next[Q_AP] = raise_reg[L_APR] | raise_reg[L_APW];
    restart_next[Q_WTRL] = raise_reg[L_WTRL];
    restart_next[Q_WTRS] = raise_reg[L_WTRS];
    restart_next[Q_R2R] = raise_reg[L_R2R];
    restart_next[Q_W2W] = raise_reg[L_W2W];
    restart_next[Q_W2R] = raise_reg[L_W2R];
    restart_next[Q_RDPD] = raise_reg[L_RDPD];
    restart_next[Q_ANY] = any_raised;
    restart_next[Q_DLL] = raise_reg[L_XSDLL];
  end

  /* verilator lint_off UNUSEDSIGNAL */  // the upper bits of the short delays stay zero
  wire [15:0] ap_restart = larger(
      raised(raise_reg[L_APR], {6'd0, d_apr}), raised(raise_reg[L_APW], {6'd0, d_apw})
  );
  wire [15:0] ww_restart = larger(
      raised(raise_reg[L_WW], {8'd0, d_ww}), raised(raise_reg[L_CCDS], {8'd0, d_ccd_s})
  );
  wire [15:0] mod_pda_raised = raised(raise_reg[L_MODPDA], {8'd0, d_mod_pda});
  wire [15:0] mod_gear_raised = raised(raise_reg[L_MODGEAR], {8'd0, d_mod_gear});
  wire [15:0] mod_both = larger(mod_pda_raised, mod_gear_raised);
  wire [15:0] mod_restart = larger(raised(raise_reg[L_MOD], {8'd0, d_mod}), mod_both);
  wire [15:0] mrd_pda_raised = raised(raise_reg[L_MRDPDA], {8'd0, d_mrd_pda});
  wire [15:0] mrd_both = larger(mrd_pda_raised, mod_gear_raised);
  wire [15:0] mrd_restart = larger(raised(raise_reg[L_MRD], {8'd0, d_mrd}), mrd_both);
  wire [15:0] cke_restart = larger(
      raised(raise_reg[L_CKE], {8'd0, d_cke}), raised(raise_reg[L_CKESR], {8'd0, d_ckesr})
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] any_refresh = larger(raised(raise_reg[L_RFC], d_rfc), raised(raise_reg[L_XS], d_xs));
  wire [15:0] any_exit = larger(raised(raise_reg[L_XP], d_xp), raised(raise_reg[L_XPR], d_xpr));
  wire [15:0] any_zq = larger(
      raised(raise_reg[L_ZQINIT], d_zqinit), raised(raise_reg[L_ZQCS], d_zqcs)
  );
  wire [15:0] any_restart = larger(larger(any_refresh, any_exit), any_zq);

  always @(posedge clk) begin
    if (!rst_n) begin
      restart <= {`SCD_BSRC_RST_N{1'b0}};
      r_ap    <= 10'd0;
      r_ww    <= 8'd0;
      r_mod   <= 8'd0;
      r_mrd   <= 8'd0;
      r_cke   <= 8'd0;
      r_any   <= 16'd0;
    end else begin
      restart <= restart_next;
      r_ap    <= ap_restart[9:0];
      r_ww    <= ww_restart[7:0];
      r_mod   <= mod_restart[7:0];
      r_mrd   <= mrd_restart[7:0];
      r_cke   <= cke_restart[7:0];
      r_any   <= any_restart;
    end
  end

endmodule
