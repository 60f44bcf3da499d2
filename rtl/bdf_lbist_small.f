-GNUM_CHAINS=32
-GMAX_CHAIN_LEN=256
-GNUM_CHANNELS=2
-GNUM_DOMAINS=2
-GPRPG_WIDTH=32
-GMISR_WIDTH=32
-GNUM_SESSIONS=4
-GNUM_SEEDS=8
-GGOLDEN_DEPTH=32
-GNUM_TP_CTRL=16
-GNUM_TP_OBS=16
-GSSN_WIDTH=8
-GNUM_MEMS=4
-GMBIST_ADDR_WIDTH=12
// Escape the quote of a sized literal, because slang reads it as the start of a string
-GMEM_ADDR_WIDTH=80\'h0000000000000003214C
-GMEM_DOMAIN=48\'h000000000208
-GMBIST_PIPE=1
-GTEMP_WIDTH=10
-GCHAIN_DOMAIN=1536\'h208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208
-GTP_CTRL_DOMAIN=768\'h208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208
-GTP_OBS_DOMAIN=768\'h208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208208
-GDOMAIN_CHAIN_LEN=104\'h08004002001000800400200100
-f rtl/bdf_lbist.f
