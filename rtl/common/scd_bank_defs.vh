// ============================================================================
// scd_bank_defs.vh : timer load sources of the bank unit
// ============================================================================
`ifndef SCD_BANK_DEFS_VH
`define SCD_BANK_DEFS_VH

// Source bus: a 16-bit load value and a phase mask per source
`define SCD_BSRC_W 7
`define SCD_BSRC_N 87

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
`define SCD_BSRC_R8_BASE 61
`define SCD_BSRC_R10_BASE 75
`define SCD_BSRC_R16_BASE 84

// restarts at a timing load, one per restart source
`define SCD_BSRC_RST_N 25

// activate lane, 8-bit
`define SCD_BSRC_A_RCD 7'd0
`define SCD_BSRC_A_RAS 7'd1
`define SCD_BSRC_A_RRDL 7'd2
`define SCD_BSRC_A_RRDS 7'd3
`define SCD_BSRC_A_FAW 7'd4

// activate lane, 10-bit
`define SCD_BSRC_A_RC 7'd5

// precharge lane
`define SCD_BSRC_P_RP 7'd6

// column lane, 8-bit
`define SCD_BSRC_C8_RTP 7'd7
`define SCD_BSRC_C8_CCDL 7'd8
`define SCD_BSRC_C8_RR 7'd9
`define SCD_BSRC_C8_WW 7'd10
`define SCD_BSRC_C8_RTW 7'd11

// column lane, 10-bit
`define SCD_BSRC_C10_WR 7'd12
`define SCD_BSRC_C10_AP 7'd13
`define SCD_BSRC_C10_WTRL 7'd14
`define SCD_BSRC_C10_WTRS 7'd15
`define SCD_BSRC_C10_R2R 7'd16
`define SCD_BSRC_C10_W2W 7'd17
`define SCD_BSRC_C10_W2R 7'd18
`define SCD_BSRC_C10_RDPD 7'd19
`define SCD_BSRC_C10_BUSYR 7'd20
`define SCD_BSRC_C10_BUSYW 7'd21

// maintenance lane, 8-bit
`define SCD_BSRC_M8_RCD 7'd22
`define SCD_BSRC_M8_RAS 7'd23
`define SCD_BSRC_M8_RRDL 7'd24
`define SCD_BSRC_M8_RRDS 7'd25
`define SCD_BSRC_M8_FAW 7'd26
`define SCD_BSRC_M8_RP 7'd27
`define SCD_BSRC_M8_RTP 7'd28
`define SCD_BSRC_M8_CCDL 7'd29
`define SCD_BSRC_M8_RR 7'd30
`define SCD_BSRC_M8_WW 7'd31
`define SCD_BSRC_M8_RTW 7'd32
`define SCD_BSRC_M8_MOD 7'd33
`define SCD_BSRC_M8_MRD 7'd34
`define SCD_BSRC_M8_CKE 7'd35
`define SCD_BSRC_M8_CKESR 7'd36
`define SCD_BSRC_M8_CCDS 7'd37

// maintenance lane, 10-bit
`define SCD_BSRC_M10_WR 7'd38
`define SCD_BSRC_M10_APR 7'd39
`define SCD_BSRC_M10_WTRL 7'd40
`define SCD_BSRC_M10_WTRS 7'd41
`define SCD_BSRC_M10_R2R 7'd42
`define SCD_BSRC_M10_W2W 7'd43
`define SCD_BSRC_M10_W2R 7'd44
`define SCD_BSRC_M10_RDPD 7'd45
`define SCD_BSRC_M10_BUSYR 7'd46
`define SCD_BSRC_M10_BUSYW 7'd47
`define SCD_BSRC_M10_APW 7'd48
`define SCD_BSRC_M10_RC 7'd49

// maintenance lane, 16-bit
`define SCD_BSRC_M16_RFC 7'd50
`define SCD_BSRC_M16_XS 7'd51
`define SCD_BSRC_M16_XP 7'd52
`define SCD_BSRC_M16_XPR 7'd53
`define SCD_BSRC_M16_ZQINIT 7'd54
`define SCD_BSRC_M16_ZQCS 7'd55
`define SCD_BSRC_M16_XSDLL 7'd56

// maintenance selections
`define SCD_BSRC_M_AP 7'd57
`define SCD_BSRC_M_ANY 7'd58
`define SCD_BSRC_M_CKE 7'd59
`define SCD_BSRC_M_WW 7'd60

// restart lane, 8-bit
`define SCD_BSRC_R_RCD 7'd61
`define SCD_BSRC_R_RAS 7'd62
`define SCD_BSRC_R_RTP 7'd63
`define SCD_BSRC_R_RP 7'd64
`define SCD_BSRC_R_RRDL 7'd65
`define SCD_BSRC_R_CCDL 7'd66
`define SCD_BSRC_R_RRDS 7'd67
`define SCD_BSRC_R_RR 7'd68
`define SCD_BSRC_R_WW 7'd69
`define SCD_BSRC_R_MOD 7'd70
`define SCD_BSRC_R_MRD 7'd71
`define SCD_BSRC_R_CKE 7'd72
`define SCD_BSRC_R_FAW 7'd73
`define SCD_BSRC_R_RTW 7'd74

// restart lane, 10-bit
`define SCD_BSRC_R_RC 7'd75
`define SCD_BSRC_R_WR 7'd76
`define SCD_BSRC_R_AP 7'd77
`define SCD_BSRC_R_WTRL 7'd78
`define SCD_BSRC_R_WTRS 7'd79
`define SCD_BSRC_R_R2R 7'd80
`define SCD_BSRC_R_W2W 7'd81
`define SCD_BSRC_R_W2R 7'd82
`define SCD_BSRC_R_RDPD 7'd83

// restart lane, 16-bit
`define SCD_BSRC_R_ANY 7'd84
`define SCD_BSRC_R_DLL 7'd85

// no load: zero count, every phase legal
`define SCD_BSRC_IDLE 7'd86
`endif
