"""Register file unit tests"""

import random

import cocotb
import pytest
from cocotb.triggers import Combine, FallingEdge

from dv.common.runner import REPO_ROOT, UNOPTIMIZED_BUILD_ARGS, run_cocotb
from dv.model import regs
from dv.units.regfile.regfile_bench import (
    BUILDS,
    GOLDEN_WAITS,
    BenchError,
    RegfileBench,
)

SEED = 20261222
RANDOM_ACCESSES = 800

# Listed fields of the window words that the memory BIST controller writes
MEM_WORD_FIELDS = {
    0: 0x7 | 0xFFFF << 16,
    1: 0xFFFF | 0x7F << 16 | 0x7 << 24 | 0x3 << 28 | 1 << 31,
    2: 0xFFFFFFFF, 3: 0xFFFFFFFF, 4: regs.REPAIR_COLS_WRITABLE, 5: 0xFFFFFFFF, 6: 0xFFFFFFFF,
    7: regs.REPAIR_COLS_WRITABLE,
}


def build_params():
    return BUILDS[cocotb.plusargs.get("build", "small")]


def map_addresses(params):
    """Every mapped word of the small build, with unmapped neighbours at each edge."""
    sessions = params["NUM_SESSIONS"]
    addresses = list(range(0, 0x4C, 4))
    for session in range(sessions + 1):
        base = regs.SESSION_BASE + regs.SESSION_STRIDE * session
        addresses += range(base, base + regs.SESSION_STRIDE, 4)
        base = regs.RESULT_BASE + regs.RESULT_STRIDE * session
        addresses += range(base, base + regs.RESULT_STRIDE, 4)
        base = regs.TP_CTRL_BASE + regs.TP_STRIDE * session
        addresses += [base, base + 4, base + 0x20, base + 0x24]
    addresses += range(regs.SEED_BASE, regs.SEED_BASE + 8 * (params["NUM_SEEDS"] + 1), 4)
    addresses += [regs.STATIC_MASK_BASE, regs.STATIC_MASK_BASE + 4]
    addresses += [regs.GOLDEN_BASE + 8 * params["GOLDEN_DEPTH"], 0x5FFC]
    for memory in range(params["NUM_MEMS"] + 1):
        base = regs.mem_window_address(memory)
        addresses += range(base, base + 0x20, 4)
    addresses += range(regs.STREAM_BASE, regs.STREAM_END + 4, 4)
    addresses += [0x0C00, 0x8000, 0xFFFC]
    return addresses


def golden_addresses(params, entries):
    return [regs.GOLDEN_BASE + 8 * entry + half for entry in entries for half in (0, 4)]


async def read_all(bench, addresses, port="apb"):
    for address in addresses:
        await bench.read(address, port)


async def concurrent(bench, first, second, bridge_delay=0):
    """Run an APB and a bridge access together and check both against the model.

    APB goes first when both meet, so the expectations are taken in that order.
    """
    expectations = []
    for port, (address, write, data, strobe) in (("apb", first), ("bridge", second)):
        if write:
            error, _ = bench.model.write(address, data, strobe if port == "apb" else 0xF)
            expectations.append((None, error))
        else:
            expectations.append(bench.model.read(address))

    async def bridge_later():
        for _ in range(bridge_delay):
            await FallingEdge(bench.dut.clk)
        return await bench.bridge(second[0], second[1], second[2])

    apb_task = cocotb.start_soon(bench.apb(first[0], first[1], first[2], first[3]))
    bridge_task = cocotb.start_soon(bridge_later())
    await Combine(apb_task, bridge_task)
    outcomes = [task.result()[:2] for task in (apb_task, bridge_task)]
    for port, (address, write, _, _), task, (want, want_error) in zip(
            ("apb", "bridge"), (first, second), (apb_task, bridge_task), expectations):
        data, error, _ = task.result()
        if error != int(want_error):
            raise BenchError(f"{port} {'write' if write else 'read'} of 0x{address:04x} together "
                             f"with the other port: error {error}, expected {int(want_error)} "
                             f"(APB and bridge answers {outcomes}, START strobes {bench.starts})")
        if not write and want is not None and data != want:
            raise BenchError(f"{port} read of 0x{address:04x} together with the other port: "
                             f"0x{data:08x}, expected 0x{want:08x}")


async def start_run(bench, port="apb"):
    """Write the START key and answer it as the sequencer does."""
    starts = len(bench.starts)
    command = await bench.write(regs.CTRL, regs.START_KEY, port=port)
    assert command == "start"
    await bench.go_busy(tap=port == "bridge")
    new = bench.starts[starts:]
    if len(new) != 1 or new[0][1] != ("tap" if port == "bridge" else "apb"):
        raise BenchError(f"START over {port} gave strobes {new}, expected one from {port}")


@cocotb.test()
async def register_map_after_reset(dut):
    """Reset values, access errors and write masks of every register"""
    bench = RegfileBench(dut)
    await bench.start()
    rng = random.Random(SEED)
    addresses = map_addresses(bench.params)

    # Read the map out of reset over both ports
    bench.log.info("reading %d words after reset", len(addresses))
    await read_all(bench, addresses)
    await read_all(bench, addresses[::3], "bridge")
    await bench.check_global_outputs(0)
    for session in range(bench.params["NUM_SESSIONS"]):
        await bench.check_session_outputs(session)

    # Write random data with random strobes, then read everything back
    bench.log.info("writing every word with random data and strobes")
    for address in addresses + golden_addresses(bench.params, (0, 1, 31)):
        if address == regs.STREAM_CTRL:
            continue
        data = rng.getrandbits(32)
        strobe = rng.choice((0xF, 0xF, rng.randrange(16)))
        await bench.write(address, data, strobe, rng.choice(("apb", "bridge")))
    await read_all(bench, addresses)
    await read_all(bench, golden_addresses(bench.params, (0, 1, 31)), "bridge")
    await bench.check_global_outputs(rng.randrange(bench.params["NUM_SEEDS"]))
    for session in range(bench.params["NUM_SESSIONS"]):
        await bench.check_session_outputs(session)

    # Refuse command words that are not a full key
    bench.log.info("checking the command keys while idle")
    for data, strobe in ((0x12345678, 0xF), (regs.START_KEY, 0x7), (regs.START_KEY ^ 1, 0xF),
                         (regs.ABORT_KEY, 0xE), (0, 0xF), (0xFFFFFFFF, 0xF)):
        await bench.write(regs.CTRL, data, strobe)
        if strobe == 0xF:
            await bench.write(regs.CTRL, data, port="bridge")
    await bench.write(regs.CTRL, regs.ABORT_KEY)
    await bench.write(regs.CTRL, regs.ABORT_KEY, port="bridge")
    await bench.cycles(2)
    assert not bench.starts, f"START strobe without a START key: {bench.starts}"
    assert not bench.aborts, f"ABORT strobe while idle: {bench.aborts}"
    await bench.read(regs.CTRL, expect=0)


@cocotb.test()
async def random_traffic(dut):
    """Random accesses from both masters, alone and together"""
    bench = RegfileBench(dut)
    await bench.start()
    rng = random.Random(SEED + 1)
    params = bench.params
    addresses = [address for address in map_addresses(params) if address != regs.CTRL]
    addresses += golden_addresses(params, range(params["GOLDEN_DEPTH"]))
    stream = {regs.STREAM_CTRL, regs.STREAM_NODE}

    for count in range(RANDOM_ACCESSES):
        if count % 200 == 0:
            bench.log.info("random access %d of %d", count, RANDOM_ACCESSES)
        address = rng.choice(addresses)
        write = rng.random() < 0.5
        data = rng.getrandbits(32)
        strobe = rng.choice((0xF, rng.randrange(16)))
        if rng.random() < 0.3:
            other = rng.choice(addresses)
            if other == address or (address in stream and other in stream):
                continue
            second = (other, rng.random() < 0.5, rng.getrandbits(32), 0xF)
            await concurrent(bench, (address, write, data, strobe), second, rng.randrange(3))
        elif write:
            await bench.write(address, data, strobe, rng.choice(("apb", "bridge")))
        else:
            await bench.read(address, rng.choice(("apb", "bridge")))
        if rng.random() < 0.2:
            await bench.cycles(rng.randrange(1, 4))

    # Read the whole map back at the end
    await read_all(bench, addresses)
    await bench.check_global_outputs(rng.randrange(params["NUM_SEEDS"]))
    for session in range(params["NUM_SESSIONS"]):
        await bench.check_session_outputs(session)


@cocotb.test()
async def same_cycle_masters(dut):
    """APB and bridge requests that meet on one register"""
    bench = RegfileBench(dut)
    await bench.start()

    # Let the bridge request rise with the APB access phase, so both meet
    bench.log.info("write against write and write against read on RUN_CFG")
    await concurrent(bench, (regs.RUN_CFG, True, 0x1003, 0xF), (regs.RUN_CFG, True, 0x5102, 0xF), 1)
    await bench.read(regs.RUN_CFG)
    await concurrent(bench, (regs.RUN_CFG, True, 0x2001, 0xF), (regs.RUN_CFG, False, 0, 0xF), 1)
    await concurrent(bench, (regs.TIMEOUT, False, 0, 0xF), (regs.TIMEOUT, True, 0xABCDEF, 0xF), 1)
    await bench.read(regs.TIMEOUT)

    # Let the two keys meet, so APB's START is taken and the bridge's START refused
    bench.log.info("START keys from both masters together")
    await concurrent(bench, (regs.CTRL, True, regs.START_KEY, 0xF),
                     (regs.CTRL, True, regs.START_KEY, 0xF), 1)
    await bench.go_busy()
    await bench.cycles(2)
    assert [kind for _, kind in bench.starts] == ["apb"], f"START strobes {bench.starts}"
    await bench.go_idle()

    # Let APB's START meet the bridge's ABORT, so the abort hits the run just started
    bench.log.info("START over APB with ABORT over the bridge")
    await concurrent(bench, (regs.CTRL, True, regs.START_KEY, 0xF),
                     (regs.CTRL, True, regs.ABORT_KEY, 0xF), 1)
    await bench.go_busy()
    await bench.cycles(2)
    assert len(bench.starts) == 2 and len(bench.aborts) == 1, \
        f"START strobes {bench.starts}, ABORT strobes {bench.aborts}"
    assert bench.aborts[0] > bench.starts[1][0], "the bridge ABORT came before the APB START"
    await bench.go_idle()


@cocotb.test()
async def lock_and_keys(dut):
    """The lock from START to the end of the run, and the ABORT key"""
    bench = RegfileBench(dut)
    await bench.start()
    rng = random.Random(SEED + 2)
    params = bench.params
    addresses = map_addresses(params) + golden_addresses(params, (0, 5))

    # Program some state to protect
    bench.log.info("programming the registers")
    for address in addresses:
        if address not in (regs.CTRL, regs.STREAM_CTRL):
            await bench.write(address, rng.getrandbits(32))
    await bench.write(regs.IRQ_EN, 0xFF)

    # Start a run and try every write under the lock
    bench.log.info("START over APB, then writes under the lock")
    await start_run(bench)
    bench.drive(seq_state=4, seq_test_mode=1, seq_domain_test=3, seq_session=2,
                seq_pattern=0x12345, seq_rst_req=0)
    for address in addresses:
        if address == regs.CTRL:
            continue
        await bench.write(address, rng.getrandbits(32), port=rng.choice(("apb", "bridge")))
    await bench.write(regs.STICKY, 0xFF)
    await bench.write(regs.CTRL, regs.START_KEY)
    await bench.write(regs.CTRL, regs.START_KEY, port="bridge")
    await read_all(bench, addresses)
    await bench.read(regs.STATUS, expect=bench.status_word())
    await bench.read(regs.PATTERN_LIVE, "bridge", expect=0x12345)
    assert len(bench.starts) == 1, f"START strobes under the lock: {bench.starts}"

    # Abort over the bridge and end the run
    bench.log.info("ABORT over the bridge")
    assert await bench.write(regs.CTRL, regs.ABORT_KEY, port="bridge") == "abort"
    await bench.cycles(2)
    assert len(bench.aborts) == 1, f"ABORT strobes {bench.aborts}"
    bench.drive(seq_abort_source=regs.ABORT_KEY_SOURCE, seq_state=7, seq_rst_req=1)
    await bench.read(regs.STATUS, expect=bench.status_word())
    await bench.raise_event("seq_evt_aborted")
    await bench.go_idle()
    await bench.cycles(2)
    await bench.read(regs.STICKY)
    bench.model.set(regs.ERROR_INFO, regs.error_info_word(0, 0, regs.ABORT_KEY_SOURCE))
    await bench.read(regs.ERROR_INFO)

    # Clear the sticky bits once idle, then write freely again
    bench.log.info("clearing sticky bits and writing while idle")
    await bench.write(regs.STICKY, regs.STICKY_ABORTED)
    await bench.read(regs.STICKY)
    for address in addresses[::2]:
        if address not in (regs.CTRL, regs.STREAM_CTRL):
            await bench.write(address, rng.getrandbits(32), port=rng.choice(("apb", "bridge")))
    await read_all(bench, addresses)

    # Start from the TAP and see the mark in STATUS
    bench.log.info("START over the bridge")
    await start_run(bench, "bridge")
    await bench.cycles(2)
    await bench.read(regs.STATUS, expect=bench.status_word())
    await bench.read(regs.ERROR_INFO)
    await bench.write(regs.CTRL, regs.ABORT_KEY)
    await bench.raise_event("seq_evt_done")
    await bench.go_idle()
    await bench.read(regs.STICKY)


@cocotb.test()
async def results_and_irq(dut):
    """Result records, sticky status and irq over two runs"""
    bench = RegfileBench(dut)
    await bench.start()
    rng = random.Random(SEED + 3)
    sessions = bench.params["NUM_SESSIONS"]
    records = [regs.ResultRecord() for _ in range(sessions)]

    def set_records():
        for session, record in enumerate(records):
            for offset, word in enumerate(record.words()):
                bench.model.set(regs.result_address(session, 4 * offset), word)

    async def read_records():
        for session in range(sessions):
            for offset in range(8):
                await bench.read(regs.result_address(session, 4 * offset),
                                 rng.choice(("apb", "bridge")))

    await bench.write(regs.IRQ_EN, regs.STICKY_DONE | regs.STICKY_FAIL)
    await bench.write(regs.RUN_CFG, sessions)

    # Run every session, with one failing interval in session 1
    bench.log.info("first run: %d sessions, one failing interval", sessions)
    await start_run(bench)
    await bench.pulse(seq_res_clear=1)
    for session in range(sessions):
        bench.drive(seq_session=session, seq_sess_sel=session, seq_state=4)
        record = records[session]
        for interval in range(3 + session):
            signature = rng.getrandbits(32)
            fail = session == 1 and interval == 2
            pattern = 16 * interval + 15
            bench.drive(seq_pattern=pattern)
            fields = dict(diag_res_update=1, diag_res_interval=interval,
                          diag_res_pattern=pattern, diag_res_signature=signature)
            if fail:
                await bench.pulse(diag_res_fail_first=1, diag_evt_fail=1, **fields)
                bench.model.set(regs.STICKY, bench.model.value(regs.STICKY) | regs.STICKY_FAIL)
                record.fail = True
                record.fail_interval = interval
                record.fail_pattern = pattern
                record.fail_signature = signature
            else:
                await bench.pulse(**fields)
            record.last_signature = signature
            record.intervals = interval + 1
            await bench.cycles(rng.randrange(6, 12))
        await bench.read(regs.PATTERN_LIVE, expect=pattern)
        await bench.pulse(seq_res_ran=1)
        record.ran = True
    await bench.raise_event("seq_evt_done")
    await bench.go_idle()
    await bench.cycles(3)
    set_records()
    await read_records()
    await bench.read(regs.STICKY)

    # Check irq with done and fail set and enabled
    assert bench.irq_history[-1] == 1, "irq low with done and fail set and enabled"

    # Clear done, irq stays for fail, then clear fail
    bench.log.info("clearing the sticky bits")
    await bench.write(regs.STICKY, regs.STICKY_DONE)
    await bench.cycles(2)
    assert bench.irq_history[-1] == 1, "irq fell while STICKY.fail is set and enabled"
    await bench.write(regs.STICKY, regs.STICKY_FAIL)
    await bench.cycles(2)
    assert bench.irq_history[-1] == 0, "irq stays high with every sticky bit clear"

    # Time irq against a sticky event while idle
    bench.log.info("timing irq against a handshake timeout event")
    await bench.write(regs.IRQ_EN, regs.STICKY_HANDSHAKE_TIMEOUT)
    event_cycle = bench.cycle + 1
    await bench.raise_event("seq_evt_hs_timeout")
    await bench.cycles(4)
    history = bench.irq_history[event_cycle - 1:event_cycle + 4]
    if history[:2] != [0, 0] or history[2:] != [1, 1, 1]:
        raise BenchError(f"irq after an event in cycle {event_cycle}: {history}, expected it to "
                         f"rise two edges after the event")
    await bench.write(regs.STICKY, regs.STICKY_HANDSHAKE_TIMEOUT)
    await bench.write(regs.IRQ_EN, 0)

    # Second run ends in a configuration error, and records clear only once START passes
    bench.log.info("second run: configuration error")
    await start_run(bench)
    bench.drive(seq_cfg_code=17, seq_cfg_session=3)
    await bench.raise_event("seq_evt_cfg_error")
    bench.drive(seq_cfg_code=0, seq_cfg_session=0)
    await bench.go_idle()
    await read_records()
    bench.model.set(regs.ERROR_INFO, regs.error_info_word(17, 3, 0))
    await bench.read(regs.ERROR_INFO)
    await bench.read(regs.STICKY)
    assert bench.irq_history[-1] == 0, "irq rose with every enable clear"

    # Third run clears the records and aborts in session 0
    bench.log.info("third run: cleared records, aborted session")
    await start_run(bench)
    await bench.read(regs.ERROR_INFO)
    await bench.pulse(seq_res_clear=1)
    records = [regs.ResultRecord() for _ in range(sessions)]
    set_records()
    await read_records()
    bench.drive(seq_session=0, seq_sess_sel=0, seq_abort_source=regs.ABORT_TIMEOUT)
    await bench.pulse(seq_res_aborted=1)
    records[0].aborted = True
    await bench.raise_event("seq_evt_timeout")
    await bench.go_idle()
    set_records()
    await read_records()
    bench.model.set(regs.ERROR_INFO, regs.error_info_word(0, 0, regs.ABORT_TIMEOUT))
    await bench.read(regs.ERROR_INFO)


@cocotb.test()
async def golden_arbitration(dut):
    """Golden table reads from both masters against the prefetch"""
    bench = RegfileBench(dut)
    await bench.start()
    rng = random.Random(SEED + 4)
    depth = bench.params["GOLDEN_DEPTH"]
    goldens = [rng.getrandbits(32) for _ in range(depth)]

    # Fill the table from both masters
    bench.log.info("writing %d goldens", depth)
    for entry, value in enumerate(goldens):
        await bench.write(regs.GOLDEN_BASE + 8 * entry, value, port=rng.choice(("apb", "bridge")))
    await read_all(bench, golden_addresses(bench.params, range(depth)), "bridge")

    # Prefetch every fifth cycle while both masters read
    prefetches = []

    async def prefetcher(count):
        for _ in range(count):
            index = rng.randrange(depth)
            bench.drive(diag_golden_req=1, diag_golden_index=index)
            await FallingEdge(dut.clk)
            bench.drive(diag_golden_req=0)
            for wait in range(4 + rng.randrange(3)):
                if int(dut.rf_golden_valid.value):
                    prefetches.append((index, int(dut.rf_golden_rdata.value), wait))
                await FallingEdge(dut.clk)

    bench.log.info("reading goldens against the prefetch")
    feeder = cocotb.start_soon(prefetcher(60))
    for _ in range(40):
        entry = rng.randrange(depth)
        other = rng.randrange(depth)
        await concurrent(bench, (regs.GOLDEN_BASE + 8 * entry, False, 0, 0xF),
                         (regs.GOLDEN_BASE + 8 * other, False, 0, 0xF), rng.randrange(3))
        _, _, waits = await bench.apb(regs.GOLDEN_BASE + 8 * entry + 4)
        low, high = GOLDEN_WAITS
        if not low <= waits <= high:
            raise BenchError(f"golden read took {waits} wait states under prefetch traffic")
    await feeder

    # Check every prefetch answer, one per request
    assert len(prefetches) == 60, f"{len(prefetches)} golden answers for 60 prefetches"
    wrong = [(index, data) for index, data, _ in prefetches
             if data != bench.model.value(regs.GOLDEN_BASE + 8 * index)]
    assert not wrong, f"prefetch answers that differ from the table: {wrong[:4]}"


@cocotb.test()
async def memory_and_stream_windows(dut):
    """Memory result windows from both sides, and the stream registers"""
    bench = RegfileBench(dut)
    await bench.start()
    rng = random.Random(SEED + 5)
    memories = bench.params["NUM_MEMS"]

    # Fill every window from the controller side
    bench.log.info("controller writes to %d windows", memories)
    for memory in range(memories):
        for word in range(8):
            value = rng.getrandbits(32) & MEM_WORD_FIELDS[word]
            bench.drive(mb_win_we=1, mb_win_wr_index=memory, mb_win_wr_word=word,
                        mb_win_wdata=value)
            await FallingEdge(dut.clk)
            bench.model.set(regs.mem_window_address(memory, 4 * word), value)
    bench.drive(mb_win_we=0)
    await bench.cycles(1)
    for memory in range(memories + 1):
        await read_all(bench, [regs.mem_window_address(memory, 4 * word) for word in range(8)])

    # Write the repair words with partial strobes
    bench.log.info("master writes to the repair source words")
    for memory in range(memories):
        for word in range(8):
            address = regs.mem_window_address(memory, 4 * word)
            await bench.write(address, rng.getrandbits(32), rng.randrange(1, 16),
                              rng.choice(("apb", "bridge")))
            await bench.read(address)

    async def check_read_port():
        for memory in range(memories):
            for word in range(8):
                bench.drive(mb_win_rd_index=memory, mb_win_rd_word=word)
                await FallingEdge(dut.clk)
                await FallingEdge(dut.clk)
                want = bench.model.value(regs.mem_window_address(memory, 4 * word))
                got = int(dut.rf_win_rdata.value)
                if got != want:
                    raise BenchError(f"rf_win_rdata of memory {memory} word {word}: 0x{got:08x}, "
                                     f"expected 0x{want:08x}")

    await check_read_port()

    # Clear words 0 and 1 when a START passes the check
    bench.log.info("clearing the status words at START")
    await start_run(bench)
    await bench.pulse(seq_res_clear=1)
    for memory in range(memories):
        for word in (0, 1):
            bench.model.set(regs.mem_window_address(memory, 4 * word), 0)
    await bench.go_idle()
    await check_read_port()
    for memory in range(memories):
        await read_all(bench, [regs.mem_window_address(memory, 4 * word) for word in range(8)],
                       "bridge")

    # Stream node fields, refused while the node is enabled
    bench.log.info("stream registers")
    await bench.write(regs.STREAM_NODE, rng.getrandbits(32))
    await bench.write(regs.STREAM_CTRL, regs.STREAM_SOURCE | regs.STREAM_NODE_ENABLE)
    await bench.check_global_outputs(0)
    await bench.write(regs.STREAM_NODE, rng.getrandbits(32))
    await bench.write(regs.STREAM_NODE, rng.getrandbits(32), port="bridge")
    await bench.read(regs.STREAM_NODE)
    await bench.write(regs.STREAM_CTRL, regs.STREAM_SOURCE)
    await bench.write(regs.STREAM_NODE, rng.getrandbits(32), 0x6)
    await bench.check_global_outputs(0)
    bench.drive(ssn_overrun=0, ssn_in_step=1, ssn_node_on=1, ssn_rx_count=0x123456,
                ssn_tx_count=0xABCDEF)
    await bench.cycles(4)
    await bench.read(regs.STREAM_STATUS, expect=regs.STREAM_IN_STEP | regs.STREAM_NODE_ON)
    await bench.read(regs.STREAM_RX_COUNT, expect=0x123456)
    await bench.read(regs.STREAM_TX_COUNT, "bridge", expect=0xABCDEF)


@cocotb.test()
async def reset_in_traffic(dut):
    """rst_n during accesses, and an access in the first cycle after it"""
    bench = RegfileBench(dut)
    await bench.start()
    rng = random.Random(SEED + 6)
    params = bench.params
    addresses = [address for address in map_addresses(params) if address != regs.CTRL]

    for round_index in range(6):
        bench.log.info("reset round %d", round_index)

        # Program state that the reset must clear, and goldens that it must keep
        for address in rng.sample(addresses, 40) + golden_addresses(params, (round_index,)):
            if address != regs.STREAM_CTRL:
                await bench.write(address, rng.getrandbits(32), port=rng.choice(("apb", "bridge")))
        await bench.write(regs.IRQ_EN, 0xFF)
        await bench.raise_event("seq_evt_done")
        await bench.cycles(3)
        assert bench.irq_history[-1] == 1, "irq low with done set and enabled"

        # Fall in the setup or the access phase of an APB write
        address = rng.choice((regs.RUN_CFG, regs.TIMEOUT, regs.SHIFT_CFG,
                              regs.SESSION_BASE + regs.PATTERNS))
        dut.PSEL.value = 1
        dut.PENABLE.value = 0
        dut.PWRITE.value = 1
        dut.PADDR.value = address
        dut.PWDATA.value = rng.getrandbits(32)
        dut.PSTRB.value = 0xF
        in_access = round_index % 2 == 1
        if in_access:
            await FallingEdge(dut.clk)
            dut.PENABLE.value = 1
        if round_index >= 4:
            dut.bridge_req_valid.value = 1
            dut.bridge_req_write.value = 1
            dut.bridge_req_addr.value = regs.TIMEOUT
            dut.bridge_req_wdata.value = 0x777
        dut.rst_n.value = 0
        bench.model.reset()
        low_cycles = rng.randrange(1, 5)
        for _ in range(low_cycles):
            await FallingEdge(dut.clk)
            dut.PENABLE.value = 1
            if int(dut.PREADY.value) or int(dut.PSLVERR.value) or int(dut.PRDATA.value):
                raise BenchError("APB outputs not low while rst_n is low")
            if int(dut.rf_irq.value) or int(dut.rf_start.value):
                raise BenchError("irq or START strobe while rst_n is low")
        dut.bridge_req_valid.value = 0

        # Release and see the held access end with an error at the third edge
        dut.rst_n.value = 1
        seen = []
        for _ in range(3):
            await FallingEdge(dut.clk)
            seen.append((int(dut.PREADY.value), int(dut.PSLVERR.value), int(dut.PRDATA.value)))
        if seen[:2] != [(0, 0, 0), (1, 1, 0)]:
            raise BenchError(f"held access after rst_n rose: (PREADY, PSLVERR, PRDATA) {seen[:2]}, "
                             f"expected an error answer in the second cycle")
        dut.PSEL.value = 0
        dut.PENABLE.value = 0

        # Read back to back, then check the map is at reset with the goldens kept
        await bench.read(address)
        await read_all(bench, addresses[::5] + golden_addresses(params, range(round_index + 1)),
                       rng.choice(("apb", "bridge")))
        assert bench.irq_history[-1] == 0, "irq high after reset"

    # Start an access in the first cycle after the synchronizer releases
    bench.log.info("access in the first cycle after reset")
    dut.rst_n.value = 0
    bench.model.reset()
    await bench.cycles(3)
    await bench.release_reset()
    await bench.write(regs.RUN_CFG, 0x2103)
    await bench.read(regs.RUN_CFG)
    dut.rst_n.value = 0
    bench.model.reset()
    await bench.cycles(2)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    dut.bridge_req_valid.value = 0
    await FallingEdge(dut.clk)
    await bench.read(regs.ID, "bridge")
    await bench.read(regs.RUN_CFG)


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_bdf_regfile(build, **kwargs):
    # Compile without C++ optimization, because the simulation takes seconds and the
    # optimized build most of a minute
    rtl = REPO_ROOT / "rtl"
    here = REPO_ROOT / "dv" / "units" / "regfile"
    run_cocotb(
        "tb_regfile",
        [
            rtl / "tech" / "bdf_reset_sync.v",
            rtl / "tech" / "bdf_ram_1p.v",
            rtl / "bdf_apb_slave.v",
            rtl / "bdf_regfile.v",
            rtl / "bdf_regfile_sessions.v",
            rtl / "bdf_regfile_tables.v",
            rtl / "bdf_regfile_results.v",
            rtl / "bdf_regfile_golden.v",
            rtl / "bdf_regfile_mem.v",
            rtl / "bdf_regfile_stream.v",
            rtl / "bdf_regfile_throttle.v",
            rtl / "sva" / "bdf_lock_checker.sv",
            rtl / "sva" / "bdf_answer_checker.sv",
            here / "bdf_regfile_bind.sv",
            here / "tb_regfile.v",
        ],
        __name__,
        includes=[rtl / "include"],
        parameters=BUILDS[build],
        plusargs=[f"+build={build}"],
        build_args=UNOPTIMIZED_BUILD_ARGS,
        **kwargs,
    )
