`verilator_config

// the generator's work does not depend on the parallelism, P keeps the instance interface uniform
lint_off -rule UNUSEDPARAM -file "*rtl/cdg/sbr_cdg.v" -match "*'P'*"

// only the top ten phase bits address the sine table
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sbr_sincos.v" -match "*phase*"

// UNUSEDPARAM is also switched off inside rtl/include/sbr_params.vh by a pragma, because every
// unit includes the shared constants whole and uses only some of them; a file rule here cannot
// reach declarations made through an include

// the frame grid arithmetic uses index bits 27:0 only
lint_off -rule UNUSEDSIGNAL -file "*rtl/dmap/sbr_dmap.v" -match "*fs_index*31:28*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dmap/sbr_dmap.v" -match "*held_start*31:28*"

// bank and tap-set tags leave their units only for the bound checkers
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/sbr_top.v" -match "*'cdc_bank'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/sbr_top.v" -match "*'eq_tapset'*"

// the control unit drives the datapath reset from a flop and also reads that flop to
// issue cmt_now in the first cycle after the reset ends
lint_off -rule SYNCASYNCNET -file "*rtl/ctl/sbr_ctl_regs.v" -match "*dp_rst_n_q*"

// the synchronizer chain is one vector whose first stage feeds the second as data and whose
// last stage is the reset of the core
lint_off -rule SYNCASYNCNET -file "*rtl/common/sbr_rst_sync.v" -match "*sync_q*"

// the clock-tone magnitude feeds only the metro dispersion scan, so campus leaves it open
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/sbr_top.v" -match "*'tr_tone_*"

// campus has no dispersion compensator, so the dispersion and scan settings have no consumer
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/sbr_top.v" -match "*'ctl_cd_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/sbr_top.v" -match "*'ctl_scan_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/sbr_top.v" -match "*'seq_cd_load'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/sbr_top.v" -match "*'seq_scan_go'*"

// campus forms the detector products in sbr_tr_lag, so the metro product registers stay empty
lint_off -rule UNUSEDSIGNAL -file "*rtl/tr/sbr_tr_ted.v" -match "*'comps'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tr/sbr_tr_ted.v" -match "*'rprod_s8'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tr/sbr_tr_ted.v" -match "*'qprod_s8'*"
