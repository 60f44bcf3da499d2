// Compactor checker binding for the unit test

// Hold the checker clock low until the testbench turns it on
// Each module's copy of a port starts from its own random value in Verilator, so a clock
// that is high at time zero gives the checker an edge before any reset.
module tb_compactor_clock_hold (
    input  wire clk,
    output wire clk_held
);

  reg tb_clocks_on;

  initial tb_clocks_on = 1'b0;

  assign clk_held = clk & tb_clocks_on;

endmodule

bind bdf_compactor tb_compactor_clock_hold u_clock_hold (
    .clk(clk),
    .clk_held()
);

bind bdf_compactor bdf_compactor_checker u_compactor_checker (
    .clk(u_clock_hold.clk_held),
    .rst_n(rst_n),
    .shift_slice(shift_slice),
    .seq_load_first(seq_load_first),
    .cmp_misr_valid(cmp_misr_valid)
);
