// Memory BIST cover bindings

bind bdf_mbist_ctrl bdf_mbist_cover u_mbist_cover (
    .clk                 (clk),
    .rst_n               (rst_n),
    .seq_mb_start        (seq_mb_start),
    .seq_mb_abort        (seq_mb_abort),
    .mb_active           (mb_active),
    .mb_done             (mb_done),
    .sess_repair_q       (sess_repair_q),
    .sess_load_q         (sess_load_q),
    .sess_algorithm_q    (sess_algorithm_q),
    .engine_abort        (engine_abort),
    .phase_pass          (phase_q == PHASE_PASS),
    .phase_shift         (phase_q == PHASE_SHIFT),
    .load_first_q        (load_first_q),
    .mbist_cmd_op        (mbist_cmd_op),
    .mbist_cmd_background(mbist_cmd_background),
    .mbist_cmd_pass      (mbist_cmd_pass)
);

bind bdf_mbist_collar bdf_mbist_collar_cover #(
    .BUS_ADDR_WIDTH(BUS_ADDR_WIDTH),
    .ADDR_WIDTH    (ADDR_WIDTH),
    .SPARE_ROWS    (SPARE_ROWS),
    .SPARE_COLS    (SPARE_COLS)
) u_collar_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .test_en            (test_en),
    .collar_sel_q       (collar_sel_q),
    .collar_op_q        (collar_op_q),
    .collar_addr_q      (collar_addr_q),
    .collar_status_q    (collar_status_q),
    .collar_fail_count_q(collar_fail_count_q),
    .collar_test_fail   (collar_test_fail),
    .bira_pend_valid    (u_bira.bira_pend_valid_q),
    .bira_take_row      (u_bira.bira_take_row),
    .bira_take_cols     (u_bira.bira_take_cols),
    .bira_res_take_row  (u_bira.bira_res_take_row),
    .bira_res_take_cols (u_bira.bira_res_take_cols),
    .bira_resolving     (u_bira.bira_resolving_q),
    .bira_overflow      (u_bira.bira_overflow_q)
);
