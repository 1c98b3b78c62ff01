bind spw_fence spw_fence_chk u_chk (.*);
