[options]
timeout 60
mode prove

[engines]
abc pdr

[script]
read_slang -Werror=unconnected-input-port -D FORMAL -I . --top bdf_mbist_bus_formal bdf_mbist_ctrl.v bdf_mbist_bus_formal.sv
prep -top bdf_mbist_bus_formal
flatten
techmap t:$shiftx t:$bmux t:$demux
setundef -zero

[files]
../../rtl/include/bdf_mbist_defs.vh
../../rtl/include/bdf_mbist_alg.vh
../../rtl/bdf_mbist_ctrl.v
bdf_mbist_bus_formal.sv
