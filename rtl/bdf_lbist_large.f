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
-f rtl/bdf_lbist.f
