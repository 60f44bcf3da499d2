[options]
timeout 120
mode prove

[engines]
abc pdr

[script]
read_slang -Werror=unconnected-input-port -D FORMAL -I . --top bdf_bira_formal bdf_mbist_bit_count.v bdf_mbist_bit_index.v bdf_mbist_bira.v bdf_bira_formal.sv
prep -top bdf_bira_formal

[files]
../../rtl/bdf_mbist_bit_count.v
../../rtl/bdf_mbist_bit_index.v
../../rtl/bdf_mbist_bira.v
bdf_bira_formal.sv
