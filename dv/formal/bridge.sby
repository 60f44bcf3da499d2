[tasks]
once
access
answer
settle

[options]
once: timeout 120
access: timeout 120
answer: timeout 600
settle: timeout 60
mode prove
multiclock on

[engines]
abc pdr

[script]
once: read_slang -D FORMAL -I . --top bdf_bridge_formal bdf_sync.v bdf_jtag_bridge_tck.v bdf_jtag_bridge_clk.v bdf_jtag_bridge.v bdf_bridge_formal.sv
access: read_slang -D FORMAL -D ACCESS -I . --top bdf_bridge_formal bdf_sync.v bdf_jtag_bridge_tck.v bdf_jtag_bridge_clk.v bdf_jtag_bridge.v bdf_bridge_formal.sv
answer: read_slang -D FORMAL -D ANSWER -I . --top bdf_bridge_formal bdf_sync.v bdf_jtag_bridge_tck.v bdf_jtag_bridge_clk.v bdf_jtag_bridge.v bdf_bridge_formal.sv
settle: read_slang -D FORMAL -I . --top bdf_bridge_settle_formal bdf_sync.v bdf_jtag_bridge_tck.v bdf_jtag_bridge_clk.v bdf_jtag_bridge.v bdf_bridge_settle_formal.sv
~settle: prep -top bdf_bridge_formal
settle: prep -top bdf_bridge_settle_formal

[files]
../../rtl/include/bdf_defs.vh
../../rtl/include/bdf_regmap.vh
../../rtl/tech/bdf_sync.v
../../rtl/bdf_jtag_bridge_tck.v
../../rtl/bdf_jtag_bridge_clk.v
../../rtl/bdf_jtag_bridge.v
bdf_bridge_formal.sv
bdf_bridge_settle_formal.sv
