bind spw_bank_array spw_bank_array_chk #(.WQ_DEPTH(WQ_DEPTH)) u_chk (.*);
bind spw_bank spw_bank_chk #(.WQ_DEPTH(WQ_DEPTH)) u_chk (.*);
bind spw_xbar spw_xbar_chk u_chk (.*);
