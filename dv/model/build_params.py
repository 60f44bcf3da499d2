# Block parameters of the model's builds


def pack_table(entries, width):
    """A packed parameter table, entry m in bits [width * m + width - 1:width * m]."""
    value = 0
    for index, entry in enumerate(entries):
        value |= entry << (width * index)
    return value


SMALL_MEMORIES = dict(NUM_MEMS=4, MBIST_ADDR_WIDTH=12, MBIST_PIPE=1,
                      MEM_ADDR_WIDTH=pack_table([12, 10, 8, 6], 5),
                      MEM_DOMAIN=pack_table([0, 1, 0, 1], 3))
LARGE_MEMORIES = dict(NUM_MEMS=16, MBIST_ADDR_WIDTH=14, MBIST_PIPE=2,
                      MEM_ADDR_WIDTH=pack_table([14, 12, 10, 8, 14, 12, 10, 8, 11, 9, 7, 5,
                                                 13, 6, 4, 12], 5),
                      MEM_DOMAIN=pack_table(list(range(8)) * 2, 3))

SMALL_BUILD = dict(NUM_CHAINS=32, MAX_CHAIN_LEN=256, NUM_CHANNELS=2, NUM_DOMAINS=2,
                   PRPG_WIDTH=32, MISR_WIDTH=32, NUM_SESSIONS=4, NUM_SEEDS=8, GOLDEN_DEPTH=32,
                   NUM_TP_CTRL=16, NUM_TP_OBS=16, **SMALL_MEMORIES)
REFERENCE = dict(NUM_CHAINS=64, MAX_CHAIN_LEN=128, NUM_CHANNELS=4, NUM_DOMAINS=4,
                 PRPG_WIDTH=32, MISR_WIDTH=32, NUM_SESSIONS=4, NUM_SEEDS=8, GOLDEN_DEPTH=32,
                 NUM_TP_CTRL=16, NUM_TP_OBS=16)
