`verilator_config

// unreachable defaults: the state registers are reset and only written with
// named states, so the spare encodings never occur
coverage_off -file "rtl/spw_fence.v" -lines 303
coverage_off -file "rtl/spw_fence.v" -lines 465
