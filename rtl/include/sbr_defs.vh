`ifndef SBR_DEFS_VH
`define SBR_DEFS_VH

// port widths
`define SBR_ADC_W 8
`define SBR_SW 10
`define SBR_YW 12
`define SBR_TAPW 10
`define SBR_CW 12
`define SBR_IDXW 32
`define SBR_FRW 16
`define SBR_PHW 16
`define SBR_LLRW 6
`define SBR_TUSER_W 10
`define SBR_AXIL_AW 12
`define SBR_AXIL_DW 32
`define SBR_CNTW 16
`define SBR_SKEW_INT_W 6
`define SBR_SKEW_FRAC_W 5
// tap-shift code that asks for the y filters to be rebuilt, both outputs carrying one source
`define SBR_SKEW_ONE_SOURCE 4'b1000
`define SBR_SHIFT_W 4
`define SBR_CD_W 16
`define SBR_NTAP_W 6
`define SBR_MODE_W 2
`define SBR_TONE_W 16
`define SBR_FREQ_W 24

`endif
