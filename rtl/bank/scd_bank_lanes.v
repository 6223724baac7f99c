// ============================================================================
// scd_bank_lanes.v : timer load values of the placed commands
// ============================================================================
`include "scd_defs.vh"
`include "scd_bank_defs.vh"

module scd_bank_lanes (
    // derived delays
    input  wire [                        7:0] d_rcd,
    input  wire [                        7:0] d_ras,
    input  wire [                        9:0] d_rc,
    input  wire [                        7:0] d_rtp,
    input  wire [                        7:0] d_rp,
    input  wire [                        7:0] d_rrd_l,
    input  wire [                        7:0] d_rrd_s,
    input  wire [                        7:0] d_faw,
    input  wire [                        7:0] d_ccd_s,
    input  wire [                        7:0] d_ccd_l,
    input  wire [                        7:0] d_rr,
    input  wire [                        7:0] d_ww,
    input  wire [                        7:0] d_rtw,
    input  wire [                        7:0] d_mod,
    input  wire [                        7:0] d_mrd,
    input  wire [                        7:0] d_cke,
    input  wire [                        7:0] d_ckesr,
    input  wire [                        9:0] d_wr,
    input  wire [                        9:0] d_apr,
    input  wire [                        9:0] d_apw,
    input  wire [                        9:0] d_wtr_l,
    input  wire [                        9:0] d_wtr_s,
    input  wire [                        9:0] d_r2r,
    input  wire [                        9:0] d_w2w,
    input  wire [                        9:0] d_w2r,
    input  wire [                        9:0] d_rdpd,
    input  wire [                        9:0] d_busy_rd,
    input  wire [                        9:0] d_busy_wr,
    input  wire [                       15:0] d_rfc,
    input  wire [                       15:0] d_xs,
    input  wire [                       15:0] d_xsdll,
    input  wire [                       15:0] d_xp,
    input  wire [                       15:0] d_xpr,
    input  wire [                       15:0] d_zqinit,
    input  wire [                       15:0] d_zqcs,
    // restart delays of the timers loaded from several delays
    input  wire [                        9:0] r_ap,
    input  wire [                        7:0] r_ww,
    input  wire [                        7:0] r_mod,
    input  wire [                        7:0] r_mrd,
    input  wire [                        7:0] r_cke,
    input  wire [                       15:0] r_any,
    // placed commands
    input  wire [            `SCD_PHASES-1:0] a_phase,
    input  wire [            `SCD_PHASES-1:0] p_phase,
    input  wire [            `SCD_PHASES-1:0] c_phase,
    input  wire                               c_write,
    input  wire [            `SCD_PHASES-1:0] m_phase,
    input  wire                               m_rd,
    input  wire                               m_wr,
    input  wire                               m_srx,
    input  wire                               m_pdx,
    input  wire                               m_xpr,
    input  wire                               m_zqcl,
    input  wire                               m_zqcs,
    input  wire                               m_sre,
    // load sources
    output reg  [         `SCD_BSRC_N*16-1:0] src_rem,
    output reg  [`SCD_BSRC_N*`SCD_PHASES-1:0] src_mask,
    output reg  [`SCD_BSRC_N*`SCD_PHASES-1:0] src_soon
);

  localparam NP = `SCD_PHASES;
  localparam A_N8 = `SCD_BSRC_A10_BASE - `SCD_BSRC_A8_BASE;
  localparam C_N8 = `SCD_BSRC_C10_BASE - `SCD_BSRC_C8_BASE;
  localparam C_N10 = `SCD_BSRC_M8_BASE - `SCD_BSRC_C10_BASE;
  localparam M_N8 = `SCD_BSRC_M10_BASE - `SCD_BSRC_M8_BASE;
  localparam M_N10 = `SCD_BSRC_M16_BASE - `SCD_BSRC_M10_BASE;
  localparam M_N16 = `SCD_BSRC_M_BASE - `SCD_BSRC_M16_BASE;
  localparam R_N8 = `SCD_BSRC_R10_BASE - `SCD_BSRC_R8_BASE;
  localparam R_N10 = `SCD_BSRC_R16_BASE - `SCD_BSRC_R10_BASE;
  localparam R_N16 = `SCD_BSRC_IDLE - `SCD_BSRC_R16_BASE;

  // A restart counts as a command in phase 0 of its clock.
  localparam [NP-1:0] RESTART_PHASE = 4'b0001;

  // ==========================================================================
  // Load values per lane
  // ==========================================================================
  wire [  A_N8*8-1:0] a8_rem;
  wire [ A_N8*NP-1:0] a8_mask;
  wire [ A_N8*NP-1:0] a8_soon;
  wire [         9:0] a10_rem;
  wire [      NP-1:0] a10_mask;
  wire [      NP-1:0] a10_soon;
  wire [         7:0] p8_rem;
  wire [      NP-1:0] p8_mask;
  wire [      NP-1:0] p8_soon;
  wire [  C_N8*8-1:0] c8_rem;
  wire [ C_N8*NP-1:0] c8_mask;
  wire [ C_N8*NP-1:0] c8_soon;
  wire [C_N10*10-1:0] c10_rem;
  wire [C_N10*NP-1:0] c10_mask;
  wire [C_N10*NP-1:0] c10_soon;
  wire [  M_N8*8-1:0] m8_rem;
  wire [ M_N8*NP-1:0] m8_mask;
  wire [ M_N8*NP-1:0] m8_soon;
  wire [M_N10*10-1:0] m10_rem;
  wire [M_N10*NP-1:0] m10_mask;
  wire [M_N10*NP-1:0] m10_soon;
  wire [M_N16*16-1:0] m16_rem;
  wire [M_N16*NP-1:0] m16_mask;
  wire [M_N16*NP-1:0] m16_soon;
  wire [  R_N8*8-1:0] r8_rem;
  wire [ R_N8*NP-1:0] r8_mask;
  wire [ R_N8*NP-1:0] r8_soon;
  wire [R_N10*10-1:0] r10_rem;
  wire [R_N10*NP-1:0] r10_mask;
  wire [R_N10*NP-1:0] r10_soon;
  wire [R_N16*16-1:0] r16_rem;
  wire [R_N16*NP-1:0] r16_mask;
  wire [R_N16*NP-1:0] r16_soon;

  wire [         9:0] c_ap_delay = c_write ? d_apw : d_apr;

  // The write timer of a rank takes tCCD_S from a read, so that a write
  // after it waits tCCD_S also with a smaller TIM10.RTW.
  wire [         7:0] c_ww_delay = c_write ? d_ww : d_ccd_s;

  scd_bank_delay #(
      .WIDTH(8),
      .COUNT(A_N8)
  ) u_a8 (
      .delay({d_faw, d_rrd_s, d_rrd_l, d_ras, d_rcd}),
      .phase(a_phase),
      .rem  (a8_rem),
      .mask (a8_mask),
      .soon (a8_soon)
  );

  scd_bank_delay #(
      .WIDTH(10),
      .COUNT(1)
  ) u_a10 (
      .delay(d_rc),
      .phase(a_phase),
      .rem  (a10_rem),
      .mask (a10_mask),
      .soon (a10_soon)
  );

  scd_bank_delay #(
      .WIDTH(8),
      .COUNT(1)
  ) u_p8 (
      .delay(d_rp),
      .phase(p_phase),
      .rem  (p8_rem),
      .mask (p8_mask),
      .soon (p8_soon)
  );

  scd_bank_delay #(
      .WIDTH(8),
      .COUNT(C_N8)
  ) u_c8 (
      .delay({d_rtw, c_ww_delay, d_rr, d_ccd_l, d_rtp}),
      .phase(c_phase),
      .rem  (c8_rem),
      .mask (c8_mask),
      .soon (c8_soon)
  );

  scd_bank_delay #(
      .WIDTH(10),
      .COUNT(C_N10)
  ) u_c10 (
      .delay({
        d_busy_wr, d_busy_rd, d_rdpd, d_w2r, d_w2w, d_r2r, d_wtr_s, d_wtr_l, c_ap_delay, d_wr
      }),
      .phase(c_phase),
      .rem(c10_rem),
      .mask(c10_mask),
      .soon(c10_soon)
  );

  scd_bank_delay #(
      .WIDTH(8),
      .COUNT(M_N8)
  ) u_m8 (
      .delay({
        d_ccd_s,
        d_ckesr,
        d_cke,
        d_mrd,
        d_mod,
        d_rtw,
        d_ww,
        d_rr,
        d_ccd_l,
        d_rtp,
        d_rp,
        d_faw,
        d_rrd_s,
        d_rrd_l,
        d_ras,
        d_rcd
      }),
      .phase(m_phase),
      .rem(m8_rem),
      .mask(m8_mask),
      .soon(m8_soon)
  );

  scd_bank_delay #(
      .WIDTH(10),
      .COUNT(M_N10)
  ) u_m10 (
      .delay({
        d_rc,
        d_apw,
        d_busy_wr,
        d_busy_rd,
        d_rdpd,
        d_w2r,
        d_w2w,
        d_r2r,
        d_wtr_s,
        d_wtr_l,
        d_apr,
        d_wr
      }),
      .phase(m_phase),
      .rem(m10_rem),
      .mask(m10_mask),
      .soon(m10_soon)
  );

  scd_bank_delay #(
      .WIDTH(16),
      .COUNT(M_N16)
  ) u_m16 (
      .delay({d_xsdll, d_zqcs, d_zqinit, d_xpr, d_xp, d_xs, d_rfc}),
      .phase(m_phase),
      .rem  (m16_rem),
      .mask (m16_mask),
      .soon (m16_soon)
  );

  // restarts after a timing load
  scd_bank_delay #(
      .WIDTH(8),
      .COUNT(R_N8)
  ) u_r8 (
      .delay({
        d_rtw,
        d_faw,
        r_cke,
        r_mrd,
        r_mod,
        r_ww,
        d_rr,
        d_rrd_s,
        d_ccd_l,
        d_rrd_l,
        d_rp,
        d_rtp,
        d_ras,
        d_rcd
      }),
      .phase(RESTART_PHASE),
      .rem(r8_rem),
      .mask(r8_mask),
      .soon(r8_soon)
  );

  scd_bank_delay #(
      .WIDTH(10),
      .COUNT(R_N10)
  ) u_r10 (
      .delay({d_rdpd, d_w2r, d_w2w, d_r2r, d_wtr_s, d_wtr_l, r_ap, d_wr, d_rc}),
      .phase(RESTART_PHASE),
      .rem  (r10_rem),
      .mask (r10_mask),
      .soon (r10_soon)
  );

  scd_bank_delay #(
      .WIDTH(16),
      .COUNT(R_N16)
  ) u_r16 (
      .delay({d_xsdll, r_any}),
      .phase(RESTART_PHASE),
      .rem  (r16_rem),
      .mask (r16_mask),
      .soon (r16_soon)
  );

  // ==========================================================================
  // Maintenance selections
  // ==========================================================================
  localparam M10_APR = `SCD_BSRC_M10_APR - `SCD_BSRC_M10_BASE;
  localparam M10_APW = `SCD_BSRC_M10_APW - `SCD_BSRC_M10_BASE;
  localparam M8_WW = `SCD_BSRC_M8_WW - `SCD_BSRC_M8_BASE;
  localparam M8_CCDS = `SCD_BSRC_M8_CCDS - `SCD_BSRC_M8_BASE;
  localparam M8_CKE = `SCD_BSRC_M8_CKE - `SCD_BSRC_M8_BASE;
  localparam M8_CKESR = `SCD_BSRC_M8_CKESR - `SCD_BSRC_M8_BASE;
  localparam M16_RFC = `SCD_BSRC_M16_RFC - `SCD_BSRC_M16_BASE;
  localparam M16_XS = `SCD_BSRC_M16_XS - `SCD_BSRC_M16_BASE;
  localparam M16_XP = `SCD_BSRC_M16_XP - `SCD_BSRC_M16_BASE;
  localparam M16_XPR = `SCD_BSRC_M16_XPR - `SCD_BSRC_M16_BASE;
  localparam M16_ZQINIT = `SCD_BSRC_M16_ZQINIT - `SCD_BSRC_M16_BASE;
  localparam M16_ZQCS = `SCD_BSRC_M16_ZQCS - `SCD_BSRC_M16_BASE;

  // auto-precharge
  wire [   9:0] m_ap_rem = m_wr ? m10_rem[M10_APW*10+:10] : m10_rem[M10_APR*10+:10];
  wire [NP-1:0] m_ap_mask = m_wr ? m10_mask[M10_APW*NP+:NP] : m10_mask[M10_APR*NP+:NP];
  wire [NP-1:0] m_ap_soon = m_wr ? m10_soon[M10_APW*NP+:NP] : m10_soon[M10_APR*NP+:NP];

  // refresh, exit and calibration
  reg  [  15:0] m_any_rem;
  reg  [NP-1:0] m_any_mask;
  reg  [NP-1:0] m_any_soon;
  reg  [   2:0] m_any_slot;

  always @(*) begin
    m_any_slot = M16_RFC[2:0];
    if (m_srx) m_any_slot = M16_XS[2:0];
    if (m_pdx) m_any_slot = m_xpr ? M16_XPR[2:0] : M16_XP[2:0];
    if (m_zqcl) m_any_slot = M16_ZQINIT[2:0];
    if (m_zqcs) m_any_slot = M16_ZQCS[2:0];
    m_any_rem  = m16_rem[m_any_slot*16+:16];
    m_any_mask = m16_mask[m_any_slot*NP+:NP];
    m_any_soon = m16_soon[m_any_slot*NP+:NP];
  end

  // CKE pulse
  wire [   7:0] m_cke_rem = m_sre ? m8_rem[M8_CKESR*8+:8] : m8_rem[M8_CKE*8+:8];
  wire [NP-1:0] m_cke_mask = m_sre ? m8_mask[M8_CKESR*NP+:NP] : m8_mask[M8_CKE*NP+:NP];
  wire [NP-1:0] m_cke_soon = m_sre ? m8_soon[M8_CKESR*NP+:NP] : m8_soon[M8_CKE*NP+:NP];

  // write timer after a read
  wire [   7:0] m_ww_rem = m_rd ? m8_rem[M8_CCDS*8+:8] : m8_rem[M8_WW*8+:8];
  wire [NP-1:0] m_ww_mask = m_rd ? m8_mask[M8_CCDS*NP+:NP] : m8_mask[M8_WW*NP+:NP];
  wire [NP-1:0] m_ww_soon = m_rd ? m8_soon[M8_CCDS*NP+:NP] : m8_soon[M8_WW*NP+:NP];

  // ==========================================================================
  // Source bus
  // ==========================================================================
  integer k;

  always @(*) begin
    src_rem  = {`SCD_BSRC_N * 16{1'b0}};
    src_mask = {`SCD_BSRC_N * NP{1'b1}};
    src_soon = {`SCD_BSRC_N * NP{1'b1}};
    for (k = 0; k < A_N8; k = k + 1) begin
      src_rem[(`SCD_BSRC_A8_BASE+k)*16+:16]  = {8'd0, a8_rem[k*8+:8]};
      src_mask[(`SCD_BSRC_A8_BASE+k)*NP+:NP] = a8_mask[k*NP+:NP];
      src_soon[(`SCD_BSRC_A8_BASE+k)*NP+:NP] = a8_soon[k*NP+:NP];
    end
    src_rem[`SCD_BSRC_A_RC*16+:16]  = {6'd0, a10_rem};
    src_mask[`SCD_BSRC_A_RC*NP+:NP] = a10_mask;
    src_soon[`SCD_BSRC_A_RC*NP+:NP] = a10_soon;
    src_rem[`SCD_BSRC_P_RP*16+:16]  = {8'd0, p8_rem};
    src_mask[`SCD_BSRC_P_RP*NP+:NP] = p8_mask;
    src_soon[`SCD_BSRC_P_RP*NP+:NP] = p8_soon;
    for (k = 0; k < C_N8; k = k + 1) begin
      src_rem[(`SCD_BSRC_C8_BASE+k)*16+:16]  = {8'd0, c8_rem[k*8+:8]};
      src_mask[(`SCD_BSRC_C8_BASE+k)*NP+:NP] = c8_mask[k*NP+:NP];
      src_soon[(`SCD_BSRC_C8_BASE+k)*NP+:NP] = c8_soon[k*NP+:NP];
    end
    for (k = 0; k < C_N10; k = k + 1) begin
      src_rem[(`SCD_BSRC_C10_BASE+k)*16+:16]  = {6'd0, c10_rem[k*10+:10]};
      src_mask[(`SCD_BSRC_C10_BASE+k)*NP+:NP] = c10_mask[k*NP+:NP];
      src_soon[(`SCD_BSRC_C10_BASE+k)*NP+:NP] = c10_soon[k*NP+:NP];
    end
    for (k = 0; k < M_N8; k = k + 1) begin
      src_rem[(`SCD_BSRC_M8_BASE+k)*16+:16]  = {8'd0, m8_rem[k*8+:8]};
      src_mask[(`SCD_BSRC_M8_BASE+k)*NP+:NP] = m8_mask[k*NP+:NP];
      src_soon[(`SCD_BSRC_M8_BASE+k)*NP+:NP] = m8_soon[k*NP+:NP];
    end
    for (k = 0; k < M_N10; k = k + 1) begin
      src_rem[(`SCD_BSRC_M10_BASE+k)*16+:16]  = {6'd0, m10_rem[k*10+:10]};
      src_mask[(`SCD_BSRC_M10_BASE+k)*NP+:NP] = m10_mask[k*NP+:NP];
      src_soon[(`SCD_BSRC_M10_BASE+k)*NP+:NP] = m10_soon[k*NP+:NP];
    end
    for (k = 0; k < M_N16; k = k + 1) begin
      src_rem[(`SCD_BSRC_M16_BASE+k)*16+:16]  = m16_rem[k*16+:16];
      src_mask[(`SCD_BSRC_M16_BASE+k)*NP+:NP] = m16_mask[k*NP+:NP];
      src_soon[(`SCD_BSRC_M16_BASE+k)*NP+:NP] = m16_soon[k*NP+:NP];
    end
    src_rem[`SCD_BSRC_M_AP*16+:16]   = {6'd0, m_ap_rem};
    src_mask[`SCD_BSRC_M_AP*NP+:NP]  = m_ap_mask;
    src_soon[`SCD_BSRC_M_AP*NP+:NP]  = m_ap_soon;
    src_rem[`SCD_BSRC_M_ANY*16+:16]  = m_any_rem;
    src_mask[`SCD_BSRC_M_ANY*NP+:NP] = m_any_mask;
    src_soon[`SCD_BSRC_M_ANY*NP+:NP] = m_any_soon;
    src_rem[`SCD_BSRC_M_CKE*16+:16]  = {8'd0, m_cke_rem};
    src_mask[`SCD_BSRC_M_CKE*NP+:NP] = m_cke_mask;
    src_soon[`SCD_BSRC_M_CKE*NP+:NP] = m_cke_soon;
    src_rem[`SCD_BSRC_M_WW*16+:16]   = {8'd0, m_ww_rem};
    src_mask[`SCD_BSRC_M_WW*NP+:NP]  = m_ww_mask;
    src_soon[`SCD_BSRC_M_WW*NP+:NP]  = m_ww_soon;
    for (k = 0; k < R_N8; k = k + 1) begin
      src_rem[(`SCD_BSRC_R8_BASE+k)*16+:16]  = {8'd0, r8_rem[k*8+:8]};
      src_mask[(`SCD_BSRC_R8_BASE+k)*NP+:NP] = r8_mask[k*NP+:NP];
      src_soon[(`SCD_BSRC_R8_BASE+k)*NP+:NP] = r8_soon[k*NP+:NP];
    end
    for (k = 0; k < R_N10; k = k + 1) begin
      src_rem[(`SCD_BSRC_R10_BASE+k)*16+:16]  = {6'd0, r10_rem[k*10+:10]};
      src_mask[(`SCD_BSRC_R10_BASE+k)*NP+:NP] = r10_mask[k*NP+:NP];
      src_soon[(`SCD_BSRC_R10_BASE+k)*NP+:NP] = r10_soon[k*NP+:NP];
    end
    for (k = 0; k < R_N16; k = k + 1) begin
      src_rem[(`SCD_BSRC_R16_BASE+k)*16+:16]  = r16_rem[k*16+:16];
      src_mask[(`SCD_BSRC_R16_BASE+k)*NP+:NP] = r16_mask[k*NP+:NP];
      src_soon[(`SCD_BSRC_R16_BASE+k)*NP+:NP] = r16_soon[k*NP+:NP];
    end
  end

endmodule
