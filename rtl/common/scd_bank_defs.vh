// ============================================================================
// scd_bank_defs.vh : timer load sources of the bank unit
// ============================================================================
`ifndef SCD_BANK_DEFS_VH
`define SCD_BANK_DEFS_VH

// Source bus: a 16-bit load value and a phase mask per source
`define SCD_BSRC_W 6
`define SCD_BSRC_N 62

// lane bases
`define SCD_BSRC_A8_BASE 0
`define SCD_BSRC_A10_BASE 5
`define SCD_BSRC_P_BASE 6
`define SCD_BSRC_C8_BASE 7
`define SCD_BSRC_C10_BASE 12
`define SCD_BSRC_M8_BASE 22
`define SCD_BSRC_M10_BASE 38
`define SCD_BSRC_M16_BASE 50
`define SCD_BSRC_M_BASE 57

// activate lane, 8-bit
`define SCD_BSRC_A_RCD 6'd0
`define SCD_BSRC_A_RAS 6'd1
`define SCD_BSRC_A_RRDL 6'd2
`define SCD_BSRC_A_RRDS 6'd3
`define SCD_BSRC_A_FAW 6'd4

// activate lane, 10-bit
`define SCD_BSRC_A_RC 6'd5

// precharge lane
`define SCD_BSRC_P_RP 6'd6

// column lane, 8-bit
`define SCD_BSRC_C8_RTP 6'd7
`define SCD_BSRC_C8_CCDL 6'd8
`define SCD_BSRC_C8_RR 6'd9
`define SCD_BSRC_C8_WW 6'd10
`define SCD_BSRC_C8_RTW 6'd11

// column lane, 10-bit
`define SCD_BSRC_C10_WR 6'd12
`define SCD_BSRC_C10_AP 6'd13
`define SCD_BSRC_C10_WTRL 6'd14
`define SCD_BSRC_C10_WTRS 6'd15
`define SCD_BSRC_C10_R2R 6'd16
`define SCD_BSRC_C10_W2W 6'd17
`define SCD_BSRC_C10_W2R 6'd18
`define SCD_BSRC_C10_RDPD 6'd19
`define SCD_BSRC_C10_BUSYR 6'd20
`define SCD_BSRC_C10_BUSYW 6'd21

// maintenance lane, 8-bit
`define SCD_BSRC_M8_RCD 6'd22
`define SCD_BSRC_M8_RAS 6'd23
`define SCD_BSRC_M8_RRDL 6'd24
`define SCD_BSRC_M8_RRDS 6'd25
`define SCD_BSRC_M8_FAW 6'd26
`define SCD_BSRC_M8_RP 6'd27
`define SCD_BSRC_M8_RTP 6'd28
`define SCD_BSRC_M8_CCDL 6'd29
`define SCD_BSRC_M8_RR 6'd30
`define SCD_BSRC_M8_WW 6'd31
`define SCD_BSRC_M8_RTW 6'd32
`define SCD_BSRC_M8_MOD 6'd33
`define SCD_BSRC_M8_MRD 6'd34
`define SCD_BSRC_M8_CKE 6'd35
`define SCD_BSRC_M8_CKESR 6'd36
`define SCD_BSRC_M8_CCDS 6'd37

// maintenance lane, 10-bit
`define SCD_BSRC_M10_WR 6'd38
`define SCD_BSRC_M10_APR 6'd39
`define SCD_BSRC_M10_WTRL 6'd40
`define SCD_BSRC_M10_WTRS 6'd41
`define SCD_BSRC_M10_R2R 6'd42
`define SCD_BSRC_M10_W2W 6'd43
`define SCD_BSRC_M10_W2R 6'd44
`define SCD_BSRC_M10_RDPD 6'd45
`define SCD_BSRC_M10_BUSYR 6'd46
`define SCD_BSRC_M10_BUSYW 6'd47
`define SCD_BSRC_M10_APW 6'd48
`define SCD_BSRC_M10_RC 6'd49

// maintenance lane, 16-bit
`define SCD_BSRC_M16_RFC 6'd50
`define SCD_BSRC_M16_XS 6'd51
`define SCD_BSRC_M16_XP 6'd52
`define SCD_BSRC_M16_XPR 6'd53
`define SCD_BSRC_M16_ZQINIT 6'd54
`define SCD_BSRC_M16_ZQCS 6'd55
`define SCD_BSRC_M16_XSDLL 6'd56

// maintenance selections
`define SCD_BSRC_M_AP 6'd57
`define SCD_BSRC_M_ANY 6'd58
`define SCD_BSRC_M_CKE 6'd59
`define SCD_BSRC_M_WW 6'd60

// no load: zero count, every phase legal
`define SCD_BSRC_IDLE 6'd61
`endif
