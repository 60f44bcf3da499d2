// Collar checker binding

bind bdf_mbist_collar bdf_mbist_collar_checker #(
    .BUS_ADDR_WIDTH(BUS_ADDR_WIDTH),
    .ADDR_WIDTH    (ADDR_WIDTH),
    .DATA_WIDTH    (DATA_WIDTH),
    .ROW_WIDTH     (ROW_WIDTH),
    .SPARE_ROWS    (SPARE_ROWS),
    .SPARE_COLS    (SPARE_COLS)
) u_collar_checker (
    .clk(clk),
    .rst_n(rst_n),
    .test_en(test_en),
    .collar_sel_q(collar_sel_q),
    .collar_op_q(collar_op_q),
    .collar_addr_q(collar_addr_q),
    .collar_pass_q(collar_pass_q),
    .collar_repair_q(collar_repair_q),
    .mem_ce(mem_ce),
    .func_rdata(func_rdata),
    .collar_load(collar_load),
    .collar_load_row_used(collar_load_row_used),
    .collar_load_row_addr(collar_load_row_addr),
    .collar_load_col_used(collar_load_col_used),
    .collar_load_col_bit(collar_load_col_bit),
    .bira_row_used(bira_row_used),
    .bira_row_addr(bira_row_addr),
    .bira_col_used(bira_col_used),
    .bira_col_bit(bira_col_bit),
    .collar_applied_row_used_q(collar_applied_row_used_q),
    .collar_applied_row_addr_q(collar_applied_row_addr_q),
    .collar_applied_col_used_q(collar_applied_col_used_q),
    .collar_applied_col_bit_q(collar_applied_col_bit_q)
);
