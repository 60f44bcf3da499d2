-GNUM_CHAINS=512
-GMAX_CHAIN_LEN=1024
-GNUM_CHANNELS=16
-GNUM_DOMAINS=8
-GPRPG_WIDTH=64
-GMISR_WIDTH=64
-GNUM_SESSIONS=8
-GNUM_SEEDS=32
-GGOLDEN_DEPTH=256
-GNUM_TP_CTRL=64
-GNUM_TP_OBS=64
-GSSN_WIDTH=8
-GNUM_MEMS=16
-GMBIST_ADDR_WIDTH=14
// Escape the quote of a sized literal, because slang reads it as the start of a string
-GMEM_ADDR_WIDTH=80\'h610CD29D2B4298E4298E
-GMEM_DOMAIN=48\'hFAC688FAC688
-GMBIST_PIPE=2
-GTEMP_WIDTH=10
-GCHAIN_DOMAIN=1536\'hFAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688
-GTP_CTRL_DOMAIN=768\'hFAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688
-GTP_OBS_DOMAIN=768\'hFAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688FAC688
-GDOMAIN_CHAIN_LEN=104\'h20010008004002001000800400
-f rtl/bdf_lbist.f
