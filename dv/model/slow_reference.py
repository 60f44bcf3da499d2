# Bit-level session reference

import functools

import galois
import numpy as np

from . import ring

GF2 = galois.GF(2)
X = 2


class XReachedMisr(AssertionError):
    pass


def misr_poly(width):
    """p(x) as a galois polynomial, built from the table's coefficient mask."""
    mask = ring.poly_mask(width)
    coefficients = [1] + [(mask >> i) & 1 for i in range(width - 1, -1, -1)]
    return galois.Poly(coefficients, field=GF2)


def word_to_poly(word, width):
    return galois.Poly([(word >> i) & 1 for i in range(width - 1, -1, -1)], field=GF2)


def poly_to_word(poly):
    word = 0
    for degree in poly.nonzero_degrees:
        word |= 1 << int(degree)
    return word


@functools.lru_cache(maxsize=None)
def triples(width):
    """Rotation classes of compositions of width into three parts, smallest member each."""
    classes = set()
    for a in range(1, width):
        for b in range(1, width - a):
            e = width - a - b
            if a == b == e:
                continue
            classes.add(min((a, b, e), (b, e, a), (e, a, b)))
    return tuple(sorted((a, b) for a, b, _ in classes))


def misr_positions(chain, width):
    if chain < width:
        return [chain]
    a, b = triples(width)[(chain - width) // width]
    r = (chain - width) % width
    return [r, (r + a) % width, (r + a + b) % width]


def bits_of(value, width):
    return [(value >> i) & 1 for i in range(width)]


def step_bits(state, coefficients):
    """s'[0] = s[W-1], s'[i] = s[i-1] ^ (c_i & s[W-1])."""
    top = state[-1]
    return [top] + [state[i - 1] ^ (coefficients[i] & top) for i in range(1, len(state))]


def inject(state, word, num_channels):
    """XOR channel k into stage floor((2k+1) * W / (2n))."""
    width = len(state)
    result = list(state)
    for k in range(num_channels):
        result[(2 * k + 1) * width // (2 * num_channels)] ^= (word >> k) & 1
    return result


def session(params, chain_lengths, run, sess, cut, masks=None, domain=None):
    """Shift, capture and sign one BIST or top-up session cell by cell.

    Returns load slices [loads][L][chains], loaded states [loads][cells], unload
    slices [loads][L][chains] (load 0 left as None) and the interval signatures.
    When masks is a list, the masked chains of every unload slice are appended to it,
    [L][chains] of 0/1 per load, None for load 0.

    With domain set the session is part of a run of that domain. params must then
    give CHAIN_DOMAIN and DOMAIN_CHAIN_LEN as lists. Only the domain's chains shift,
    L_D times per load, and every other chain holds X and is masked.
    """
    W = params["PRPG_WIDTH"]
    M = params["MISR_WIDTH"]
    L = params["MAX_CHAIN_LEN"]
    C = params["NUM_CHAINS"]
    idle = [False] * C
    if domain is not None:
        L = params["DOMAIN_CHAIN_LEN"][domain]
        idle = [params["CHAIN_DOMAIN"][c] != domain for c in range(C)]
    N = sess.patterns
    coefficients = bits_of(ring.poly_mask(W), W)
    taps = [bits_of(tap, W) for tap in ring.ps_taps(W, C)]
    p = misr_poly(M)
    x = galois.Poly([1, 0], field=GF2)

    ends = [N] if sess.checkpoint == 0 else sorted({min((i + 1) * sess.checkpoint, N)
                                                    for i in range(N)})
    slots = []
    for k in range(max(sess.pulse_start[d] + sess.pulse_count[d] for d in sess.domain_list())):
        slots.append({d for d in sess.domain_list()
                      if sess.pulse_start[d] <= k < sess.pulse_start[d] + sess.pulse_count[d]})

    chains = [[X if idle[c] else 0] * length for c, length in enumerate(chain_lengths)]
    previous = [0] * C
    load_slices, loaded, unloads, signatures = [], [], [], []
    misr = galois.Poly.Zero(GF2)
    state = toggle = None
    topup = sess.mode == 1
    channels = params["NUM_CHANNELS"]
    div = 2 << run.div_sel
    init = sess.init or min(-(-W // channels), 4 * div)
    listed = [index for index in sess.xslices if index is not None]
    mask_seed = bits_of(sess.mask_seed, W)

    for j in range(N + 1):
        # Fill the ring from the channels, starting from zero
        if topup:
            given = sess.channel_words or []
            words = given[j] if j < len(given) and given[j] is not None else [0] * (init + L)
            state = [0] * W
            for word in words[:init]:
                state = inject(step_bits(state, coefficients), word, channels)

        # Seed the ring and the toggle LFSR
        elif j == 0 or (sess.reseed and j < N and j % sess.reseed == 0):
            seed = run.seeds[sess.seed_base + (j // sess.reseed if sess.reseed else 0)]
            state = bits_of(seed, W)
            toggle = list(reversed(state))
            toggle[0] = 1

        # Shift one slice per period, sampling scan-out and the mask before the pulse
        slices, unload, masked = [], [], []
        mask_state = list(mask_seed)
        for t in range(L):
            unload.append([chain[-1] for chain in chains])
            enable = t in listed or (topup and mask_state[W - 1] and mask_state[W - 2]
                                     and mask_state[W - 3])
            row = []
            for c in range(C):
                select = sum(a & b for a, b in zip(taps[c], mask_state)) & 1
                dynamic = sess.dynamic_masking and enable and select
                row.append(int(bool((run.static_mask >> c) & 1 or dynamic or idle[c])))
            masked.append(row)
            mask_state = step_bits(mask_state, coefficients)
            current = []
            for c in range(C):
                taken = topup or t == 0 or all(toggle[(c + i * (W // 4)) % W]
                                               for i in range(sess.fill))
                value = sum(a & b for a, b in zip(taps[c], state)) & 1
                current.append(value if taken else previous[c])
            previous = current
            slices.append(current)
            state = step_bits(state, coefficients)
            if topup:
                state = inject(state, words[init + t], channels)
            else:
                toggle = step_bits(toggle, coefficients)
            for c, chain in enumerate(chains):
                if idle[c]:
                    continue
                chain.insert(0, current[c])
                chain.pop()
        load_slices.append(slices)
        loaded.append([value for chain in chains for value in chain])
        if masks is not None:
            masks.append(masked if j else None)

        # Keep the state after the last step as the mask seed of this pattern's unload
        if topup:
            mask_seed = list(state)

        # Sign the unload of the previous pattern
        if j == 0:
            unloads.append(None)
        else:
            unloads.append(unload)
            for t in range(L):
                word = 0
                for c in range(C):
                    if masked[t][c]:
                        continue
                    if unload[t][c] == X:
                        raise XReachedMisr(f"load {j} slice {t} chain {c}")
                    if unload[t][c]:
                        for position in misr_positions(c, M):
                            word ^= 1 << position
                misr = (misr * x + word_to_poly(word, M)) % p
            if j in ends:
                signatures.append(poly_to_word(misr))
                misr = galois.Poly.Zero(GF2)

        # Capture the pattern just loaded
        if j < N:
            state_row = np.array([loaded[-1]], dtype=np.uint8)
            if domain is None:
                captured = cut.capture(state_row, slots, sess.tp_ctrl, sess.tp_obs)
            else:
                captured = cut.capture(state_row, slots, sess.tp_ctrl, sess.tp_obs, domain=domain)
            captured = np.asarray(captured)[0]
            position = 0
            for c, chain in enumerate(chains):
                for i in range(len(chain)):
                    chain[i] = X if idle[c] else int(captured[position])
                    position += 1
    return load_slices, loaded, unloads, signatures


def raw_unload(params, chain_lengths, captured, chan_in_bits):
    """Shift captured chain contents out through the bypass groups, one bit per period.

    captured is one pattern's cells in chain-major, head-first order. chan_in_bits[g]
    lists what chan_in[g] supplies. Each group is built as one shift register from the
    channel register to the tail of its lowest chain, with a zero register at every hop.
    Returns the bits that leave each group, [channels][U].
    """
    C = params["NUM_CHAINS"]
    channels = params["NUM_CHANNELS"]
    U = -(-C // channels) * (params["MAX_CHAIN_LEN"] + 1)
    starts = [sum(chain_lengths[:c]) for c in range(C)]
    streams = []
    for group in range(channels):
        chains = [c for c in range(C) if c % channels == group]
        if not chains:
            streams.append([0] * U)
            continue

        # Build the register from the chan_in end, highest chain first
        register = []
        for c in reversed(chains):
            register.append(0)
            register += [int(v) for v in captured[starts[c]:starts[c] + chain_lengths[c]]]

        # Shift: the tail leaves, chan_in enters the channel register
        out = []
        for t in range(U):
            out.append(register[-1])
            register = [chan_in_bits[group][t]] + register[:-1]
        streams.append(out)
    return streams


def rerun(params, chain_lengths, run, target, interval, cut, chan_in_words=None):
    """Loads, captures and raw streams of a re-run of one interval of a BIST session.

    Returns (first pattern, load slices, loaded states, raw streams [patterns][channels][U]).
    """
    N, K = target.patterns, target.checkpoint
    first = interval * K if K else 0
    end = min(first + K, N) if K else N
    slices, loaded, _, _ = session(params, chain_lengths, run, target, cut)
    slots = []
    for k in range(max(target.pulse_start[d] + target.pulse_count[d]
                       for d in target.domain_list())):
        slots.append({d for d in target.domain_list()
                      if target.pulse_start[d] <= k < target.pulse_start[d] + target.pulse_count[d]})
    channels = params["NUM_CHANNELS"]
    streams = []
    for k, j in enumerate(range(first, end)):
        state_row = np.array([loaded[j]], dtype=np.uint8)
        captured = np.asarray(cut.capture(state_row, slots, target.tp_ctrl, target.tp_obs))[0]
        words = chan_in_words[k] if chan_in_words else None
        U = -(-params["NUM_CHAINS"] // channels) * (params["MAX_CHAIN_LEN"] + 1)
        bits = [[(words[t] >> g) & 1 if words else 0 for t in range(U)] for g in range(channels)]
        streams.append(raw_unload(params, chain_lengths, captured, bits))
    return first, slices[first:end], loaded[first:end], streams
