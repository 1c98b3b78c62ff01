bind spw_amo spw_amo_chk #(.WB_PEND(WB_PEND)) u_chk (.*);
