rtl/spw_sram_1rw_be.v
rtl/spw_sram_1r1w.v
rtl/spw_rst_sync.v
rtl/spw_bank.v
rtl/spw_bank_array.v
rtl/spw_xbar.v
rtl/spw_fe.v
rtl/spw_plru.v
rtl/spw_tag_arb.v
rtl/spw_tag_store.v
rtl/spw_tag_pipe.v
rtl/spw_park_pool.v
rtl/spw_fill_stage.v
rtl/spw_mshr.v
rtl/spw_write_hold.v
rtl/spw_wb.v
rtl/spw_wt.v
rtl/spw_fence.v
rtl/spw_amo_alu.v
rtl/spw_amo.v
rtl/spw_regs.v
rtl/spw_l2_mux.v
rtl/spw_core.v
rtl/spw_l1d_shell.v
rtl/spw_axi_port.v
rtl/spw_l1d_infer.v
