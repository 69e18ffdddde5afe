// Common module checker binds

// Bind a second slv_fifo_chk with IN_HOLD set to any FIFO instance whose sender must hold its offer
bind slv_fifo slv_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_slv_fifo_chk (.*);

bind slv_rr_arb slv_rr_arb_chk #(.N(N)) u_slv_rr_arb_chk (.*);

bind slv_credit_rx slv_credit_rx_chk #(
    .CREDITS(CREDITS),
    .FREE_W (FREE_W)
) u_slv_credit_rx_chk (.*);

bind slv_credit_tx slv_credit_tx_chk #(.MAX_CREDITS(MAX_CREDITS)) u_slv_credit_tx_chk (.*);

bind slv_ram_1p slv_ram_1p_chk #(
    .WORDS(WORDS),
    .WIDTH(WIDTH)
) u_slv_ram_1p_chk (.*);

bind slv_ram_1r1w slv_ram_1r1w_chk #(
    .WORDS(WORDS),
    .WIDTH(WIDTH)
) u_slv_ram_1r1w_chk (.*);
