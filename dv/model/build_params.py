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


# Domain tables of the run of one domain

DOMAIN_TABLES = ("CHAIN_DOMAIN", "TP_CTRL_DOMAIN", "TP_OBS_DOMAIN")
DOMAIN_TABLE_SIZES = {"CHAIN_DOMAIN": "NUM_CHAINS", "TP_CTRL_DOMAIN": "NUM_TP_CTRL",
                      "TP_OBS_DOMAIN": "NUM_TP_OBS"}


def domain_tables(params):
    """CHAIN_DOMAIN, TP_CTRL_DOMAIN, TP_OBS_DOMAIN and DOMAIN_CHAIN_LEN as lists.

    A table that params does not set takes the shipped builds' value: entry i in domain
    i mod NUM_DOMAINS, and every L_d equal to MAX_CHAIN_LEN.
    """
    domains = params["NUM_DOMAINS"]
    tables = {}
    for name in DOMAIN_TABLES:
        count = params[DOMAIN_TABLE_SIZES[name]]
        given = params.get(name)
        entries = [i % domains for i in range(count)] if given is None else list(given)[:count]
        if len(entries) != count:
            raise ValueError(f"{name} needs {count} entries, got {len(entries)}")
        tables[name] = [int(v) for v in entries]
    given = params.get("DOMAIN_CHAIN_LEN")
    lengths = [params["MAX_CHAIN_LEN"]] * domains if given is None else list(given)[:domains]
    if len(lengths) != domains:
        raise ValueError(f"DOMAIN_CHAIN_LEN needs {domains} entries, got {len(lengths)}")
    tables["DOMAIN_CHAIN_LEN"] = [int(v) for v in lengths]
    return tables


def domain_table_error(params):
    """The first way the domain tables leave the legal region, or None."""
    tables = domain_tables(params)
    domains = params["NUM_DOMAINS"]
    for name in DOMAIN_TABLES:
        for index, entry in enumerate(tables[name]):
            if not 0 <= entry < domains:
                return f"{name}[{index}] = {entry} is not below NUM_DOMAINS {domains}"
    lengths = tables["DOMAIN_CHAIN_LEN"]
    for domain, length in enumerate(lengths):
        if not 2 <= length <= params["MAX_CHAIN_LEN"]:
            return f"DOMAIN_CHAIN_LEN[{domain}] = {length} is outside 2 to MAX_CHAIN_LEN"
    if max(lengths) != params["MAX_CHAIN_LEN"]:
        return f"the longest DOMAIN_CHAIN_LEN entry {max(lengths)} is not MAX_CHAIN_LEN"
    return None


def packed_domain_tables(params):
    """The four tables packed as bdf_lbist_top takes them, unused entries zero."""
    tables = domain_tables(params)
    return {name: pack_table(tables[name], 13 if name == "DOMAIN_CHAIN_LEN" else 3)
            for name in tables}
