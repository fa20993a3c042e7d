`verilator_config

// The package holds constants that only the checkers and testbenches use
lint_off -rule UNUSEDPARAM -file "*rtl/core/kl_pkg.sv" -match "*BANK_READ_LATENCY*"
lint_off -rule UNUSEDPARAM -file "*rtl/core/kl_pkg.sv" -match "*TOKEN_BOUND*"

// The frame context carries the whole parameter set and each processing unit reads its own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/kl_proc_if.sv" -match "*'param'*"

// Read by the bound checkers only: the draining bank and the bank of the head token
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/kl_proc_if.sv" -match "*'bank'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/kl_token_if.sv" -match "*'head'*"

// Pass 2 registers the whole parameter set at its input and its units read their own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/engine/kl_pass2.sv" -match "*'param_q'*"

// The correlator's units take the table depth and the monitor's bin count under the package's own
// names, so that proofs can run them small while the package keeps the shipped sizes
lint_off -rule VARHIDDEN -file "*rtl/xcorr/*" -match "*'CODE_ENTRIES'*"
lint_off -rule VARHIDDEN -file "*rtl/xcorr/*" -match "*'MON_BINS'*"

// Pipeline depths of the correlator that only its checkers use
lint_off -rule UNUSEDPARAM -file "*rtl/xcorr/kl_xc_pkg.sv" -match "*XC_LATENCY*"
lint_off -rule UNUSEDPARAM -file "*rtl/xcorr/kl_xc_pkg.sv" -match "*MON_LATCH_EDGES*"
lint_off -rule UNUSEDPARAM -file "*rtl/xcorr/kl_xc_pkg.sv" -match "*LISTEN_NS*"

// The scheduler's active copy and its shadow reach every unit whole, and each unit reads its own
// fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/kl_sc_cfg_if.sv" -match "*'active'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/kl_sc_cfg_if.sv" -match "*'shadow'*"

// CTRL reaches the scheduler's units whole: STAT_CLEAR acts in the register file itself, and the
// tracker reads ENABLE as it stands after the edge
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/kl_sc_cfg_if.sv" -match "*'enable_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/kl_sc_cfg_if.sv" -match "*'stat_clear'*"

// The synchronizer's latency is named for the models and testbenches, and no RTL unit reads it
lint_off -rule UNUSEDPARAM -file "*rtl/sched/kl_sc_pkg.sv" -match "*SYNC_EDGES*"
