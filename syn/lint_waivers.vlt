`verilator_config

// the generator's work does not depend on the parallelism, P keeps the instance interface uniform
lint_off -rule UNUSEDPARAM -file "*rtl/cdg/sbr_cdg.v" -match "*'P'*"

// only the top ten phase bits address the sine table
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/sbr_sincos.v" -match "*phase*"
