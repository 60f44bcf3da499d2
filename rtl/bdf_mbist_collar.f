+incdir+rtl/include
rtl/tech/bdf_lockup_latch.v
rtl/bdf_mbist_bit_count.v
rtl/bdf_mbist_bit_index.v
rtl/bdf_mbist_bira.v
rtl/bdf_mbist_collar.v
