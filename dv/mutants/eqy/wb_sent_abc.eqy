[options]

[gold]
read_verilog -sv -I include gold.v wb_eq.v
prep -flatten -top wb_eq
memory_map
opt_clean
setundef -zero -init w:* w:*wbb_sent* %d

[gate]
read_verilog -sv -I include gate.v wb_eq.v
prep -flatten -top wb_eq
memory_map
opt_clean
setundef -zero -init w:* w:*wbb_sent* %d

[match *]
nodefault
gold-match clk
gold-match rst_n
gold-match fifo_cr_avail
gold-match wbb_cr_avail
gold-match d_fifo_take
gold-match d_wbb_take
gold-match t_fifo_give
gold-match t_wbb_give
gold-match wb_admit_ok
gold-match fe_store_wait
gold-match wb_op_valid
gold-match wb_op_set
gold-match wb_op_way
gold-match wb_op_tag
gold-match wb_op_slot
gold-match wb_op_grant
gold-match t_wb_enq_valid
gold-match t_wb_enq_set
gold-match t_wb_enq_way
gold-match t_wb_enq_tag
gold-match t_wb_cap_valid
gold-match t_wb_cap_kind
gold-match t_wb_cap_slot
gold-match t_wb_cap_set
gold-match t_wb_cap_way
gold-match t_wb_cap_tag
gold-match t_wb_cap_mask
gold-match t_wb_cap_epoch
gold-match t_wb_cap_old
gold-match t_wb_nack_valid
gold-match t_wb_nack_pending
gold-match t_wb_nack_slot
gold-match b_wb_cap_data
gold-match fence_e
gold-match epoch_adv
gold-match mshr_unsent_ep
gold-match mshr_old_unsent
gold-match fence_drain
gold-match fence_scope
gold-match fence_err_clear
gold-match wr_valid
gold-match wr_ready
gold-match wr_block
gold-match wr_mask
gold-match wr_data
gold-match wr_scope
gold-match l2w_ack
gold-match l2w_err
gold-match wb_pend_valid
gold-match wb_pend_block
gold-match wb_empty
gold-match wb_count
gold-match wb_write_err
gold-match err_write
gold-match err_write_addr

[collect *]
group *

[strategy bmc]
use sby
depth 24
xprop off
engine abc bmc3
option mode bmc
