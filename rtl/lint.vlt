`verilator_config

// the domain reset out of spw_rst_sync is also sampled by its own last stage,
// and verilator traces that sampling onto every flop cleared by the domain
lint_off -rule SYNCASYNCNET -file "*rtl/spw_*.v" -match "*rst_n*"
