[options]
timeout 300
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I . --top bdf_answer_formal bdf_ram_1p.v bdf_regfile.v bdf_regfile_sessions.v bdf_regfile_tables.v bdf_regfile_results.v bdf_regfile_golden.v bdf_regfile_mem.v bdf_regfile_stream.v bdf_regfile_throttle.v bdf_answer_formal.sv
prep -top bdf_answer_formal
memory_map
opt_clean
setundef -zero -init

[files]
../../rtl/include/bdf_defs.vh
../../rtl/include/bdf_regmap.vh
../../rtl/tech/bdf_ram_1p.v
../../rtl/bdf_regfile.v
../../rtl/bdf_regfile_sessions.v
../../rtl/bdf_regfile_tables.v
../../rtl/bdf_regfile_results.v
../../rtl/bdf_regfile_golden.v
../../rtl/bdf_regfile_mem.v
../../rtl/bdf_regfile_stream.v
../../rtl/bdf_regfile_throttle.v
../../rtl/include/bdf_mbist_defs.vh
bdf_answer_formal.sv
