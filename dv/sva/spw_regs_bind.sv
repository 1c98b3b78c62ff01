// spw_regs sees only the core reset and a select already closed by the
// reset pin, so both pins are taken from further up
bind spw_regs spw_regs_chk u_chk (
    .*,
    .pin_rst_n(spw_core.pin_rst_n),
    .pin_psel (spw_l1d_shell.apb_psel)
);
