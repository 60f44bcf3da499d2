// Register file checker binding for the unit test

// Hold the checker clock low until the testbench turns it on
// Each module's copy of a port starts from its own random value in Verilator, so a clock
// that is high at time zero gives the checkers an edge before any reset.
module tb_regfile_clock_hold (
    input  wire clk,
    output wire clk_held
);

  reg tb_clocks_on;

  initial tb_clocks_on = 1'b0;

  assign clk_held = clk & tb_clocks_on;

endmodule

bind bdf_regfile tb_regfile_clock_hold u_clock_hold (
    .clk(clk),
    .clk_held()
);

bind bdf_regfile bdf_lock_checker u_lock_checker (
    .clk(u_clock_hold.clk_held),
    .rst_n(rst_n),
    .locked(locked),
    .abort_accept(abort_accept),
    .table_write(register_write && (session_mapped || in_seed || in_mask || tp_ctrl_mapped ||
        tp_obs_mapped || in_mem || in_stream || in_throttle)),
    .golden_write(golden_start && req_write),
    .run_cfg_q(run_cfg_q),
    .irq_en_q(irq_en_q),
    .shift_cfg_q(shift_cfg_q),
    .timeout_q(timeout_q),
    .sticky_q(sticky_q),
    .apb_take(apb_take),
    .bridge_take(bridge_take),
    .req_write(req_write),
    .apb_rsp_valid(apb_rsp_valid),
    .apb_rsp_error(apb_rsp_error),
    .bridge_rsp_valid(bridge_rsp_valid),
    .bridge_rsp_error(bridge_rsp_error)
);

bind bdf_regfile bdf_answer_checker u_answer_checker (
    .clk(u_clock_hold.clk_held),
    .rst_n(rst_n),
    .bridge_req_valid(bridge_req_valid),
    .bridge_rsp_valid(bridge_rsp_valid),
    .diag_golden_req(diag_golden_req)
);
