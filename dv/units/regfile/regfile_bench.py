"""Register file bench"""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from dv.model import regs

CLOCK_PERIOD_PS = 16000

BUILDS = {
    "small": {
        "NUM_CHAINS": 32, "MAX_CHAIN_LEN": 256, "NUM_CHANNELS": 2, "NUM_DOMAINS": 2,
        "PRPG_WIDTH": 32, "MISR_WIDTH": 32, "NUM_SESSIONS": 4, "NUM_SEEDS": 8,
        "GOLDEN_DEPTH": 32, "NUM_TP_CTRL": 16, "NUM_TP_OBS": 16, "NUM_MEMS": 4,
        "MBIST_ADDR_WIDTH": 12, "MBIST_PIPE": 1, "MEM_INDEX_BITS": 4, "SSN_WIDTH": 8,
    },
}

# Sequencer and status inputs at rest
IDLE_INPUTS = {
    "seq_busy": 0, "seq_test_mode": 0, "seq_scope": 0, "seq_scope_domain": 0,
    "seq_domain_test": 0, "seq_tap_started": 0, "seq_rst_req": 0, "seq_state": 0,
    "seq_session": 0, "seq_pattern": 0, "seq_sess_sel": 0, "seq_seed_index": 0,
    "seq_evt_done": 0, "seq_evt_aborted": 0, "seq_evt_timeout": 0, "seq_evt_cfg_error": 0,
    "seq_cfg_code": 0, "seq_cfg_session": 0, "seq_evt_hs_timeout": 0, "seq_abort_source": 0,
    "seq_res_clear": 0, "seq_res_ran": 0, "seq_res_aborted": 0, "seq_res_mem_fail": 0,
    "seq_res_mem_repaired": 0, "diag_golden_req": 0, "diag_golden_index": 0,
    "diag_res_update": 0, "diag_res_fail_first": 0, "diag_res_interval": 0,
    "diag_res_pattern": 0, "diag_res_signature": 0, "diag_evt_fail": 0,
    "mb_win_rd_index": 0, "mb_win_rd_word": 0, "mb_win_we": 0, "mb_win_wr_index": 0,
    "mb_win_wr_word": 0, "mb_win_wdata": 0, "ssn_overrun": 0, "ssn_in_step": 0,
    "ssn_node_on": 0, "ssn_rx_count": 0, "ssn_tx_count": 0,
    "bridge_req_valid": 0, "bridge_req_write": 0, "bridge_req_addr": 0, "bridge_req_wdata": 0,
    "PSEL": 0, "PENABLE": 0, "PWRITE": 0, "PADDR": 0, "PWDATA": 0, "PSTRB": 0, "PPROT": 0,
}

# Wait states of an access, from the access behaviour table
REGISTER_WAITS = (1, 1)
GOLDEN_WAITS = (2, 4)

# Cycles a master waits for an answer before the access counts as hung
ANSWER_LIMIT = 16

STICKY_EVENTS = {
    "seq_evt_done": regs.STICKY_DONE, "diag_evt_fail": regs.STICKY_FAIL,
    "seq_evt_aborted": regs.STICKY_ABORTED, "seq_evt_timeout": regs.STICKY_TIMEOUT,
    "seq_evt_cfg_error": regs.STICKY_CONFIG_ERROR,
    "seq_evt_hs_timeout": regs.STICKY_HANDSHAKE_TIMEOUT,
}


def strobe_mask(strobe):
    return sum(0xFF << (8 * byte) for byte in range(4) if strobe >> byte & 1)


class BenchError(AssertionError):
    pass


class RegisterModel:
    """Expected contents of every register, from the register map"""

    def __init__(self, params):
        self.params = params
        self.values = {}
        self.reset()

    def reset(self):
        goldens = {address: value for address, value in self.values.items()
                   if regs.in_golden_window(address)}
        self.values = dict(goldens)
        self.locked = False

    def describe(self, address):
        return regs.lookup(address, self.params)

    def value(self, address):
        address &= 0xFFFC
        register = self.describe(address)
        if register is None or not register.readable:
            return 0
        if address in self.values:
            return self.values[address]
        if register.reset is None and register.writable == 0:
            return 0
        return register.reset

    def set(self, address, value):
        self.values[address & 0xFFFC] = value

    def write(self, address, data, strobe=0xF):
        """Expected error flag of a write, and its effect on the model.

        Returns (error, command) where command is "start", "abort" or None.
        """
        address &= 0xFFFC
        register = self.describe(address)
        if register is None:
            return True, None

        # Check the command keys
        if address == regs.CTRL:
            if strobe != 0xF or data not in (regs.START_KEY, regs.ABORT_KEY):
                return True, None
            if data == regs.START_KEY:
                if self.locked:
                    return True, None
                self.locked = True
                return False, "start"
            return False, ("abort" if self.locked else None)

        # Refuse writes under the lock, to read-only words and to an enabled node
        if self.locked or register.access == regs.RO:
            return True, None
        if address == regs.STREAM_NODE and self.value(regs.STREAM_CTRL) & regs.STREAM_NODE_ENABLE:
            return True, None

        # Apply the strobed bytes
        mask = strobe_mask(strobe) & register.writable
        old = self.values.get(address, register.reset)
        if register.access == regs.RW1C:
            self.values[address] = old & ~(data & mask)
        elif old is None:
            self.values[address] = data & mask if mask == register.writable else None
        else:
            self.values[address] = (old & ~mask) | (data & mask)
        return False, None

    def read(self, address):
        """(data, error) expected of a read, data None where it is not known."""
        address &= 0xFFFC
        register = self.describe(address)
        if register is None:
            return 0, True
        return self.value(address), False


class RegfileBench:
    """Drives both request ports and plays the sequencer, diagnosis and node"""

    def __init__(self, dut, build="small"):
        self.dut = dut
        self.log = dut._log
        self.params = BUILDS[build]
        self.model = RegisterModel(self.params)
        self.cycle = 0
        self.starts = []
        self.aborts = []
        self.irq_history = []
        self.inputs = dict(IDLE_INPUTS)

    # Start the clock and leave reset
    async def start(self):
        dut = self.dut
        self.drive(**IDLE_INPUTS)

        # Hold rst_n high for a period so that it has a falling edge to act on
        dut.rst_n.value = 1
        Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start()
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        cocotb.start_soon(self._monitor())
        await self.cycles(2)
        dut.u_regfile.u_clock_hold.tb_clocks_on.value = 1
        await self.cycles(2)
        await self.release_reset()

    async def release_reset(self):
        """Raise rst_n and wait out the synchronizer, so the next cycle may start an access."""
        self.dut.rst_n.value = 1
        await self.cycles(2)

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    # Record the command strobes and irq at every falling edge
    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if int(dut.rf_start.value) or int(dut.rf_start_tap.value):
                self.starts.append((self.cycle, "tap" if int(dut.rf_start_tap.value) else "apb"))
            if int(dut.rf_abort.value) or int(dut.rf_abort_tap.value):
                self.aborts.append(self.cycle)
            self.irq_history.append(int(dut.rf_irq.value))

    # APB transfer, driven and sampled at falling edges
    async def apb(self, address, write=False, data=0, strobe=0xF):
        """Run one APB transfer and return (rdata, error, wait states)."""
        dut = self.dut
        dut.PSEL.value = 1
        dut.PENABLE.value = 0
        dut.PWRITE.value = int(write)
        dut.PADDR.value = address
        dut.PWDATA.value = data if write else 0
        dut.PSTRB.value = strobe if write else 0
        await FallingEdge(dut.clk)
        dut.PENABLE.value = 1
        waits = 0
        while not int(dut.PREADY.value):
            await FallingEdge(dut.clk)
            waits += 1
            if waits > ANSWER_LIMIT:
                raise BenchError(f"APB access to 0x{address:04x} not answered in {ANSWER_LIMIT} cycles")
        rdata = int(dut.PRDATA.value)
        error = int(dut.PSLVERR.value)

        # Hold the access phase through the edge that completes it
        await FallingEdge(dut.clk)
        dut.PSEL.value = 0
        dut.PENABLE.value = 0
        return rdata, error, waits

    # Bridge request, a level held until the one-cycle answer
    async def bridge(self, address, write=False, data=0):
        dut = self.dut
        dut.bridge_req_valid.value = 1
        dut.bridge_req_write.value = int(write)
        dut.bridge_req_addr.value = address
        dut.bridge_req_wdata.value = data if write else 0
        waits = 0
        while True:
            await FallingEdge(dut.clk)
            if int(dut.bridge_rsp_valid.value):
                break
            waits += 1
            if waits > ANSWER_LIMIT:
                raise BenchError(f"bridge access to 0x{address:04x} not answered in {ANSWER_LIMIT} cycles")
        rdata = int(dut.bridge_rsp_rdata.value)
        error = int(dut.bridge_rsp_error.value)
        dut.bridge_req_valid.value = 0
        return rdata, error, waits

    # Checked accesses against the model
    def _check_waits(self, address, waits, write, error):
        if regs.in_golden_window(address) and not error and self.model.describe(address):
            low, high = GOLDEN_WAITS
        else:
            low, high = REGISTER_WAITS
        if not low <= waits <= high:
            raise BenchError(f"{'write' if write else 'read'} of 0x{address:04x} took {waits} "
                             f"wait states, expected {low} to {high}")

    async def write(self, address, data, strobe=0xF, port="apb"):
        want_error, command = self.model.write(address, data, strobe if port == "apb" else 0xF)
        if port == "apb":
            _, error, waits = await self.apb(address, True, data, strobe)
            self._check_waits(address, waits, True, want_error)
        else:
            _, error, waits = await self.bridge(address, True, data)
        if error != int(want_error):
            raise BenchError(f"{port} write of 0x{data:08x} (strobe {strobe:x}) to 0x{address:04x}: "
                             f"error {error}, expected {int(want_error)}")
        return command

    async def read(self, address, port="apb", expect=None):
        want, want_error = self.model.read(address)
        if expect is not None:
            want = expect
        if port == "apb":
            data, error, waits = await self.apb(address)
            self._check_waits(address, waits, False, want_error)
        else:
            data, error, waits = await self.bridge(address)
        if error != int(want_error):
            raise BenchError(f"{port} read of 0x{address:04x}: error {error}, expected {int(want_error)}")
        if want is not None and data != want:
            name = getattr(self.model.describe(address), "name", "unmapped")
            raise BenchError(f"{port} read of 0x{address:04x} ({name}): 0x{data:08x}, "
                             f"expected 0x{want:08x}")
        return data

    # Sequencer side
    def drive(self, **values):
        for name, value in values.items():
            getattr(self.dut, name).value = value
            self.inputs[name] = value
        self._refresh_status()

    def _refresh_status(self):
        """Copy the status inputs into the read-only registers that show them."""
        inputs = self.inputs
        model = self.model
        model.set(regs.STATUS, self.status_word())
        model.set(regs.PATTERN_LIVE, inputs["seq_pattern"])
        model.set(regs.STREAM_STATUS, inputs["ssn_overrun"] | inputs["ssn_in_step"] << 1
                  | inputs["ssn_node_on"] << 2)
        model.set(regs.STREAM_RX_COUNT, inputs["ssn_rx_count"])
        model.set(regs.STREAM_TX_COUNT, inputs["ssn_tx_count"])

    async def pulse(self, **values):
        """Hold the given inputs for one cycle, then return them to rest."""
        self.drive(**values)
        await FallingEdge(self.dut.clk)
        self.drive(**{name: IDLE_INPUTS[name] for name in values})

    async def raise_event(self, name, **fields):
        """Pulse a sticky event and add its bit to the model."""
        await self.pulse(**{name: 1}, **fields)
        self.model.set(regs.STICKY, self.model.value(regs.STICKY) | STICKY_EVENTS[name])

    async def go_busy(self, tap=False):
        """Answer a START as the sequencer does, busy from the cycle after the strobe."""
        await FallingEdge(self.dut.clk)
        self.drive(seq_busy=1, seq_state=1, seq_tap_started=int(tap), seq_abort_source=0)
        self.model.locked = True
        self.model.set(regs.ERROR_INFO, 0)

    async def go_idle(self):
        self.drive(seq_busy=0, seq_state=0, seq_rst_req=0, seq_test_mode=0, seq_domain_test=0,
                   seq_scope=0, seq_scope_domain=0, seq_pattern=0)

        # Leave the register file a few cycles to see busy fall, because the sequencer
        # registers it on the way
        await self.cycles(3)
        self.model.locked = False

    def status_word(self):
        inputs = self.inputs
        word = inputs["seq_busy"] | regs.status_test_mode(inputs["seq_domain_test"]) \
            | inputs["seq_tap_started"] << 2 | inputs["seq_rst_req"] << 3 \
            | inputs["seq_session"] << 4 | inputs["seq_state"] << 8
        if inputs["seq_scope"]:
            word |= regs.STATUS_SCOPE | inputs["seq_scope_domain"] << regs.STATUS_DOMAIN_LSB
        return word

    # Outputs that the sequencer reads
    async def check_session_outputs(self, session):
        """Select a session and compare its fields with the session list."""
        dut = self.dut
        self.drive(seq_sess_sel=session)
        await self.cycles(2)
        base = regs.SESSION_BASE + regs.SESSION_STRIDE * session
        word = lambda offset: self.model.value(base + offset)
        tp_ctrl = self.model.value(regs.TP_CTRL_BASE + regs.TP_STRIDE * session)
        tp_obs = self.model.value(regs.TP_OBS_BASE + regs.TP_STRIDE * session)
        expected = {
            "rf_sess_mode": word(regs.SESS_CTRL) & 3,
            "rf_sess_domains": word(regs.SESS_CTRL) >> 8 & 0xFF,
            "rf_sess_fill": word(regs.SESS_CTRL) >> 16 & 7,
            "rf_sess_dyn_mask": word(regs.SESS_CTRL) >> 20 & 1,
            "rf_sess_init": word(regs.SESS_CTRL) >> 24 & 0x7F,
            "rf_sess_patterns": word(regs.PATTERNS),
            "rf_sess_reseed": word(regs.RESEED),
            "rf_sess_checkpoint": word(regs.CHECKPOINT),
            "rf_sess_seed_base": word(regs.BASES) & 0x3F,
            "rf_sess_golden_base": word(regs.BASES) >> 16 & 0x3FF,
            "rf_sess_pulse_count": word(regs.PULSE_COUNT),
            "rf_sess_pulse_start": word(regs.PULSE_START),
            "rf_sess_diag_session": word(regs.DIAG) & 7,
            "rf_sess_diag_interval": word(regs.DIAG) >> 16,
            "rf_sess_mem_mode": word(regs.MBIST) & 3,
            "rf_sess_mem_algorithm": word(regs.MBIST) >> 4 & 0xF,
            "rf_sess_mem_backgrounds": word(regs.MBIST) >> 8 & 0xF,
            "rf_sess_mem_set": word(regs.MEM_SET),
            "rf_tp_ctrl": tp_ctrl & 0xFFFF,
            "rf_tp_obs": tp_obs & 0xFFFF,
        }
        self._compare_outputs(expected, f"session {session}")

    async def check_global_outputs(self, seed_index):
        self.drive(seq_seed_index=seed_index)
        await self.cycles(2)
        run_cfg = self.model.value(regs.RUN_CFG)
        shift_cfg = self.model.value(regs.SHIFT_CFG)
        expected = {
            "rf_run_sessions": run_cfg & 0xF,
            "rf_run_scope": run_cfg >> 8 & 1,
            "rf_run_domain": run_cfg >> 12 & 7,
            "rf_div_sel": shift_cfg & 3,
            "rf_se_pre": shift_cfg >> 4 & 0xF,
            "rf_se_post": shift_cfg >> 8 & 0xF,
            "rf_timeout": self.model.value(regs.TIMEOUT),
            "rf_static_mask": self.model.value(regs.STATIC_MASK_BASE),
            "rf_seed": self.model.value(regs.SEED_BASE + 8 * seed_index),
            "rf_ssn_source": self.model.value(regs.STREAM_CTRL) & 1,
            "rf_ssn_node_en": self.model.value(regs.STREAM_CTRL) >> 1 & 1,
            "rf_ssn_rx_en": self.model.value(regs.STREAM_NODE) & 1,
            "rf_ssn_tx_en": self.model.value(regs.STREAM_NODE) >> 1 & 1,
            "rf_ssn_packet_m1": self.model.value(regs.STREAM_NODE) >> 8 & 0xFF,
            "rf_ssn_offset": self.model.value(regs.STREAM_NODE) >> 16 & 0x1FFF,
        }
        self._compare_outputs(expected, f"seed {seed_index} and globals")

    def _compare_outputs(self, expected, label):
        wrong = []
        for name, want in expected.items():
            got = int(getattr(self.dut, name).value)
            if got != want:
                wrong.append(f"{name} 0x{got:x}, expected 0x{want:x}")
        if wrong:
            raise BenchError(f"{label}: " + "; ".join(wrong))
