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
-f rtl/bdf_lbist.f
