# Run of one domain

import re

import numpy as np
import pytest

from dv.model import compactor, config_check, cut_sim, regs, slow_reference, stream, timeline
from dv.model.adapters import CutSimAdapter, RefCutAdapter, SweepCutAdapter
from dv.model.build_params import REFERENCE, SMALL_BUILD, SMALL_MEMORIES, domain_tables
from dv.model.lbist_model import X, IllegalConfiguration, LbistModel, XInMisrError
from dv.model.regs import Globals, Session, StreamConfig
from dv.model.tiny_cut import TinyCut


def progress(message):
    print(f"[test_domain] {message}", flush=True)


def build(base, **changes):
    params = dict(base)
    params.update(changes)
    return params


def one_domain(domain, **fields):
    return Globals(scope=1, domain=domain, **fields)


def bist(domain, **fields):
    fields.setdefault("patterns", 4)
    return Session(domains=1 << domain, **fields)


# Three domains of unequal chains, seven chains so that the wrap also crosses a domain
SWEEP = dict(num_chains=7, max_chain_len=12, num_domains=3, num_tp_ctrl=3, num_tp_obs=3,
             unequal=1)


def sweep_setup(**changes):
    options = dict(SWEEP, **changes)
    sweep = cut_sim.SweepCutModel(**options)
    cut = SweepCutAdapter(sweep, x_src=None)
    lengths = domain_length_table(sweep.chain_lengths, sweep.chain_domains, options["num_domains"],
                                  options["max_chain_len"])
    params = build(SMALL_BUILD, NUM_CHAINS=options["num_chains"],
                   MAX_CHAIN_LEN=options["max_chain_len"], NUM_DOMAINS=options["num_domains"],
                   NUM_TP_CTRL=options["num_tp_ctrl"], NUM_TP_OBS=options["num_tp_obs"],
                   DOMAIN_CHAIN_LEN=lengths, **cut.model_params())
    return sweep, cut, params


def domain_length_table(chain_lengths, chain_domains, num_domains, max_chain_len):
    lengths = [2] * num_domains
    for length, domain in zip(chain_lengths, chain_domains):
        lengths[domain] = max(lengths[domain], int(length))
    if max(lengths) != max_chain_len:
        raise ValueError("no domain holds a chain of MAX_CHAIN_LEN cells")
    return lengths


# Registers


def test_run_cfg_and_status_fields():
    run = one_domain(5, sessions=3)
    assert dict(regs.global_writes(run, SMALL_BUILD))[regs.RUN_CFG] == 3 | 1 << 8 | 5 << 12
    assert dict(regs.global_writes(Globals(sessions=2), SMALL_BUILD))[regs.RUN_CFG] == 2
    assert regs.lookup(regs.RUN_CFG, SMALL_BUILD).writable == 0xF | 1 << 8 | 0x7 << 12
    assert regs.status_scope_bits(run) == 1 << 12 | 5 << 13
    assert regs.status_scope_bits(Globals(domain=5)) == 0
    assert regs.status_scope_bits(None) == 0
    assert regs.status_test_mode(0b0100) == regs.STATUS_TEST_MODE
    assert regs.status_test_mode(0) == 0
    progress("RUN_CFG scope and D, STATUS scope, D and test mode")


def test_default_domain_tables():
    tables = domain_tables(SMALL_BUILD)
    assert tables["CHAIN_DOMAIN"] == [c % 2 for c in range(32)]
    assert tables["TP_CTRL_DOMAIN"] == [i % 2 for i in range(16)]
    assert tables["TP_OBS_DOMAIN"] == [i % 2 for i in range(16)]
    assert tables["DOMAIN_CHAIN_LEN"] == [256, 256]
    progress("default tables: entry i in domain i mod NUM_DOMAINS, every L_d = MAX_CHAIN_LEN")


@pytest.mark.parametrize("change, words", [
    (dict(CHAIN_DOMAIN=[2] + [0] * 31), "CHAIN_DOMAIN[0]"),
    (dict(TP_OBS_DOMAIN=[0] * 15 + [7]), "TP_OBS_DOMAIN[15]"),
    (dict(DOMAIN_CHAIN_LEN=[256, 1]), "outside 2"),
    (dict(DOMAIN_CHAIN_LEN=[256, 257]), "outside 2"),
    (dict(DOMAIN_CHAIN_LEN=[128, 200]), "not MAX_CHAIN_LEN"),
    (dict(DOMAIN_CHAIN_LEN=[256, 100]), "domain 1 has a chain of 256"),
])
def test_illegal_domain_tables(change, words):
    with pytest.raises(IllegalConfiguration, match=re.escape(words)):
        LbistModel(build(SMALL_BUILD, **change))
    progress(f"refused: {words}")


# Configuration check


def check(run, sessions, params=SMALL_BUILD, **options):
    return config_check.check(run, sessions, params, **options)


def test_domain_code_after_global_codes():
    good = [bist(0)]
    assert check(one_domain(2, sessions=1), good) == (config_check.SCOPE_DOMAIN, 0)
    assert check(one_domain(1, sessions=1), [bist(1)]) == (0, 0)
    assert check(Globals(sessions=1, domain=7), [Session(domains=3, patterns=4)]) == (0, 0)

    # Codes 1 to 4 come first
    assert check(one_domain(2, sessions=0), good) == (config_check.SESSIONS_RANGE, 0)
    assert check(one_domain(2, sessions=1, div_sel=3), good) == (config_check.DIV_SELECT, 0)
    assert check(one_domain(2, sessions=1, se_pre=0), good) == (config_check.SE_PRE_ZERO, 0)
    assert check(one_domain(2, sessions=1, se_post=0), good) == (config_check.SE_POST_ZERO, 0)

    # Code 25 comes before the stream globals and before every session code
    config = StreamConfig(source=1, node_enable=1, receive=1, overrun=1)
    assert check(one_domain(2, sessions=1), good, stream=config) == (config_check.SCOPE_DOMAIN, 0)
    assert check(one_domain(0, sessions=1), good, stream=config) == (config_check.STREAM_TIMEOUT, 0)
    assert check(one_domain(2, sessions=1), [Session(mode=1)]) == (config_check.SCOPE_DOMAIN, 0)
    progress("code 25 follows code 4 and precedes codes 19 to 21 and every session code")


def test_session_codes_in_order():
    params = build(SMALL_BUILD, **SMALL_MEMORIES)
    run = one_domain(1, sessions=1)
    cases = [
        # Code 26 for every other mode, ahead of the mode's own codes
        (Session(mode=regs.MODE_TOPUP, domains=2, patterns=4), config_check.SCOPE_MODE),
        (Session(mode=regs.MODE_TOPUP, domains=2, patterns=0, tp_ctrl=1), config_check.SCOPE_MODE),
        (Session(mode=regs.MODE_RERUN, diag_session=0), config_check.SCOPE_MODE),
        (Session(mode=regs.MODE_MEMORY, mbist_mode=3, mem_set=1), config_check.SCOPE_MODE),
        # Code 27 for any set but {D}, ahead of codes 6 to 13
        (Session(domains=0, patterns=4), config_check.SCOPE_SET),
        (Session(domains=3, patterns=4), config_check.SCOPE_SET),
        (Session(domains=1, patterns=4), config_check.SCOPE_SET),
        (Session(domains=1 << 5, patterns=4), config_check.SCOPE_SET),
        (Session(domains=3, patterns=0, tp_ctrl=1), config_check.SCOPE_SET),
        # Code 28 for a test point of another domain, ahead of codes 6 to 13
        (bist(1, tp_ctrl=1 << 4), config_check.SCOPE_TEST_POINT),
        (bist(1, tp_obs=1 << 14), config_check.SCOPE_TEST_POINT),
        (bist(1, patterns=0, tp_ctrl=1 << 2), config_check.SCOPE_TEST_POINT),
        (bist(1, fill=5, tp_obs=1), config_check.SCOPE_TEST_POINT),
        # Test points of D and bits past NUM_TP_CTRL pass, later codes follow
        (bist(1, tp_ctrl=0xAAAA, tp_obs=0xAAAA), config_check.OK),
        (bist(1, tp_ctrl=1 << 16), config_check.OK),
        (bist(1, patterns=0, tp_ctrl=0x2), config_check.PATTERNS_ZERO),
        (bist(1, fill=5), config_check.FILL),
        (bist(1, seed_base=8), config_check.SEEDS),
        (bist(1, pulse_start=[0, 15] + [0] * 6, pulse_count=[1, 2] + [1] * 6),
         config_check.PULSE_PROGRAM),
    ]
    for session, code in cases:
        assert check(run, [session], params) == (code, 0), session
    progress(f"{len(cases)} sessions give codes 26, 27 and 28 in order and then the others")

    # Sessions are checked in order, each with its own codes first
    run = one_domain(1, sessions=3)
    sessions = [bist(1), bist(1, patterns=0), Session(mode=regs.MODE_TOPUP, domains=2)]
    assert check(run, sessions, params) == (config_check.PATTERNS_ZERO, 1)
    sessions[1] = bist(1)
    assert check(run, sessions, params) == (config_check.SCOPE_MODE, 2)
    progress("a later session's code 26 waits for the earlier sessions' codes")


def test_stream_changes_no_scope_rule():
    config = StreamConfig(source=1, node_enable=1, receive=1, transmit=1)
    run = one_domain(0, sessions=2, timeout=10)
    assert check(run, [bist(0), bist(0)], stream=config) == (0, 0)
    topup = Session(mode=regs.MODE_TOPUP, domains=1, patterns=4)
    assert check(run, [bist(0), topup], stream=config) == (config_check.SCOPE_MODE, 1)
    assert check(run, [bist(0), bist(1)], stream=config) == (config_check.SCOPE_SET, 1)
    progress("stream mode keeps codes 26 to 28")


def test_check_time_bound_covers_both_scopes():
    sessions = [bist(1)] * 4
    for scope in (0, 1):
        run = Globals(sessions=4, scope=scope, domain=1)
        assert config_check.check_cycles(run, sessions) == 8 + 8 * 4
    progress("check bound 8 + 8 * SESSIONS in both scopes")


def test_refused_run_of_one_domain():
    sweep, cut, params = sweep_setup()
    model = LbistModel(params)
    result = model.run(one_domain(1, sessions=1, seeds=[0xACE1]), [bist(2)], cut)
    assert result.sticky == regs.STICKY_CONFIG_ERROR
    assert (result.error_code, result.error_session) == (config_check.SCOPE_SET, 0)
    assert not result.entered_test_mode and not result.sessions
    progress("a refused run never enters test mode")


# Pattern timeline, entry, exit and retry


@pytest.mark.parametrize("div_sel", [0, 1, 2])
def test_period_of_a_run_of_one_domain(div_sel):
    params = build(SMALL_BUILD, NUM_DOMAINS=3, DOMAIN_CHAIN_LEN=[256, 40, 7])
    div = 2 << div_sel
    for domain, length in ((0, 256), (1, 40), (2, 7)):
        session = bist(domain, pulse_count=[3] * 8, pulse_start=[2] * 8)
        run = one_domain(domain, div_sel=div_sel, se_pre=2, se_post=3)
        load = timeline.LoadTimeline.for_session(run, session, params)
        window = 2 + 5 + max(3, div // 2)
        assert load.length == length
        assert load.period == length * div + window
        assert timeline.run_period(run, session, params) == length * div + window
        assert load.shift_pulses() == [t * div for t in range(length)]
        assert load.w0 == (length - 1) * div + div
        for other in range(3):
            if other == domain:
                assert load.capture_pulses(other) == [load.w0 + 2 + k for k in range(2, 5)]
                assert load.se_fall(other) == load.w0
                continue
            assert load.free_running(other)
            assert load.capture_pulses(other) == [] and load.se_fall(other) is None
            assert load.clock_edges(other) == list(range(load.period))
    own = timeline.session_clock_edges(load, 2, 2)
    assert len(own) == 3 * length + 2 * 3
    assert timeline.session_clock_edges(load, 2, 0) == list(range(own[-1] + 1))
    whole = timeline.LoadTimeline.for_session(Globals(div_sel=div_sel), bist(1), params)
    assert whole.length == 256 and not whole.free_running(0)
    progress(f"DIV {div}: period L_D * DIV + WN for L_D of 256, 40 and 7")


def test_entry_exit_and_retry_edges():
    assert timeline.domain_entry_edges(100) == {"isolate": 100, "close": 102,
                                                "test_mode": 103, "scan_on": 104}

    # rst_ack sampled high first at edge 120 and low again at edge 140
    edges = timeline.domain_exit_edges(110, 120, 140)
    assert edges == {"stop": 110, "request": 111, "release": 122, "unisolate": 124,
                     "end_request": 125, "idle": 142}
    assert timeline.domain_exit_edges(110, 120)["idle"] is None
    with pytest.raises(ValueError):
        timeline.domain_exit_edges(110, 109)
    with pytest.raises(ValueError):
        timeline.domain_exit_edges(110, 120, 122)

    # Retry with rst_ack never raised, and with a late rst_ack still high at K
    assert timeline.handshake_retry_edges(500) == {"request_low": 501, "request_high": 502}
    assert timeline.handshake_retry_edges(500, ack_low_edge=510) == \
        {"request_low": 501, "request_high": 512}

    # Abort key and TAP reset near the end of the check of a run entering at edge 100
    assert [timeline.check_abort_outcome(k, 100) for k in range(96, 101)] == \
        ["check", "check", "entry", "entry", "entry"]
    assert timeline.tap_reset_key_edges(94) == (96, 97)
    progress("entry E..E+4, exit X, X+1, Y, Y+2, Y+3, idle, retry K+1 and K+2 or later, "
             "abort key in the check up to E-3")


# Scan data of a run of one domain


def sweep_reference(params, sweep, run, session, cut, domain):
    full = build(params, CHAIN_DOMAIN=[int(v) for v in sweep.chain_domains])
    masks = []
    reference = slow_reference.session(full, [int(v) for v in sweep.chain_lengths], run, session,
                                       cut, masks, domain=domain)
    return reference, masks


@pytest.mark.parametrize("fill, dynamic", [(0, 0), (3, 0), (0, 1)])
def test_run_against_bit_level_reference(fill, dynamic):
    sweep, cut, params = sweep_setup()
    lengths = params["DOMAIN_CHAIN_LEN"]
    model = LbistModel(params)
    for domain in range(3):
        run = one_domain(domain, sessions=1, seeds=[0x1D0F, 0xBEEF, 0x0F0F],
                         static_mask=1 << ((domain + 3) % 7))
        session = bist(domain, patterns=5, reseed=2, checkpoint=2, fill=fill,
                       dynamic_masking=dynamic, mask_seed=0x5EED, tp_ctrl=1 << domain,
                       xslices=[0, 3, lengths[domain] - 1, 10, 11] + [None] * 3,
                       pulse_count=[2] * 8)
        result = model.run(run, [session], cut, compare=False)
        (slices, loaded, unloads, signatures), masks = sweep_reference(
            params, sweep, run, session, cut, domain)
        trace = result.sessions[0].trace
        L = lengths[domain]
        assert trace.load_slices.shape == (6, L, 7)
        assert np.array_equal(trace.load_slices, np.array(slices)), "load slices differ"
        assert np.array_equal(trace.loaded_states, np.array(loaded)), "loaded states differ"
        for load in range(1, 6):
            assert np.array_equal(trace.unload_slices[load], np.array(unloads[load])), load
            assert np.array_equal(trace.unload_masks[load], np.array(masks[load], dtype=bool))
        assert result.sessions[0].signatures == signatures
        assert result.scope == 1 and result.domain == domain
        progress(f"domain {domain}, L_D {L}, fill {fill}, dynamic {dynamic}: "
                 f"{len(signatures)} signatures match the bit-level reference")


def test_other_chains_are_masked_and_never_compacted():
    sweep, cut, params = sweep_setup()
    model = LbistModel(params)
    for domain in range(3):
        run = one_domain(domain, sessions=1, seeds=[0xC0DE])
        session = bist(domain, patterns=3, dynamic_masking=1, mask_seed=0x1234,
                       xslices=[1] + [None] * 7)
        trace = model.run(run, [session], cut, compare=False).sessions[0].trace
        outside = sweep.chain_domains != domain
        assert trace.unload_masks[1:, :, outside].all()
        assert not trace.unload_masks[0].any()
        assert (trace.unload_slices[1:, :, outside] == X).all()

        # Masks of D as the first L_D slices of a whole-chip unload, MISR inputs from D alone
        L = params["DOMAIN_CHAIN_LEN"][domain]
        dynamic = model.dynamic_mask(session, 0x1234)[:L]
        expected_mask = outside[np.newaxis, :] | dynamic
        assert dynamic.any() and np.array_equal(trace.unload_masks[1], expected_mask)
        kept = np.where(trace.unload_masks[1:], 0, trace.unload_slices[1:])
        words = compactor.Compactor(7, 32).inputs(kept.reshape(-1, 7)).reshape(3, L)
        assert np.array_equal(trace.misr_inputs[1:], words)
        progress(f"domain {domain}: {int(outside.sum())} chains masked in every unload")


def test_load_zero_not_compacted():
    sweep, cut, params = sweep_setup()
    run = one_domain(0, sessions=1, seeds=[0x7777])
    trace = LbistModel(params).run(run, [bist(0, patterns=1)], cut, compare=False).sessions[0].trace
    assert (trace.unload_slices[0] == X).all() and not trace.misr_inputs[0].any()
    assert trace.load_slices.shape[1] == params["DOMAIN_CHAIN_LEN"][0]
    progress("load 0 unloads functional state and adds nothing to the MISR")


# Isolation


class RandomOtherDomains:
    """Gives the cells of every other domain random values instead of X."""

    def __init__(self, cut, cell_domain, seed):
        self.cut = cut
        self.cell_domain = np.asarray(cell_domain)
        self.rng = np.random.default_rng(seed)
        self.filled = 0

    def capture(self, states, slots, tp_ctrl, tp_obs, domain=None):
        states = np.array(states, dtype=np.uint8)
        other = self.cell_domain != domain
        states[:, other] = self.rng.integers(0, 2, size=(states.shape[0], int(other.sum())))
        self.filled += int(other.sum()) * states.shape[0]
        return self.cut.capture(states, slots, tp_ctrl, tp_obs, domain=domain)


class NoIsolation:
    """A CUT that ignores isolation, to show that the X check catches the leak."""

    def __init__(self, cut):
        self.cut = cut

    def capture(self, states, slots, tp_ctrl, tp_obs, domain=None):
        return self.cut.capture(states, slots, tp_ctrl, tp_obs)


def check_isolation(params, cut, cell_domain, domains, session_for, run_fields):
    model = LbistModel(params)
    for domain in domains:
        run = one_domain(domain, sessions=1, **run_fields)
        session = session_for(domain)
        signatures = model.signatures(run, [session], cut)
        first = model.signatures(run, [session], RandomOtherDomains(cut, cell_domain, 1))
        second = model.signatures(run, [session], RandomOtherDomains(cut, cell_domain, 2))
        assert signatures == first == second
        progress(f"domain {domain}: no X at the MISR, signature {signatures[0]} whatever "
                 f"the other domains hold")


@pytest.mark.parametrize("num_domains, num_chains", [(1, 3), (2, 6), (3, 7), (4, 9)])
def test_sweep_cut_isolation(num_domains, num_chains):
    sweep, cut, params = sweep_setup(num_domains=num_domains, num_chains=num_chains, x_cell=1)
    static = 1 << int(sweep.cell_chain[sweep.x_index])
    check_isolation(params, cut, sweep.cell_domain, range(num_domains),
                    lambda d: bist(d, patterns=6, reseed=3, checkpoint=2, tp_ctrl=1 << d,
                                   pulse_count=[3] * 8),
                    dict(seeds=[0xF00D, 0xD00F], static_mask=static))


def test_leak_reaches_the_misr():
    sweep, cut, params = sweep_setup()
    run = one_domain(1, sessions=1, seeds=[0xABCD])
    with pytest.raises(XInMisrError) as error:
        LbistModel(params).run(run, [bist(1)], NoIsolation(cut), compare=False)
    assert sweep.chain_domains[error.value.chain] == 1
    progress(f"without isolation: {error.value}")


def test_tiny_cut_isolation_and_domain_argument():
    lengths, domains = [6, 5, 6, 3], [0, 1, 2, 1]
    params = build(SMALL_BUILD, NUM_CHAINS=4, MAX_CHAIN_LEN=6, NUM_DOMAINS=3,
                   chain_lengths=lengths, chain_domains=domains, CHAIN_DOMAIN=domains,
                   DOMAIN_CHAIN_LEN=[6, 5, 6])
    cut = TinyCut(lengths, domains)
    cells = np.repeat(domains, lengths)
    check_isolation(params, cut, cells, range(3), lambda d: bist(d, patterns=5),
                    dict(seeds=[0x4321]))
    assert set(cut.domains_seen) == {0, 1, 2}
    LbistModel(params).run(Globals(sessions=1, seeds=[1]), [Session(domains=7, patterns=2)], cut,
                           compare=False)
    assert cut.domains_seen[-1] is None
    progress("a whole-chip capture passes no domain")


def test_sweep_netlist_matches_model_in_a_run_of_one_domain():
    options = dict(NUM_CHAINS=7, MAX_CHAIN_LEN=12, NUM_DOMAINS=3, NUM_TP_CTRL=3, NUM_TP_OBS=3,
                   UNEQUAL=1)
    sweep, cut, params = sweep_setup()
    netlist = cut_sim.sweep_cut_netlist(**options)
    sim = CutSimAdapter(cut_sim.CutSim(netlist, sweep.chain_lengths, sweep.chain_domains,
                                       batch=64))
    rng = np.random.default_rng(5)
    for domain in range(3):
        states = rng.integers(0, 2, size=(32, sweep.num_cells)).astype(np.uint8)
        states[:, sweep.cell_domain != domain] = X
        slots = [{domain}, {domain}]
        expected = cut.capture(states, slots, 1 << domain, 0, domain=domain)
        got = sim.capture(states, slots, 1 << domain, 0, domain=domain)
        inside = sweep.cell_domain == domain
        assert np.array_equal(got[:, inside], expected[:, inside])
        assert (got[:, inside] != X).all()
        progress(f"domain {domain}: the sweep netlist captures as the model")


def test_reference_cut_isolation():
    progress("building the reference CUT simulation (netlist cached in the build folder)")
    cut = RefCutAdapter(batch=8)
    params = build(REFERENCE, **cut.model_params())
    cell_domain = cut.sim.cell_domain
    static = cut.static_mask()
    check_isolation(params, cut, cell_domain, range(3),
                    lambda d: bist(d, patterns=2, pulse_count=[2] * 8,
                                   tp_ctrl=sum(1 << i for i, v in enumerate(
                                       params["TP_CTRL_DOMAIN"]) if v == d),
                                   tp_obs=sum(1 << i for i, v in enumerate(
                                       params["TP_OBS_DOMAIN"]) if v == d)),
                    dict(seeds=[0x9E3779B9], static_mask=static))


# Whole-chip results


def test_single_domain_build_matches_whole_chip():
    sweep, cut, params = sweep_setup(num_domains=1, num_chains=5)
    model = LbistModel(params)
    session = Session(domains=1, patterns=6, reseed=4, checkpoint=3, fill=2,
                      dynamic_masking=1, mask_seed=0x77, xslices=[2, 5] + [None] * 6)
    run = Globals(sessions=1, seeds=[0x1357, 0x2468])
    whole = model.run(run, [session], cut, compare=False)
    domain = model.run(one_domain(0, sessions=1, seeds=run.seeds), [session], cut, compare=False)
    assert whole.sessions[0].signatures == domain.sessions[0].signatures
    for name in ("load_slices", "loaded_states", "unload_slices", "misr_inputs", "unload_masks"):
        assert np.array_equal(getattr(whole.sessions[0].trace, name),
                              getattr(domain.sessions[0].trace, name)), name
    progress("a run of the only domain equals the whole-chip run")


def test_whole_chip_ignores_domain_tables():
    sweep, cut, params = sweep_setup()
    run = Globals(sessions=1, seeds=[0x1111], domain=2)
    session = Session(domains=0b111, patterns=5, checkpoint=2, pulse_count=[2, 1, 3] + [1] * 5)
    plain = build(params)
    for name in ("CHAIN_DOMAIN", "DOMAIN_CHAIN_LEN"):
        plain.pop(name)
    expected = LbistModel(plain).run(run, [session], cut, compare=False)
    got = LbistModel(params).run(run, [session], cut, compare=False)
    assert expected.sessions[0].signatures == got.sessions[0].signatures
    assert got.scope == 0 and got.domain == 0
    reference = slow_reference.session(params, [int(v) for v in sweep.chain_lengths], run,
                                       session, cut)
    assert got.sessions[0].signatures == reference[3]
    progress("whole-chip signatures match with and without domain tables and the reference")


def test_abort_in_a_run_of_one_domain():
    sweep, cut, params = sweep_setup()
    model = LbistModel(params)
    run = one_domain(2, sessions=2, seeds=[0x2222, 0x3333])
    sessions = [bist(2, patterns=6, checkpoint=2), bist(2, patterns=3, seed_base=1,
                                                         golden_base=3)]
    run.goldens = model.goldens_for(run, sessions, cut)
    full = model.run(run, sessions, cut)
    assert full.sticky == regs.STICKY_DONE and all(r.ran for r in full.records[:2])
    aborted = model.abort_result(run, sessions, cut, 0, 3, "timeout")
    assert aborted.sticky == regs.STICKY_DONE | regs.STICKY_TIMEOUT
    record = aborted.records[0]
    assert record.aborted and not record.ran and record.intervals == 1
    assert record.last_signature == full.sessions[0].signatures[0]
    assert aborted.records[1] == regs.ResultRecord()
    assert aborted.scope == 1 and aborted.domain == 2
    progress("abort after load 3: one interval compared, session 1 not run")


def test_stream_timeline_of_a_run_of_one_domain():
    params = build(SMALL_BUILD, NUM_DOMAINS=3, DOMAIN_CHAIN_LEN=[256, 40, 7])
    config = StreamConfig(source=1, node_enable=1, receive=1)
    session = bist(1, patterns=3)
    whole = stream.StreamRunTimeline(Globals(sessions=1), [session], params, config)
    domain = stream.StreamRunTimeline(one_domain(1, sessions=1), [session], params, config)
    t0 = whole.entry()
    assert whole.session_edges()[0].lead_in == t0 + 7
    edges = domain.session_edges()[0]
    assert edges.lead_in == t0 + 9
    period = 40 * 2 + 1 + 1 + 1
    assert edges.last_pulse == edges.first_pulse + 3 * period + 39 * 2
    progress(f"stream run of domain 1: lead-in at T0 + 9, last pulse {edges.last_pulse}")
