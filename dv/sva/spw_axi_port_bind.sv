bind spw_axi_port spw_axi_port_chk #(.OUTSTANDING_W(OUTSTANDING_W)) u_chk (.*);
