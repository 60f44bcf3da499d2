[tasks]
counters
take

[options]
timeout 120
mode prove

[engines]
abc pdr

[script]
counters: read_slang -Werror=unconnected-input-port -D FORMAL -D COUNTERS -I . --top bdf_throttle_formal bdf_sync.v bdf_throttle.v bdf_throttle_formal.sv
take: read_slang -Werror=unconnected-input-port -D FORMAL -D TAKE -I . --top bdf_throttle_formal bdf_sync.v bdf_throttle.v bdf_throttle_formal.sv
prep -top bdf_throttle_formal

[files]
../../rtl/include/bdf_defs.vh
../../rtl/tech/bdf_sync.v
../../rtl/bdf_throttle.v
bdf_throttle_formal.sv
