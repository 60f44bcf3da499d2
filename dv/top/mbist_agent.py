# Memory BIST bus monitor, testbench SRAM faults and functional ports

from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, Timer
from pyuvm import uvm_component

from dv.model.mbist_sram import FAULT_KINDS
from dv.top.tb_env import current_cycle, power_on_reset, read_value, wait_cycles

# Command bus operations
OP_NOP, OP_WRITE, OP_READ, OP_PASS_START, OP_PASS_END, OP_CAPTURE, OP_SHIFT, OP_UPDATE = range(8)
OP_NAMES = ("NOP", "WRITE", "READ", "PASS_START", "PASS_END", "CAPTURE", "SHIFT", "UPDATE")
BUS_FIELDS = ("mbist_cmd_addr", "mbist_cmd_data", "mbist_cmd_background", "mbist_cmd_element",
              "mbist_cmd_pass", "mbist_cmd_repair")

# Fault slots of the testbench SRAM, kind codes in the order of the model's kinds
FAULT_SLOTS = 8
SLOT_FIELDS = (
    # (register, bits per slot)
    ("fault_kind", 4),
    ("fault_row", 16),
    ("fault_column", 11),
    ("fault_aggressor_row", 16),
    ("fault_aggressor_column", 11),
    ("fault_address", 16),
    ("fault_target", 16),
    ("fault_trigger", 1),
    ("fault_value", 1),
)


def slot_fields(fault):
    """Register values of one model Fault in a slot of the testbench SRAM."""
    row, column = fault.cell if fault.cell is not None else (fault.row or 0, fault.column or 0)
    aggressor_row, aggressor_column = fault.aggressor or (0, 0)
    return dict(
        fault_kind=FAULT_KINDS.index(fault.kind) + 1, fault_row=row, fault_column=column,
        fault_aggressor_row=aggressor_row, fault_aggressor_column=aggressor_column,
        fault_address=fault.address or 0, fault_target=fault.target or 0,
        fault_trigger=fault.trigger, fault_value=fault.value)


@dataclass(frozen=True)
class BusOp:
    """One operation on the command bus, in the cycle after edge."""

    edge: int
    op: int
    addr: int = 0
    data: int = 0
    background: int = 0
    element: int = 0
    pass_: int = 0
    repair: int = 0

    def key(self):
        """Fields a collar uses, without the cycle."""
        if self.op in (OP_WRITE, OP_READ):
            return (self.op, self.addr, self.data, self.background, self.element, self.pass_,
                    self.repair)
        if self.op in (OP_PASS_START, OP_PASS_END):
            return (self.op, self.pass_, self.repair)
        return (self.op,)

    def __str__(self):
        return f"{OP_NAMES[self.op]} {self.key()[1:]} after edge {self.edge}"


class BusMonitor(uvm_component):
    """Samples the command bus, the memory set and the chain at every falling edge of clk.

    Keeps every operation other than NOP, the chain bits of every SHIFT and the rule
    breaks of the bus: a field that is not zero in a NOP cycle, and mbist_chain_si high
    outside the cycle after a SHIFT.
    """

    def build_phase(self):
        self.ops = []
        self.chain = []
        self.chain_in = []
        self.chain_out = []
        self.errors = []
        self.enabled = True
        self.previous_op = OP_NOP
        self.cycles = 0

    def clear(self):
        self.ops, self.chain, self.chain_in, self.chain_out = [], [], [], []

    def error(self, message):
        if len(self.errors) < 20:
            self.logger.error(message)
        self.errors.append(message)

    async def run_phase(self):
        await power_on_reset()
        await self.follow(cocotb.top, current_cycle)

    async def follow(self, dut, edge_of):
        """Sample the bus ports of dut, naming each cycle by edge_of(), the index of the last
        rising edge of dut.clk."""
        while True:
            # Sample once the collars' lockup latches, open from this edge, have settled
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not read_value(dut.rst_n):
                self.previous_op = OP_NOP
                continue
            self.cycles += 1
            edge = edge_of()
            op = read_value(dut.mbist_cmd_op)
            fields = [read_value(getattr(dut, name)) for name in BUS_FIELDS]
            chain_si = read_value(dut.mbist_chain_si)

            # Follow the chain bits of the SHIFT in the previous cycle
            if self.previous_op == OP_SHIFT:
                chain_so = read_value(dut.mbist_chain_so)
                self.chain.append((edge, chain_si, chain_so))
                self.chain_in.append(chain_si)
                self.chain_out.append(chain_so)
            elif chain_si:
                self.error(f"mbist_chain_si high after edge {edge} without a SHIFT before it")
            self.previous_op = op

            if op == OP_NOP:
                if any(fields):
                    self.error(f"NOP after edge {edge} with fields {fields}")
                continue
            self.ops.append(BusOp(edge, op, *fields))

    def since(self, edge):
        return [op for op in self.ops if op.edge > edge]

    def chain_since(self, edge):
        """(mbist_chain_si, mbist_chain_so) of every SHIFT after edge."""
        return [(chain_in, chain_out) for at, chain_in, chain_out in self.chain if at > edge]


class MemoryPorts:
    """Fault tables, access counters and functional ports of the testbench memories."""

    def __init__(self, memories):
        self.memories = memories

    def sram(self, index):
        return cocotb.top.g_mem[index].u_sram

    # Fault tables

    def set_faults(self, index, faults):
        """Load up to FAULT_SLOTS model faults into memory index and clear the other slots."""
        if len(faults) > FAULT_SLOTS:
            raise ValueError(f"{len(faults)} faults, the SRAM has {FAULT_SLOTS} slots")
        sram = self.sram(index)
        fields = [slot_fields(fault) for fault in faults]
        for register, width in SLOT_FIELDS:
            value = 0
            for slot, values in enumerate(fields):
                value |= (values[register] & ((1 << width) - 1)) << (width * slot)
            getattr(sram, register).value = value

    async def fill(self, index, value=0):
        """Set every array cell of memory index, as the model's SRAM starts."""
        sram = self.sram(index)
        sram.fill_value.value = value
        sram.fill_request.value = 0
        await Timer(1, unit="ps")
        sram.fill_request.value = 1
        await Timer(1, unit="ps")
        sram.fill_request.value = 0

    def clear_faults(self, index=None):
        for memory in range(len(self.memories)) if index is None else [index]:
            self.set_faults(memory, [])

    # Counters

    def counts(self, index):
        sram = self.sram(index)
        return read_value(sram.read_count), read_value(sram.write_count)

    def errors(self, index):
        return read_value(self.sram(index).error_count)

    # Functional port, in mission mode

    def _drive(self, index, ce, we=0, addr=0, data=0):
        dut = cocotb.top
        mask = 1 << index
        dut.func_ce.value = (read_value(dut.func_ce) & ~mask) | (ce << index)
        dut.func_we.value = (read_value(dut.func_we) & ~mask) | (we << index)
        addr_all = read_value(dut.func_addr) & ~(0xFFFF << (16 * index))
        dut.func_addr.value = addr_all | (addr << (16 * index))
        data_mask = (1 << 128) - 1
        data_all = read_value(dut.func_wdata) & ~(data_mask << (128 * index))
        dut.func_wdata.value = data_all | (data << (128 * index))

    def rdata(self, index):
        return (read_value(cocotb.top.func_rdata) >> (128 * index)) & ((1 << 128) - 1)

    async def write(self, index, addr, data):
        await FallingEdge(cocotb.top.clk)
        self._drive(index, 1, 1, addr, data)
        await FallingEdge(cocotb.top.clk)
        self._drive(index, 0)

    async def read(self, index, addr):
        memory = self.memories[index]
        await FallingEdge(cocotb.top.clk)
        self._drive(index, 1, 0, addr)
        await FallingEdge(cocotb.top.clk)
        self._drive(index, 0)
        if memory.read_latency > 1:
            await wait_cycles(memory.read_latency - 1)
        return self.rdata(index)
