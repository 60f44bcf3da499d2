# Fault coverage of the reference CUT

import argparse
import multiprocessing
import os
import pickle
import time
from concurrent.futures import ProcessPoolExecutor, as_completed

import numpy as np

from dv.model import config_check, cut_sim, timeline
from dv.targets import reference as ref
from dv.targets import topup, topup_rtl

PATTERNS = 8192
RESEED = 1024
STUCK_AT_TARGET = 0.90
TRANSITION_TARGET = 0.75
TOPUP_TARGET = 0.97

# Configurations on the way to the headline one: static mask, dynamic mask, split sessions
STEPS = ("aligned3", "dynamic", "split")
FULL_SAMPLE = 8000
SAMPLE_SEED = 11

# Set in the parent before the workers fork, so they share it
_shared = {}


def log(message):
    ref.log("faults", message)


def _simulate_chunk(name, sites):
    """Run every session of a configuration on the faults of sites, dropping detected ones."""
    fault_sim = _shared["fault_sim"]
    fault_site = np.repeat(sites, 4)
    fault_kind = np.tile(np.arange(4), len(sites))
    detected = np.zeros(len(fault_site), dtype=bool)
    by_shift = 0
    for loads, slots, masks, tp_ctrl, tp_obs, domain in _shared["configurations"][name]:
        todo = np.flatnonzero(~detected)
        report = fault_sim.run(loads, slots, masks, tp_ctrl, tp_obs, seed=SAMPLE_SEED,
                               faults=(fault_site[todo], fault_kind[todo]), domain=domain)
        detected[todo[report["detected"]]] = True
        by_shift += report["stuck_at_by_shift"]
    return fault_site, fault_kind, detected, by_shift


def configuration_sessions(reference, name, points, patterns, dynamic):
    """(loads, slots, masks, tp_ctrl, tp_obs, None) of every session of a program or plan."""
    if name in ref.PLANS:
        entries = ref.PLANS[name]["sessions"]
    else:
        entries = [(name, patterns)]
    if dynamic is None:
        observed = reference.observed_cells()
        extra = {}
    else:
        mask_seed, xslices, observed = dynamic
        extra = dict(mask_seed=mask_seed, xslices=xslices)
    sessions = []
    seed_base = 0
    for program, count in entries:
        s = ref.session(count, RESEED, program, points, seed_base=seed_base, **extra)
        seed_base += -(-count // RESEED)
        loads = reference.pattern_loads(s)
        sessions.append((loads, timeline.capture_slots(s), np.broadcast_to(observed, loads.shape),
                         s.tp_ctrl, s.tp_obs, None))
    if seed_base > len(ref.SEED_TABLE):
        raise ValueError(f"{name} needs {seed_base} seeds, the table holds {len(ref.SEED_TABLE)}")
    return sessions, 1.0 - observed.mean()


def site_sample(all_sites, sample):
    """Fault sites to simulate, all of them when sample is None or covers them."""
    if sample is None or sample >= len(all_sites):
        return np.array(all_sites)
    rng = np.random.default_rng(SAMPLE_SEED)
    return np.sort(rng.choice(all_sites, size=sample, replace=False))


def estimate(per_site, population):
    """Mean over sampled sites and its 95% margin, with the finite population correction."""
    count = len(per_site)
    mean = float(per_site.mean())
    if count >= population:
        return mean, 0.0
    if count < 2:
        return mean, float("inf")
    variance = per_site.var(ddof=1) / count * (1.0 - count / population)
    return mean, 1.96 * float(np.sqrt(variance))


def coverage(fault_site, fault_kind, detected, population):
    """Stuck-at and transition estimates from per-fault results."""
    order = np.lexsort((fault_kind, fault_site))
    kinds = fault_kind[order].reshape(-1, 4)
    found = detected[order].reshape(-1, 4)
    if not np.all(kinds == np.arange(4)):
        raise RuntimeError("fault list does not hold four faults per site")
    stuck = found[:, :2].mean(axis=1)
    transition = found[:, 2:].mean(axis=1)
    return estimate(stuck, population), estimate(transition, population)


def domain_faults(fault_sim, domain):
    """Fault sites of one domain's logic and of its isolated inputs.

    Every site in the fan-in cone of the domain's cells is sorted by the sources of its
    own fan-in. A site that one of the domain's cells reaches is the domain's logic, and
    so is a site driven by ports other than iso alone. A site reached by other domains'
    cells and by iso but by none of the domain's cells is an isolated input: an
    isolation cell, or logic that only isolation cells drive. The rest, other domains'
    logic and the decode of iso, belongs to no figure of the domain.
    """
    ops = fault_sim.ops
    pins = ops[:, 2:6]
    used = pins != fault_sim.zero
    flop_domain = fault_sim.cut.cell_domain[fault_sim.cut.flop_cell]

    # Mark the sources of every line: own cells, other cells, iso ports
    own = np.zeros(fault_sim.num_locs, dtype=bool)
    other = np.zeros(fault_sim.num_locs, dtype=bool)
    iso = np.zeros(fault_sim.num_locs, dtype=bool)
    own[fault_sim.flop_q[flop_domain == domain]] = True
    other[fault_sim.flop_q[flop_domain != domain]] = True
    for row, name in enumerate(fault_sim.pi_names):
        if name.partition("[")[0] == "iso":
            iso[fault_sim.pi_locs[row]] = True
    for start, stop in fault_sim.level_bounds:
        inputs, use = pins[start:stop], used[start:stop]
        outputs = ops[start:stop, 1]
        for marks in (own, other, iso):
            marks[outputs] = (marks[inputs] & use).any(axis=1)

    # Trace the cone back from the domain's cells
    needed = np.zeros(fault_sim.num_locs, dtype=bool)
    needed[fault_sim.flop_d[flop_domain == domain]] = True
    for start, stop in reversed(fault_sim.level_bounds):
        index = np.arange(start, stop)
        grow = index[needed[ops[index, 1]]]
        needed[pins[grow][used[grow]]] = True
    reached = fault_sim.sites[needed[fault_sim.sites]]
    logic = own[reached] | (~other[reached] & ~iso[reached])
    isolated = ~own[reached] & other[reached] & iso[reached]
    return reached[logic], reached[isolated]


def site_coverage(result, sites, population=None):
    """Stuck-at and transition estimates over the faults of the given sites."""
    pick = np.isin(result[0], sites)
    population = len(sites) if population is None else population
    return coverage(result[0][pick], result[1][pick], result[2][pick], population)


def domain_configuration(reference, domain, patterns):
    """The one session of a run of domain: loads, masks and settings, checked by the model."""
    view = reference.model.domain_view(domain)
    mask_seed, xslices, observed = reference.dynamic_mask(domain=domain)
    s = reference.domain_session(domain, patterns, RESEED, mask_seed=mask_seed, xslices=xslices)
    run = reference.globals(domain=domain)
    run.static_mask = 0
    code, _ = config_check.check(run, [s], reference.params)
    if code:
        raise RuntimeError(f"the model refuses the run of domain {domain} with code {code}")
    slices, _ = view.load_slices(run, s)
    loads = view.loaded_states(slices)[:patterns]
    own = ~view.outside_cells
    if (loads[:, own] == cut_sim.X).any() or (loads[:, ~own] != cut_sim.X).any():
        raise RuntimeError(f"loads of the run of domain {domain} do not hold X exactly outside it")
    session = (loads, timeline.capture_slots(s), np.broadcast_to(observed, loads.shape),
               s.tp_ctrl, s.tp_obs, domain)
    return dict(session=session, length=view.length, cells=int(own.sum()),
                masked=1.0 - observed[own].mean(), tp_ctrl=s.tp_ctrl, tp_obs=s.tp_obs,
                mask_seed=mask_seed, xslices=xslices, slots=timeline.capture_slots(s))


def measure_domains(sample=None, workers=2, domains=None, patterns=PATTERNS):
    """Coverage of each domain's faults in a run of that domain."""
    started = time.time()
    reference = ref.Reference(batch=256, tag="faults")
    if domains is None:
        domains = [d for d in range(8) if (ref.LOADED_DOMAINS >> d) & 1]
    fault_sim = reference.cut.sim.fault_sim()
    population = len(fault_sim.sites)

    # Build every domain's loads and fault list before the workers fork
    prepared, settings, lists = {}, {}, {}
    for domain in domains:
        settings[domain] = domain_configuration(reference, domain, patterns)
        prepared[("domain", domain)] = [settings[domain]["session"]]
        logic, isolated = domain_faults(fault_sim, domain)
        lists[domain] = (logic, isolated, site_sample(logic, sample))
        log(f"domain {domain}: {settings[domain]['cells']} cells, L_D "
            f"{settings[domain]['length']}, {len(logic)} logic and {len(isolated)} isolated "
            f"sites, {settings[domain]['masked']:.2%} of its cells masked")
    _shared.update(fault_sim=fault_sim, configurations=prepared)

    results = []
    context = multiprocessing.get_context("fork")
    with ProcessPoolExecutor(max_workers=workers, mp_context=context) as pool:
        for domain in domains:
            begun = time.time()
            logic, isolated, simulated = lists[domain]
            sites = np.concatenate([simulated, isolated])
            log(f"domain {domain}: simulating {len(sites)} sites ({4 * len(sites)} faults)")

            # Split each domain's sites over the workers
            futures = [pool.submit(_simulate_chunk, ("domain", domain), sites[i::workers])
                       for i in range(workers) if len(sites[i::workers])]
            parts = []
            for done, future in enumerate(as_completed(futures), start=1):
                parts.append(future.result())
                log(f"domain {domain}: {done} of {len(futures)} chunks, "
                    f"{time.time() - begun:.0f} s")
            merged = tuple(np.concatenate([part[k] for part in parts]) for k in range(3))
            (stuck, stuck_margin), (transition, transition_margin) = site_coverage(
                merged, simulated, len(logic))
            (iso_stuck, _), (iso_transition, _) = site_coverage(merged, isolated)
            shift_only = int(sum(part[3] for part in parts))
            result = dict(settings[domain], domain=domain, stuck_at=stuck,
                          stuck_at_margin=stuck_margin, transition=transition,
                          transition_margin=transition_margin, logic_sites=len(logic),
                          simulated=len(simulated), isolated_sites=len(isolated),
                          isolated_stuck_at=iso_stuck, isolated_transition=iso_transition,
                          shift_only=shift_only, seconds=time.time() - begun, logic=logic,
                          faults=merged)
            del result["session"]
            log(f"domain {domain}: stuck-at {stuck:.2%} +- {stuck_margin:.2%}, transition "
                f"{transition:.2%} +- {transition_margin:.2%}, isolated inputs stuck-at "
                f"{iso_stuck:.2%}, {result['seconds']:.0f} s")
            results.append(result)
    return dict(results=results, patterns=patterns, reseed=RESEED, workers=workers,
                population=population, sample=sample, seconds=time.time() - started)


def whole_chip_figures(measurement, logic, population):
    """Coverage of a domain's logic faults in the saved whole-chip headline run, if any."""
    result = headline(measurement) if measurement else None
    if result is None or not result["sites"] == result["population"] == population:
        return None
    return site_coverage((result["fault_site"], result["fault_kind"], result["detected"]), logic)


def domains_report(m, whole_chip=None):
    seeds = " ".join(f"{seed:08x}" for seed in ref.SEED_TABLE)
    if m["sample"] is None:
        sampling = "every site of each domain's logic, no margin"
    else:
        sampling = (f"up to {m['sample']} sites of each domain's logic drawn at random (seed "
                    f"{SAMPLE_SEED}), 95% margins with the finite population correction")
    lines = [
        "Reference CUT fault coverage in a run of one domain",
        "",
        f"Patterns        {m['patterns']} BIST loads of the model's run of the domain, fill off, "
        f"L_D shift periods each",
        f"Seed table      {seeds}, reseed every {m['reseed']} patterns",
        f"Capture         the domain's pulses of {ref.HEADLINE_PROGRAM}, its own test points "
        "only, iso and domain_test of the domain high, other domains' cells at X",
        "Masking         other domains' chains, and the domain's X cells by a BIST mask seed",
        "Fault list      sites in the fan-in cone of the domain's cells that one of its cells "
        "or a port other than iso reaches",
        f"Sampling        {sampling}",
        "Isolated        sites that only other domains' cells through isolation cells reach, "
        "counted apart",
        "Shift only      stuck-at faults, isolated inputs included, that only the shift "
        "cycle detects",
        f"Workers         {m['workers']}, {m['population']} fault sites in the netlist",
        "",
        f"{'Domain':<7} {'Cells':>6} {'L_D':>4} {'tp_ctrl':>7} {'tp_obs':>7} {'Sites':>7} "
        f"{'Stuck-at':<17} {'Transition':<17} {'Masked':>7} {'Shift only':>10} {'Time':>7}",
    ]
    for r in m["results"]:
        lines.append(
            f"{r['domain']:<7} {r['cells']:>6} {r['length']:>4} {r['tp_ctrl']:>#7x} "
            f"{r['tp_obs']:>#7x} {r['logic_sites']:>7} "
            f"{r['stuck_at']:7.2%} +- {r['stuck_at_margin']:5.2%} "
            f"{r['transition']:7.2%} +- {r['transition_margin']:5.2%} "
            f"{r['masked']:6.2%} {r['shift_only']:>10} {r['seconds']:5.0f} s")
    lines += ["", f"{'Domain':<7} {'Isolated sites':>15} {'Stuck-at':>9} {'Transition':>11}"]
    for r in m["results"]:
        lines.append(f"{r['domain']:<7} {r['isolated_sites']:>15} "
                     f"{r['isolated_stuck_at']:9.2%} {r['isolated_transition']:11.2%}")
    lines += ["", "Same faults in the saved whole-chip headline run (bist_faults.pickle)"]
    for r in m["results"]:
        figures = whole_chip_figures(whole_chip, r["logic"], m["population"])
        if figures is None:
            lines.append(f"  domain {r['domain']}: not shown, no full whole-chip run saved")
        else:
            (stuck, _), (transition, _) = figures
            lines.append(f"  domain {r['domain']}: stuck-at {stuck:.2%}, transition "
                         f"{transition:.2%}")
    lines.append(f"Run time        {m['seconds']:.0f} s")
    return "\n".join(lines) + "\n"


def measure(sample=FULL_SAMPLE, workers=None, configurations=None, patterns=PATTERNS):
    """Fault-simulate each (program or plan, test points) configuration and return its figures.

    A plan runs its sessions one after another, each on the faults that the sessions
    before it left. Plans with dynamic masking mask the X cells by the mask LFSR instead
    of masking their chains statically.
    """
    workers = workers or min(8, os.cpu_count() or 1)
    if configurations is None:
        configurations = [(program, points) for program in ref.PULSE_PROGRAMS
                          for points in ref.TEST_POINTS]
    started = time.time()
    reference = ref.Reference(batch=256, tag="faults")
    log(f"{patterns} patterns per configuration from {len(ref.SEED_TABLE)} seeds, reseed every "
        f"{RESEED}")

    # Build every configuration's loads before the workers fork
    dynamic = None
    prepared = {}
    masked = {}
    for name, points in configurations:
        plan = ref.PLANS.get(name, {})
        use = None
        if plan.get("masking") == "dynamic":
            dynamic = dynamic or reference.dynamic_mask()
            use = dynamic
        prepared[(name, points)], masked[(name, points)] = configuration_sessions(
            reference, name, points, patterns, use)
        log(f"{name}, test points {points}: {len(prepared[(name, points)])} sessions, "
            f"{masked[(name, points)]:.2%} of cells masked")

    fault_sim = reference.cut.sim.fault_sim()
    population = len(fault_sim.sites)
    sites = site_sample(fault_sim.sites, sample)
    _shared.update(fault_sim=fault_sim, configurations=prepared)
    log(f"{len(sites)} of {population} fault sites ({4 * len(sites)} faults), {workers} workers")

    results = []
    context = multiprocessing.get_context("fork")
    with ProcessPoolExecutor(max_workers=workers, mp_context=context) as pool:
        for program, points in configurations:
            begun = time.time()

            # One chunk per worker, because every chunk pays for its own good machine
            chunks = [sites[i::workers] for i in range(workers)]
            futures = [pool.submit(_simulate_chunk, (program, points), chunk)
                       for chunk in chunks if len(chunk)]
            parts = []
            for done, future in enumerate(as_completed(futures), start=1):
                parts.append(future.result())
                log(f"{program}, test points {points}: {done} of {len(futures)} "
                    f"chunks, {time.time() - begun:.0f} s")
            fault_site = np.concatenate([part[0] for part in parts])
            fault_kind = np.concatenate([part[1] for part in parts])
            detected = np.concatenate([part[2] for part in parts])
            (stuck, stuck_margin), (transition, transition_margin) = coverage(
                fault_site, fault_kind, detected, population)
            result = dict(
                program=program, test_points=points, slots=ref.slots_text(program),
                stuck_at=stuck, stuck_at_margin=stuck_margin,
                transition=transition, transition_margin=transition_margin,
                stuck_at_by_shift=int(sum(part[3] for part in parts)),
                fault_site=fault_site, fault_kind=fault_kind, detected=detected,
                sites=len(sites), population=population,
                masked_fraction=masked[(program, points)], seconds=time.time() - begun)
            log(f"{program}, test points {points}: stuck-at {stuck:.2%} +- "
                f"{stuck_margin:.2%}, transition {transition:.2%} +- {transition_margin:.2%}, "
                f"{result['seconds']:.0f} s")
            results.append(result)
    return dict(results=results, patterns=patterns, reseed=RESEED, workers=workers,
                masked_chains=reference.masked_chains, masked_fraction=reference.masked_fraction(),
                sites=len(sites), population=population, seconds=time.time() - started)


def headline(measurement):
    for result in measurement["results"]:
        if (result["program"], result["test_points"]) == (ref.HEADLINE_CONFIGURATION,
                                                          ref.HEADLINE_TEST_POINTS):
            return result
    return None


def target_text(value, margin, target):
    if value >= target:
        return "met" if value - margin >= target else "met by the estimate, inside the margin"
    return "MISSED" if value + margin < target else "MISSED by the estimate, inside the margin"


def report(measurement):
    m = measurement
    seeds = " ".join(f"{seed:08x}" for seed in ref.SEED_TABLE)
    if m["sites"] >= m["population"]:
        sampling = f"all {m['population']} fault sites ({4 * m['population']} faults), no margin"
    else:
        sampling = (f"{m['sites']} of {m['population']} fault sites drawn at random (seed "
                    f"{SAMPLE_SEED}), {4 * m['sites']} faults, margins are 95% intervals over "
                    f"sites with the finite population correction")
    lines = [
        "Reference CUT fault coverage",
        "",
        f"Patterns        {m['patterns']} BIST loads of the model, fill off",
        f"Seed table      {seeds}, reseed every {m['reseed']} patterns",
        f"Static mask     chains {', '.join(str(c) for c in m['masked_chains'])}, "
        f"{m['masked_fraction']:.2%} of cells unobserved, in configurations without dynamic "
        "masking",
        "Dynamic mask    X slices and a BIST mask seed that selects every X cell, no static mask",
        f"Fault list      {sampling}",
        "Transition      launch-on-capture, each pulse after the first captures what the "
        "pulse before launched",
        "Shift only      stuck-at faults that only the shift cycle detects",
        f"Workers         {m['workers']}",
        "",
        f"{'Configuration':<14} {'Test points':<12} {'Stuck-at':<18} "
        f"{'Transition':<18} {'Masked':<8} {'Shift only':>10} {'Time':>6}",
    ]
    for r in m["results"]:
        lines.append(
            f"{r['program']:<14} {r['test_points']:<12} "
            f"{r['stuck_at']:7.2%} +- {r['stuck_at_margin']:5.2%}  "
            f"{r['transition']:7.2%} +- {r['transition_margin']:5.2%}  "
            f"{r['masked_fraction']:6.2%}  {r['stuck_at_by_shift']:>10} {r['seconds']:5.0f} s")
    lines += ["", "Capture slots of each configuration, sessions separated by /"]
    for r in m["results"]:
        lines.append(f"  {r['program']:<14} {r['slots']}")
    main_result = headline(m)
    lines.append("")
    if main_result is None:
        lines.append("Targets         not judged, the headline configuration was not run")
    else:
        lines += [
            f"Headline        {ref.HEADLINE_CONFIGURATION}, test points "
            f"{ref.HEADLINE_TEST_POINTS}",
            f"Stuck-at        {main_result['stuck_at']:.2%} against {STUCK_AT_TARGET:.0%}: "
            + target_text(main_result["stuck_at"], main_result["stuck_at_margin"], STUCK_AT_TARGET),
            f"Transition      {main_result['transition']:.2%} against {TRANSITION_TARGET:.0%}: "
            + target_text(main_result["transition"], main_result["transition_margin"],
                          TRANSITION_TARGET),
        ]
    lines.append(f"Run time        {m['seconds']:.0f} s")
    return "\n".join(lines) + "\n"


def measure_topup(measurement):
    """Top-up patterns for the stuck-at faults that the headline BIST run leaves."""
    result = headline(measurement)
    stuck = result["fault_kind"] < 2
    remaining = stuck & ~result["detected"]
    reference = ref.Reference(batch=256, tag="topup")
    generated = topup.generate(reference, result["fault_site"][remaining],
                               result["fault_kind"][remaining])
    total = int(stuck.sum())
    after_bist = int((stuck & result["detected"]).sum())
    after_topup = after_bist + int(generated.detected.sum())
    untestable = generated.status["untestable"] + generated.status["unobservable"]
    return dict(generated=generated, total=total, remaining=int(remaining.sum()),
                after_bist=after_bist, after_topup=after_topup, untestable=untestable,
                coverage=after_topup / total, bist_coverage=after_bist / total,
                testable_coverage=after_topup / (total - untestable))


def topup_report(t):
    g = t["generated"]
    status = g.status
    care = np.array(g.care_bits) if g.care_bits else np.zeros(1)
    masked = float(np.mean(g.masked_fraction)) if g.masked_fraction else 0.0
    verdict = "met" if t["coverage"] >= TOPUP_TARGET else "MISSED"
    return "\n".join([
        "",
        "Top-up stuck-at patterns",
        "",
        f"Targets         {t['remaining']} stuck-at faults that the headline BIST run leaves",
        "Session         top-up, one pulse per domain in slot 0, test points on, no static "
        "mask, dynamic masking with the X cells masked by each pattern's mask seed",
        f"Patterns        {len(g.words)}, from {g.cubes} cubes, care bits per pattern "
        f"median {int(np.median(care))}, largest {int(care.max())}, "
        f"{masked:.2%} of cells masked on average",
        f"Not encoded     {g.not_encoded} cubes",
        f"Untestable      {status['untestable']} faults proved untestable by the generator in "
        f"one capture frame, {status['unobservable']} with no observable cell in their cone",
        f"Aborted         {status['aborted']} faults over the generator's effort limit",
        f"Not confirmed   {status['missed']} cubes that the fault simulation did not confirm, "
        f"{g.unconfirmed} cubes that rely on an unknown port",
        f"Care bits       {g.care_mismatches} care bits wrong after the model's decompressor, "
        f"{g.masked_observers} observing cells masked",
        f"Run time        {g.seconds:.0f} s",
        "",
        f"Stuck-at after BIST          {t['bist_coverage']:.2%} of all {t['total']} stuck-at "
        "faults",
        f"Stuck-at after BIST, top-up  {t['coverage']:.2%} of all {t['total']} stuck-at faults "
        f"against {TOPUP_TARGET:.0%}: {verdict}",
        f"Same over testable faults    {t['testable_coverage']:.2%} of {t['total'] - t['untestable']}"
        " faults, the generator's untestable and unobservable faults left out",
    ]) + "\n"


def output_path():
    return cut_sim.build_dir() / "targets" / "faults.txt"


def main(argv=None):
    parser = argparse.ArgumentParser(description="Stuck-at and transition coverage of the "
                                                 "reference CUT after the BIST patterns, and "
                                                 "stuck-at coverage with top-up patterns")
    parser.add_argument("--sample", type=int, default=0,
                        help="fault sites to simulate, 0 for all")
    parser.add_argument("--workers", type=int, default=2)
    parser.add_argument("--programs", action="store_true",
                        help="also run the other capture programs and test point settings")
    parser.add_argument("--steps", action="store_true",
                        help="also run the configurations that lead to the headline one")
    parser.add_argument("--also", nargs="*", default=[],
                        help="further programs or plans to run before the headline one")
    parser.add_argument("--no-topup", action="store_true")
    parser.add_argument("--no-rtl", action="store_true",
                        help="skip the RTL run of a sample of the top-up patterns")
    parser.add_argument("--reuse", action="store_true",
                        help="read the BIST results of the last run instead of simulating")
    parser.add_argument("--domains", type=int, nargs="*",
                        help="measure each given domain, every domain with cells if none is "
                             "given, in a run of that domain instead of the whole-chip run")
    args = parser.parse_args(argv)
    saved = cut_sim.build_dir() / "targets" / "bist_faults.pickle"

    # Run of one domain: no targets, so only a failure to run fails the target
    if args.domains is not None:
        measurement = measure_domains(args.sample or None, args.workers, args.domains or None)
        whole_chip = None
        if saved.exists():
            with open(saved, "rb") as handle:
                whole_chip = pickle.load(handle)
        text = domains_report(measurement, whole_chip)
        print(text, end="", flush=True)
        path = output_path().with_name("faults_domains.txt")
        path.parent.mkdir(parents=True, exist_ok=True)
        path.write_text(text)
        log(f"written to {path}")
        return 0

    configurations = [(ref.HEADLINE_CONFIGURATION, ref.HEADLINE_TEST_POINTS)]
    if args.steps:
        configurations = [(name, ref.HEADLINE_TEST_POINTS) for name in STEPS
                          if name != ref.HEADLINE_CONFIGURATION] + configurations
    for name in args.also:
        if (name, ref.HEADLINE_TEST_POINTS) not in configurations:
            configurations.insert(0, (name, ref.HEADLINE_TEST_POINTS))
    if args.programs:
        configurations = None
    measurement = None
    if args.reuse and saved.exists():
        with open(saved, "rb") as handle:
            measurement = pickle.load(handle)
        log(f"BIST fault results read from {saved}")
    if measurement is None:
        measurement = measure(args.sample or None, args.workers, configurations)
        saved.parent.mkdir(parents=True, exist_ok=True)
        with open(saved, "wb") as handle:
            pickle.dump(measurement, handle)
    text = report(measurement)
    print(text, end="", flush=True)

    # Top-up needs every fault, because its patterns target single faults
    topup_result = None
    if args.no_topup:
        text += "\nTop-up          not run (--no-topup)\n"
    elif measurement["sites"] < measurement["population"]:
        text += "\nTop-up          not run, it needs the full fault list (--sample 0)\n"
    else:
        topup_result = measure_topup(measurement)
        text += topup_report(topup_result)

        # Run a sample of the patterns through the RTL
        generated = topup_result["generated"]
        topup_rtl.write_patterns(generated, generated.space)
        if args.no_rtl:
            text += "RTL sample      not run (--no-rtl)\n"
            topup_result["rtl"] = False
        else:
            try:
                count, seconds = topup_rtl.run()
                text += (f"RTL sample      {count} patterns from chan_in in one top-up session "
                         f"on the {topup_rtl.BUILD_NAME} build, every interval signature, "
                         f"care bit and unload bit equal to the model, {seconds:.0f} s\n")
                topup_result["rtl"] = True
            except (AssertionError, SystemExit, RuntimeError) as error:
                text += f"RTL sample      FAILED: {error}\n"
                topup_result["rtl"] = False
    path = output_path()
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(text)
    print(text[len(report(measurement)):], end="", flush=True)
    log(f"written to {path}")

    # Fail the make target on a miss, after the report is out
    main_result = headline(measurement)
    missed = main_result["stuck_at"] < STUCK_AT_TARGET or \
        main_result["transition"] < TRANSITION_TARGET
    if topup_result is None or topup_result["coverage"] < TOPUP_TARGET:
        missed = True
    elif not topup_result["rtl"]:
        missed = True
    if missed:
        log("a coverage target is missed or was not measured")
        return 1
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
