[options]
mode prove

[engines]
abc pdr

[script]
read_slang --no-implicit-memories -DCHECK_EPOCH -I include spw_fence.v spw_fence_formal.sv --top spw_fence_formal
prep -top spw_fence_formal

[files]
include/spw_params.vh ../../rtl/include/spw_params.vh
include/spw_ops.vh ../../rtl/include/spw_ops.vh
spw_fence.v ../../rtl/spw_fence.v
spw_fence_formal.sv
