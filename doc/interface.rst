=====================================
Bideford-LBIST interface specification
=====================================

Bideford-LBIST drives the scan chains of a circuit under test (CUT) either from an
on-chip pattern generator or from tester channels, captures at speed in up to eight
clock domains, and compacts the responses into a signature register that is compared
with golden signatures on chip. This document gives everything that can be seen at the
ports and in the registers, to the bit and to the clock cycle where it matters. A
testbench and a reference model can be written from it alone.

All cycle numbers refer to rising edges of ``clk``. An output that is "set at edge E"
changes just after edge E and is stable during the cycle that follows. An input that is
"sampled at edge E" is the value present just before edge E.

Parameters
==========

Every structural size is a parameter of ``bdf_lbist_top``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Meaning
     - Large build
     - Small build
     - Range
   * - ``NUM_CHAINS``
     - internal scan chains
     - 512
     - 32
     - 1 to 512
   * - ``MAX_CHAIN_LEN``
     - longest chain of the CUT, the length ``L`` of every load
     - 1024
     - 256
     - 2 to 4096
   * - ``NUM_CHANNELS``
     - tester channels in and out
     - 16
     - 2
     - 1 to 16
   * - ``NUM_DOMAINS``
     - capture clock domains
     - 8
     - 2
     - 1 to 8
   * - ``PRPG_WIDTH``
     - ring generator, seeds, toggle and mask LFSRs
     - 64
     - 32
     - 16 to 64
   * - ``MISR_WIDTH``
     - signature register and golden entries
     - 64
     - 32
     - 16 to 64
   * - ``NUM_SESSIONS``
     - entries in the session list
     - 8
     - 4
     - 1 to 8
   * - ``NUM_SEEDS``
     - entries in the seed table
     - 32
     - 8
     - 1 to 64
   * - ``GOLDEN_DEPTH``
     - golden signature entries
     - 256
     - 32
     - 1 to 1024
   * - ``NUM_TP_CTRL``
     - control point enables
     - 64
     - 16
     - 0 to 256
   * - ``NUM_TP_OBS``
     - observe point enables
     - 64
     - 16
     - 0 to 256
   * - ``CPU_IN_CUT``
     - the APB master is part of the CUT
     - 0
     - 0
     - 0 or 1

The memory BIST parameters (``NUM_MEMS``, ``MBIST_ADDR_WIDTH``, ``MEM_ADDR_WIDTH``,
``MEM_DOMAIN``, ``MBIST_PIPE``) are given under Memory BIST with repair, and
``TEMP_WIDTH`` under Shift throttling.

The reference configuration used for the coverage, toggle and encoding figures is 64
chains with ``MAX_CHAIN_LEN`` 128, 4 channels, 4 domains, ``PRPG_WIDTH`` and
``MISR_WIDTH`` 32, 4 sessions, 8 seeds, 32 goldens and 16 control and 16 observe point
enables.

Legal region
------------

Chain ``c`` is fed by entry ``c`` of the phase shifter table of width ``PRPG_WIDTH``.
The table certifies a channel separation ``SEP(W, b)`` for its first ``2^b`` entries
(``b`` = 0 to 9, capped at 4096). A configuration is legal only if

``MAX_CHAIN_LEN <= SEP(PRPG_WIDTH, ceil(log2(NUM_CHAINS)))``

and every other parameter is inside its range. Elaboration of an illegal configuration
fails: the top instantiates a module that does not exist, named
``bdf_illegal_configuration``, so every simulator and synthesis tool stops with an error
that names it. The domain tables of In-field test of one domain have their own legal
region. ``SEP`` is 4096 for every width of 24 or more, so all chain counts and
lengths are legal there. Below 24 bits the limit falls as chains are added (for example
``SEP(16, 5)`` is 511 and ``SEP(16, 9)`` is 31).

Ports
=====

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Description
   * - ``clk``
     - in
     - 1
     -
     - functional clock, 64 MHz, also the capture clock of every CUT domain
   * - ``rst_n``
     - in
     - 1
     - async
     - power-on reset, active low, released through a synchronizer
   * - ``PSEL`` ``PENABLE`` ``PWRITE``
     - in
     - 1
     - clk
     - APB4 control
   * - ``PADDR``
     - in
     - 16
     - clk
     - byte address, bits 1:0 ignored
   * - ``PWDATA``
     - in
     - 32
     - clk
     - write data
   * - ``PSTRB``
     - in
     - 4
     - clk
     - byte strobes
   * - ``PPROT``
     - in
     - 3
     - clk
     - ignored
   * - ``PREADY`` ``PSLVERR``
     - out
     - 1
     - clk
     - APB4 response
   * - ``PRDATA``
     - out
     - 32
     - clk
     - read data, zero when ``PREADY`` is low or the access is a write
   * - ``tck`` ``tms`` ``tdi``
     - in
     - 1
     - tck
     - IEEE 1149.1 test access port, 16 MHz, ``tck`` at most a quarter of the ``clk`` frequency
   * - ``trst_n``
     - in
     - 1
     - async
     - TAP reset, active low
   * - ``tdo`` ``tdo_en``
     - out
     - 1
     - tck
     - test data out and its output enable, both change on the falling edge of ``tck``
   * - ``chan_in``
     - in
     - ``NUM_CHANNELS``
     - clk
     - tester channels into the block
   * - ``chan_out``
     - out
     - ``NUM_CHANNELS``
     - clk
     - raw unload data of a diagnostic re-run, low at every other time
   * - ``chan_strobe``
     - out
     - 1
     - clk
     - high in each cycle at whose end ``chan_in`` is sampled and during which ``chan_out`` is valid
   * - ``cut_si``
     - out
     - ``NUM_CHAINS``
     - clk
     - scan-in of each chain
   * - ``cut_so``
     - in
     - ``NUM_CHAINS``
     - clk
     - scan-out of each chain
   * - ``cut_se``
     - out
     - ``NUM_DOMAINS``
     - clk
     - scan enable per domain, high to shift
   * - ``cut_clk``
     - out
     - ``NUM_DOMAINS``
     - clk
     - gated clock per domain
   * - ``cut_test_mode``
     - out
     - 1
     - clk
     - high from test entry until the exit handshake releases the CUT
   * - ``cut_tp_ctrl_en``
     - out
     - ``max(1, NUM_TP_CTRL)``
     - clk
     - control point enables
   * - ``cut_tp_obs_en``
     - out
     - ``max(1, NUM_TP_OBS)``
     - clk
     - observe point enables
   * - ``rst_req``
     - out
     - 1
     - clk
     - request to the reset controller to reset the CUT
   * - ``rst_ack``
     - in
     - 1
     - async
     - acknowledge from the reset controller, synchronized by two flops
   * - ``irq``
     - out
     - 1
     - clk
     - interrupt, level, the OR of enabled sticky status bits
   * - ``ssn_clk``, ``ssn_data_in``, ``ssn_data_out``
     - in, in, out
     - see Packetized streaming scan
     - ``ssn_clk``
     - streaming scan bus
   * - ``mbist_cmd_*``, ``mbist_mem_sel``, ``mbist_chain_si``, ``mbist_chain_so``
     - out, in
     - see Memory BIST with repair
     - clk
     - memory BIST command bus, memory set and result chain
   * - ``cut_domain_test``, ``cut_iso``, ``rst_domains``
     - out
     - ``NUM_DOMAINS`` each
     - clk
     - per-domain test mode, isolation and reset request, see In-field test of one domain
   * - ``mon_temp_code``, ``mon_temp_toggle``, ``mon_vdd_warn``
     - in
     - ``TEMP_WIDTH``, 1, 1
     - async
     - temperature sensor and supply monitor, see Shift throttling

When ``NUM_TP_CTRL`` or ``NUM_TP_OBS`` is zero, the matching port is one bit wide and
held low.

Every ``cut_clk[d]`` leaves the block through a latch-based clock gate whose enable is a
registered signal. A pulse "at edge E" means that ``cut_clk[d]`` rises with ``clk`` at
edge E and falls with it half a cycle later. In mission mode every gate is open, so
``cut_clk`` follows ``clk``.

Clocks and resets
=================

``clk`` and ``tck`` are asynchronous to each other. The only crossings are the bridge
request from the TAP side (a four-phase handshake through two-flop synchronizers, data
held stable while the request is high) and the TAP reset level described under Abort.
The handshake is cleared only while ``trst_n`` and ``rst_n`` are both low, so you must
assert both together at power-up. Either reset alone leaves it to finish its four phases.
The streaming scan clock ``ssn_clk`` is asynchronous to both, and its crossings are
described under Packetized streaming scan.

The handshake reset is the OR of two asynchronous resets, so a very short overlap of the
two gives it a runt pulse. Whenever ``rst_n`` and ``trst_n`` are both low, you must keep
them both low together for at least one ``clk`` period and one ``tck`` period, whichever
is longer (62.5 ns at the nominal clocks). Inside the block ``rst_n`` stays asserted until
the second rising edge of ``clk`` after its release, so for this rule it counts as low
until then. You must therefore not assert ``trst_n`` between the release of ``rst_n`` and
that edge, because the overlap would end at the edge however long ``trst_n`` stays low.

If the rule is broken, the handshake can be only partly reset. The access in flight may
then be performed again, or be dropped and end with the answer of an earlier access. The
bridge never hangs. Once both resets are high and both clocks run, the handshake returns
to idle by itself, and later requests behave normally.

``rst_n`` resets every register of the clk side, including all configuration, results
and status. Its effect on the outputs is immediate, and lasts while it is low:

.. list-table::
   :header-rows: 1

   * - Output
     - Value while ``rst_n`` is low and after its release until a run starts
   * - ``cut_clk``
     - follows ``clk`` (gates open)
   * - ``cut_se``, ``cut_si``, ``cut_test_mode``, ``cut_tp_*``
     - low
   * - ``rst_req``, ``irq``, ``chan_out``, ``chan_strobe``
     - low
   * - ``PREADY``, ``PSLVERR``, ``PRDATA``
     - low; no APB access is accepted

The block resumes accepting APB accesses at the second edge after ``rst_n`` rises
(the synchronizer's release). An access whose setup phase is in the first cycle after
that completes normally. ``rst_n`` must be part of the chip's cold reset, because it
drops test mode at once and is therefore itself a reset of the CUT. A clk-side reset
also makes an access in flight on the bridge complete with its error flag set.

An APB access that is in flight while the block is in reset, from the fall of ``rst_n``
to the second edge after its rise, is not performed after the reset. A master that keeps
the transfer in its access phase sees ``PREADY`` and ``PSLVERR`` high with ``PRDATA``
zero in the first cycle after the release, so the access completes with an error at the
third edge after ``rst_n`` rises. This holds whether ``rst_n`` fell in the setup phase or
in the access phase, and the next access can follow back to back. The block does not
complete such an access normally after the release, because the master could not tell
a write into freshly reset registers from one that the reset cleared, and a START key
would start a run that software did not ask for after the reset. The error tells the
master to repeat the access, and the master never hangs. Note that a write that the
register file took before ``rst_n`` fell has had its effect, which the reset clears
again except in the golden table.

``trst_n`` resets the TAP side only: the TAP controller goes to Test-Logic-Reset, every
SIB closes, ``tdo_en`` goes low and a bridge request in flight is dropped. Its effect on
the clk side is given under Abort. The functional reset that the block requests at the
end of a run never reaches the block's own registers, so results survive it.

Register map
============

The register file is a 32-bit APB4 slave. The TAP bridge reaches the same registers at
the same addresses. Addresses not listed, entries past a parameter (for example session
5 of a four-session build, a seed past ``NUM_SEEDS``, a static mask word past
``NUM_CHAINS``, a golden past ``GOLDEN_DEPTH``) and the reserved words of an entry are
unmapped. Bits not listed read as zero and ignore writes.

Access behaviour
----------------

.. list-table::
   :header-rows: 1

   * - Case
     - ``PREADY``
     - ``PSLVERR``
     - Effect
   * - read of a mapped register outside the golden window
     - second cycle of the access phase (one wait state)
     - 0
     - data returned, nothing changes
   * - read of the golden window
     - after 2 to 4 wait states
     - 0
     - data returned, nothing changes
   * - write of an RW register while idle
     - one wait state (golden window: 2 to 4)
     - 0
     - bytes with ``PSTRB`` set are written
   * - write to a read-only register or an unmapped address
     - one wait state
     - 1
     - nothing changes
   * - read of an unmapped address
     - one wait state
     - 1
     - ``PRDATA`` is zero
   * - any write while the block is busy, except the ABORT key
     - one wait state
     - 1
     - nothing changes
   * - write to ``CTRL`` of a word other than a key, or with ``PSTRB`` other than ``4'b1111``
     - one wait state
     - 1
     - nothing changes
   * - START key while busy
     - one wait state
     - 1
     - nothing changes
   * - ABORT key while idle
     - one wait state
     - 0
     - nothing changes

When ``CPU_IN_CUT`` is 1, the APB master is assumed to be scanned with the CUT, so its
read data must not depend on the block's state. While ``cut_test_mode`` is high every
APB access then completes with no wait state, ``PRDATA`` zero and ``PSLVERR`` low, and
has no effect, and ``irq`` is held low. Results stay readable through the TAP and over
APB once the run has ended. With ``CPU_IN_CUT`` at 0, APB behaves the same in and out of
test mode.

The block is busy from the edge that accepts START until the exit handshake has ended
(``STATUS.busy``). This edge, ``S``, is the edge at which ``PREADY`` rises for an APB
write and is given under Test access for the bridge. The run itself starts one edge
later, at ``S`` + 1. The same rules apply to the bridge, which gets an error flag where
APB gets ``PSLVERR``. Sticky bits can therefore be cleared only while idle, and no
register changes when it is read. A read returns the register's value after the edge at
which ``PREADY`` rises, the edge before the transfer completes.

Global registers
----------------

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0xBDF00100
     - block identification
   * - 0x0004
     - ``PARAM0``
     - RO
     - build
     - [15:0] ``NUM_CHAINS``, [23:16] ``NUM_CHANNELS``, [31:24] ``NUM_DOMAINS``
   * - 0x0008
     - ``PARAM1``
     - RO
     - build
     - [15:0] ``MAX_CHAIN_LEN``, [23:16] ``PRPG_WIDTH``, [31:24] ``MISR_WIDTH``
   * - 0x000C
     - ``PARAM2``
     - RO
     - build
     - [7:0] ``NUM_SESSIONS``, [15:8] ``NUM_SEEDS``, [31:16] ``GOLDEN_DEPTH``
   * - 0x0010
     - ``PARAM3``
     - RO
     - build
     - [15:0] ``NUM_TP_CTRL``, [31:16] ``NUM_TP_OBS``
   * - 0x0014
     - ``PARAM4``
     - RO
     - build
     - [4:0] ``NUM_MEMS``, [12:8] ``MBIST_ADDR_WIDTH``, [18:16] ``MBIST_PIPE``, [29:24] ``SSN_WIDTH``
   * - 0x0018
     - ``PARAM5``
     - RO
     - build
     - [4:0] ``TEMP_WIDTH``
   * - 0x0020
     - ``CTRL``
     - WO
     - 0
     - command keys, reads as zero
   * - 0x0024
     - ``RUN_CFG``
     - RW
     - 0
     - [3:0] ``SESSIONS``, the number of sessions run, starting at session 0, [8] scope (0 whole chip, 1 one domain), [14:12] ``D``
   * - 0x0028
     - ``STATUS``
     - RO
     - 0
     - [0] busy, [1] test mode, [2] the last run accepted was started from the TAP (kept until the next START), [3] ``rst_req``, [6:4] current session, [11:8] sequencer state, [12] scope of the run in progress, [15:13] its ``D``
   * - 0x002C
     - ``STICKY``
     - RW1C
     - 0
     - [0] done, [1] fail, [2] aborted, [3] timeout, [4] configuration error, [5] handshake timeout, [6] memory repaired, [7] stream error, [8] thermal abort
   * - 0x0030
     - ``IRQ_EN``
     - RW
     - 0
     - [8:0] enables, one per ``STICKY`` bit
   * - 0x0034
     - ``ERROR_INFO``
     - RO
     - 0
     - [7:0] configuration error code, [10:8] its session, [14:12] abort source
   * - 0x0038
     - ``PATTERN_LIVE``
     - RO
     - 0
     - [23:0] index of the load in progress within the current session
   * - 0x0040
     - ``SHIFT_CFG``
     - RW
     - 0x0110
     - [1:0] ``DIV`` select (0: 2, 1: 4, 2: 8), [7:4] ``SE_PRE``, [11:8] ``SE_POST``
   * - 0x0044
     - ``TIMEOUT``
     - RW
     - 0
     - [23:0] run timeout in units of 1024 cycles, zero for none

Command keys written to ``CTRL``: START is 0x53545254 and ABORT is 0x41425254. START
starts a run of sessions 0 to ``SESSIONS`` - 1. The sequencer states shown in
``STATUS`` are 0 idle, 1 check, 2 enter, 3 setup, 4 run, 5 drain, 6 stop, 7 request,
8 release, 9 wait. Abort sources are 0 none, 1 ABORT key, 2 TAP reset, 3 timeout,
4 stream error, 5 thermal (see Shift throttling).
``ERROR_INFO`` is cleared when a START is accepted. A sticky bit is set at the edge after
the event that sets it (for example the idle edge of the exit handshake, or the compare
edge of an interval). ``irq`` is registered and follows ``STICKY & IRQ_EN`` one cycle
later, so it rises two edges after the event.

Session list
------------

Session ``s`` occupies 16 words at 0x0400 + 0x40 * ``s``. All words are RW and reset to
zero.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x00
     - ``SESS_CTRL``
     - [1:0] mode (0 BIST, 1 top-up, 2 diagnostic re-run, 3 memory), [15:8] domain set, [18:16] fill (0 off, 1 hold 1/2, 2 hold 3/4, 3 hold 7/8, 4 hold 15/16), [20] dynamic masking, [30:24] ``INIT``
   * - 0x04
     - ``PATTERNS``
     - [23:0] ``N``, patterns in the session
   * - 0x08
     - ``RESEED``
     - [23:0] ``R``, reseed interval in patterns, zero for no reseed after the first
   * - 0x0C
     - ``CHECKPOINT``
     - [23:0] ``K``, interval length in patterns, zero for one interval
   * - 0x10
     - ``BASES``
     - [5:0] seed base, [25:16] golden base
   * - 0x14
     - ``PULSE_COUNT``
     - [2d+1:2d] ``COUNT_d`` - 1 for domain ``d``
   * - 0x18
     - ``PULSE_START``
     - [4d+3:4d] ``START_d`` for domain ``d``
   * - 0x1C, 0x20
     - ``MASK_SEED_LO``, ``_HI``
     - mask LFSR seed, bits above ``PRPG_WIDTH`` ignored
   * - 0x24 to 0x30
     - ``XSLICE0`` to ``XSLICE3``
     - two X slice entries per word, entry ``2i`` in [15:0] and ``2i+1`` in [31:16] of word ``i``; each entry is [12:0] slice index and [15] valid
   * - 0x34
     - ``DIAG``
     - [2:0] target session, [31:16] target interval (diagnostic re-run only)
   * - 0x38
     - ``MBIST``
     - [1:0] memory mode (0 test, 1 test with repair, 2 repair load), [7:4] algorithm, [11:8] background set (bit 0 solid, 1 checkerboard, 2 row stripe, 3 column stripe) (memory session only)
   * - 0x3C
     - ``MEM_SET``
     - [15:0] memory set, bit ``m`` selects memory ``m`` (memory session only)

Domain and memory bits at or above ``NUM_DOMAINS`` and ``NUM_MEMS`` are stored and
checked at START. The ``PULSE_COUNT`` and ``PULSE_START`` fields of those domains are
stored too.

Result records
--------------

Session ``s`` has a read-only record of 8 words at 0x0800 + 0x20 * ``s``. Every record
is cleared when a START passes the configuration check.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x00
     - ``RES_STATUS``
     - [0] ran to its end, [1] an interval failed (a memory failed in a memory session), [2] the run was aborted or timed out during this session, [3] a memory was repaired (memory session only)
   * - 0x04
     - ``FAIL_INTERVAL``
     - [15:0] first failing interval
   * - 0x08
     - ``FAIL_PATTERN``
     - [23:0] last pattern of the first failing interval
   * - 0x0C, 0x10
     - ``FAIL_SIG_LO``, ``_HI``
     - signature observed in the first failing interval
   * - 0x14, 0x18
     - ``LAST_SIG_LO``, ``_HI``
     - signature of the last interval completed
   * - 0x1C
     - ``INTERVALS``
     - [15:0] intervals completed and compared

Tables
------

.. list-table::
   :header-rows: 1

   * - Window
     - Address of entry ``i``
     - Access
     - Contents
   * - seed table
     - 0x1000 + 8 * ``i`` (low word), + 4 (high word)
     - RW
     - ``PRPG_WIDTH``-bit seed
   * - static chain mask
     - 0x2000 + 4 * ``i``
     - RW
     - bit ``j`` masks chain 32 * ``i`` + ``j``
   * - control point enables of session ``s``
     - 0x3000 + 0x40 * ``s`` + 4 * ``i``
     - RW
     - bit ``j`` is ``cut_tp_ctrl_en[32 * i + j]``
   * - observe point enables of session ``s``
     - 0x3020 + 0x40 * ``s`` + 4 * ``i``
     - RW
     - bit ``j`` is ``cut_tp_obs_en[32 * i + j]``
   * - golden table
     - 0x4000 + 8 * ``i`` (low word), + 4 (high word)
     - RW
     - ``MISR_WIDTH``-bit golden signature

The golden table is a single-port RAM. Its contents are not reset and are undefined
until written. The other tables are registers reset to zero. The high word of a seed, a
golden entry and the mask seed is mapped at every width, and bits at or above the width
read as zero. Test-point words past ``NUM_TP_CTRL`` or ``NUM_TP_OBS`` bits are unmapped,
so all of them are when the count is zero.

Sessions and the configuration check
====================================

A run executes sessions 0 to ``SESSIONS`` - 1 in order. The sequencer reads each
session's fields when the session starts, so a session's fields cannot change while it
runs (every write is refused while busy anyway).

Before test mode is entered, START checks the global fields and then every session of
the run in order. The first failing check stops the run: ``STICKY`` bit 4 is set,
``ERROR_INFO`` holds the code and the session (zero for global codes), busy falls and no
CUT-side output changes. ``STICKY.done`` is not set by a configuration error. The check
takes at most 8 + 8 * ``SESSIONS`` cycles, plus 32 cycles for each diagnostic re-run
session in the run. With ``SESSIONS`` zero the bound is that of one session, with session
0 counted as in the run, because the check still reads session 0 before it gives code 1.

A diagnostic re-run session (mode 2) is checked in this order: code 5, then code 14 on
its ``DIAG`` target, then codes 6 to 13 on the fields of the target session as for a
BIST session, then code 15. Every code it raises names the re-run session. Its own
fields other than mode and ``DIAG`` are not checked.

.. list-table::
   :header-rows: 1

   * - Code
     - Check, in this order
   * - 1
     - ``SESSIONS`` is zero or greater than ``NUM_SESSIONS``
   * - 2
     - ``DIV`` select is 3
   * - 3
     - ``SE_PRE`` is zero
   * - 4
     - ``SE_POST`` is zero
   * - 5
     - memory session only: the memory mode is 3
   * - 6
     - ``N`` is zero
   * - 7
     - the domain set is empty or names a domain at or above ``NUM_DOMAINS``
   * - 8
     - for a domain in the set, ``START_d`` + ``COUNT_d`` is greater than 16
   * - 9
     - BIST only: seed base + seeds used is greater than ``NUM_SEEDS``, where seeds used is 1 if ``R`` is zero and ceil(``N`` / ``R``) otherwise
   * - 10
     - golden base + intervals is greater than ``GOLDEN_DEPTH``, where intervals is 1 if ``K`` is zero and ceil(``N`` / ``K``) otherwise
   * - 11
     - fill is greater than 4
   * - 12
     - top-up only: ``INIT`` is greater than 64
   * - 13
     - dynamic masking on and a valid X slice entry has an index of ``MAX_CHAIN_LEN`` or more
   * - 14
     - re-run only: the target session is at or above ``NUM_SESSIONS``, or its mode is not BIST
   * - 15
     - re-run only: the target interval is at or above the intervals of the target session (1 if its ``K`` is zero, ceil(``N`` / ``K``) otherwise)
   * - 16
     - memory session only: the memory set is empty or names a memory at or above ``NUM_MEMS``
   * - 17
     - memory test only: the algorithm is above 2
   * - 18
     - memory test only: the background set is empty
   * - 25 to 28
     - run of one domain only, see In-field test of one domain
   * - 29 to 31
     - throttling on only, see Shift throttling

A session of ``N`` patterns has ``N`` + 1 loads. Load ``j`` applies pattern ``j`` and
unloads the response to pattern ``j`` - 1. Load 0 unloads whatever the chains held, so
the MISR does not change during it. Load ``N`` applies filler that is never captured.

Pattern timeline
================

Symbols: ``L`` = ``MAX_CHAIN_LEN``; ``DIV`` = 2, 4 or 8; ``H`` = ``DIV`` / 2;
``NSLOT`` = the largest ``START_d`` + ``COUNT_d`` over the domains in the session's set;
``INIT_eff`` = ``INIT``, or min(ceil(``PRPG_WIDTH`` / ``NUM_CHANNELS``), 4 * ``DIV``)
when ``INIT`` is zero.

The capture window between two loads lasts

``WN = max(SE_PRE + NSLOT + max(SE_POST, H), INIT_eff)`` cycles in a top-up session and
``WN = SE_PRE + NSLOT + max(SE_POST, H)`` cycles otherwise,

and the pattern period, from one load's first shift pulse to the next load's, is exactly
``L * DIV + WN`` cycles. Nothing else adds a cycle. In the reference configuration at
``DIV`` = 2 with ``SE_PRE`` = ``SE_POST`` = 1 and three domains of two pulses in slots 0
to 3, ``WN`` is 6 cycles.

The default ``INIT`` fills the whole ring before slice 0 only where that takes at most
four shift periods, so it never makes a top-up window longer than 4 * ``DIV`` cycles. In
the small build at ``DIV`` = 2, for example, it is 8 cycles, so the 32-bit ring state at
slice 0 depends on only 16 channel bits, and each shift period adds two more. An ``INIT``
that you write is used as written, even when it lengthens the window.

Within one load, with ``P(t)`` the edge of shift pulse ``t`` and ``W0`` = ``P(L-1)`` +
``DIV`` the first edge of the window:

.. list-table::
   :header-rows: 1

   * - Event
     - Edge
     - Notes
   * - shift pulse ``t`` on every domain
     - ``P(t) = P(0) + t * DIV``
     - ``t`` = 0 to ``L`` - 1, domains outside the set included
   * - ``cut_si`` set to slice ``t``
     - ``P(t) - H``
     - stable until ``P(t+1) - H``
   * - ``cut_so`` sampled as unload slice ``t``
     - ``P(t) - H``
     - never on a pulse edge
   * - ring and toggle LFSR step to state ``t + 1``
     - ``P(t) - H``
     - the edge that presents slice ``t``; top-up takes a channel word at the same edge
   * - ``cut_se[d]`` falls, domains in the set
     - ``W0``
     - domains outside the set keep ``cut_se`` high
   * - capture slot ``k``
     - ``W0 + SE_PRE + k``
     - ``k`` = 0 to ``NSLOT`` - 1
   * - capture pulse of domain ``d``
     - slots ``START_d`` to ``START_d + COUNT_d - 1``
     - domains in the set only, consecutive cycles
   * - ``cut_se[d]`` rises
     - ``W0 + SE_PRE + NSLOT``
     - at least ``SE_POST`` full cycles before the next shift pulse
   * - next load's shift pulse 0
     - ``W0 + WN``
     -
   * - reseed (BIST)
     - ``W0``
     - ring and toggle LFSR take the next seed, used from slice 0 of the next load
   * - interval snapshot and compare
     - ``W0 + 1``, ``W0 + 2``
     - after the last slice of the unload has reached the MISR
   * - golden prefetch
     - ``W0 + 2``
     - one RAM read, only in windows that start an interval
   * - top-up: mask seed taken, ring cleared and INIT word 0 injected
     - ``W0 + WN - H - 1 - INIT_eff``
     - the ring state after the load's last step becomes the mask seed
   * - top-up: INIT word ``i``
     - ``W0 + WN - H - 1 - INIT_eff + i``
     - ``i`` = 0 to ``INIT_eff`` - 1, the last one two cycles before slice 0 is presented

Unload slice 0 is therefore sampled at ``W0 + WN - H``, which is at least one cycle
after the last capture edge, and ``cut_si`` changes half a shift period away from every
shift pulse. The block keeps ``cut_si`` and ``cut_so`` one full ``clk`` cycle away from
every pulse edge at ``DIV`` = 2, so both are single-cycle paths that must meet setup and
hold against the CUT clock tree. The timing constraints in ``syn/`` time them against
the gated domain clocks as single-cycle setup paths, and check the hold of every CUT
output against the pulse one cycle before each change.

``chan_strobe`` is low in BIST sessions. In a top-up session it is high in the cycle
before every edge that takes a channel word: the ``INIT_eff`` edges of each window and
one edge per shift period of each load. In a diagnostic re-run it is high once per shift
period of each raw unload, as given under Diagnostic re-run, and low at every other
time.

Session lead-in, gap and tail
-----------------------------

Each session begins with a lead-in that has the timing of a window without capture: no
``cut_clk`` pulse, every ``cut_se`` high, and the reseed or INIT events at their window
offsets. The first shift pulse follows at least ``WN`` cycles after the lead-in starts.
After the session's last load (the filler) comes a tail of at least 4 cycles, with no
pulse and ``cut_se`` high, in which the last interval is compared. The next session's
control and observe point enables are applied at the start of its lead-in, while every
clock is stopped.

Test entry
----------

After the configuration check passes, the block enters test mode in this order, one
step per cycle: every clock gate closes (the last mission pulse of ``cut_clk`` is at the
edge where the gate enables fall); ``cut_test_mode`` rises and the enables of session 0
are applied; every ``cut_se`` rises. Session 0's lead-in follows.

Pattern generation
==================

Ring generator
--------------

The ring generator has ``W`` = ``PRPG_WIDTH`` stages. Its polynomial is
``p(x) = x^W + sum c_i x^i``, the primitive polynomial of degree ``W`` with the fewest
terms, and among those the smallest when the polynomials are compared as binary numbers
(x^32 + x^7 + x^6 + x^2 + 1), listed in ``rtl/include/bdf_poly_table.vh``. One step
maps state ``s`` to ``s'``:

* ``s'[0] = s[W-1] ^ inj[0]``
* ``s'[i] = s[i-1] ^ (c_i & s[W-1]) ^ inj[i]`` for ``i`` = 1 to ``W`` - 1

``inj`` is zero except in top-up sessions, where channel ``k`` of ``n`` =
``NUM_CHANNELS`` is XORed into stage ``floor((2k+1) * W / (2n))``. The transition
matrix is the companion matrix of ``p(x)``. The MISR, the toggle LFSR and the mask LFSR
use the same step at their own width, the MISR with its input vector in place of
``inj``.

Phase shifter
-------------

Chain ``c`` receives ``PS_c(s) = parity(TAP(W, c) & s)``, where ``TAP(W, c)`` is entry
``c`` of the generated table ``rtl/include/bdf_ps_table.vh``. Slice ``t`` of a load is
the vector of ``PS_c`` over all chains, computed from ring state ``S(t)``.

BIST sessions
-------------

At the session's lead-in the ring takes ``seed[B]``, with ``B`` the seed base. The ring
then steps once per shift period, so ``S(j, t+1)`` = step(``S(j, t)``) and ``S(j+1, 0)``
= step(``S(j, L-1)``), except that before load ``j`` (0 < ``j`` < ``N``) with ``j`` a
multiple of ``R`` (``R`` > 0) the ring takes ``seed[B + j / R]`` instead. The filler
load ``N`` is never reseeded.

Low-toggle fill
---------------

The toggle LFSR has ``PRPG_WIDTH`` stages and the same polynomial as the ring. Whenever
the ring takes a seed ``s``, the toggle LFSR takes ``T`` with ``T[i] = s[W-1-i]`` for
every ``i`` and then bit 0 forced to 1. It steps exactly when the ring steps, so
``T(j, t)`` pairs with ``S(j, t)``. With fill setting ``k`` (1 to 4) chain ``c`` takes a
new bit in slice ``t`` only when

``take(c, t) = AND over i < k of T(j, t)[(c + i * floor(W/4)) mod W]``

is 1, and otherwise repeats its previous bit. Slice 0 of every load is always taken, and
fill is ignored in top-up sessions. The value on ``cut_si[c]`` in slice ``t`` is
``PS_c(S(j, t))`` when taken and the value of slice ``t - 1`` otherwise.

Top-up sessions and the decompressor
------------------------------------

In a top-up session the ring is cleared and filled from the channels before every load,
including the first. ``INIT_eff`` words are injected into the ring, one per cycle,
starting from the zero state, and then one word per shift period during the load. Load
``j`` thus consumes ``INIT_eff + L`` channel words, and ``S(j, 0)`` is the state after
the first ``INIT_eff`` of them. The state after the load's last step becomes the mask
seed for the unload of the response to that pattern.

Loading and unloading a chain
-----------------------------

Slice ``t`` enters a chain at shift pulse ``t``. After a full load, cell ``i`` of a chain
(cell 0 next to ``cut_si``) holds slice ``L - 1 - i``. A chain of ``l`` cells shorter
than ``L`` therefore discards the first ``L - l`` slices. Unload slice ``t`` of a chain
of ``l`` cells is the captured value of cell ``l - 1 - t`` for ``t < l``, and the load
slice ``t - l`` of the load in progress for ``t >= l``, which is deterministic and never
X.

X masking
=========

Chain ``c`` in unload slice ``t`` is masked when ``static[c]`` is set, or dynamic
masking is on and ``sel(c, t) & en(t)`` is 1. A masked chain contributes a zero.

The mask LFSR has ``PRPG_WIDTH`` stages and the ring's polynomial. It takes its seed at
the start of every unload and steps once per shift period, so slice ``t`` uses
``M(t)``, the state after ``t`` steps. ``sel(c, t) = PS_c(M(t))``, with the phase
shifter table of the ring. In BIST sessions the seed is the session's mask seed and
``en(t)`` is 1 exactly when ``t`` equals a valid X slice entry. In top-up sessions the
seed is the per-pattern mask seed and ``en(t)`` is 1 when ``t`` equals a valid X slice
entry or when ``M(t)[W-1] & M(t)[W-2] & M(t)[W-3]`` is 1. With dynamic masking off
(``SESS_CTRL`` bit 20 clear), only the static mask takes effect.

Compactor and MISR
==================

Chain ``c`` feeds the MISR inputs of column ``col(c)``, a set of one or three distinct
input positions of the ``M`` = ``MISR_WIDTH``-bit MISR:

* for ``c < M``, ``col(c) = {c}``
* for ``c >= M``, let ``q = floor((c - M) / M)`` and ``r = (c - M) mod M``; with
  ``(a, b)`` the ``q``-th entry (from 0) of the list ``G(M)`` below,
  ``col(c) = {r, (r + a) mod M, (r + a + b) mod M}``

``G(M)`` lists the triples ``(a, b, M - a - b)`` with all three at least 1 and not all
equal, keeping only those that are lexicographically smallest among their three
rotations ``(a, b, e)``, ``(b, e, a)``, ``(e, a, b)``, in lexicographic order of
``(a, b)``. Every column has odd weight and no two chains share a column, so an error in
one chain, or in two chains in one slice, always reaches the MISR.

MISR input bit ``i`` in a slice is the XOR of the masked unload bits of every chain whose
column contains ``i``. For each slice of an unload other than load 0's, the MISR steps:
``m' = step(m) ^ in``. The MISR is cleared at the start of each session and after every
interval.

Intervals, goldens and results
------------------------------

Interval ``i`` holds patterns ``i * K`` to ``min((i+1) * K, N) - 1`` (one interval of
all ``N`` when ``K`` is zero), whose responses are unloaded in loads ``i * K + 1`` to
``min((i+1) * K, N)``. When the last of those unloads has reached the MISR, the MISR is
copied to the interval signature and cleared, and the signature is compared with golden
entry golden base + ``i``. On the first mismatch of the session, the result record
takes the interval, its last pattern and the signature, and ``STICKY.fail`` is set. Every
completed interval updates ``LAST_SIG`` and ``INTERVALS``. A reseed and an interval end
in the same window both take effect, and neither delays the other.

Exit, abort and timeout
=======================

Exit handshake
--------------

After the last session's tail, or after an abort or timeout takes effect, the block
leaves test state in this order:

.. list-table::
   :header-rows: 1

   * - Step
     - Edge
     - Outputs
   * - stop
     - ``X``
     - every ``cut_se`` low; clocks already stopped
   * - request
     - ``X + 1``
     - ``rst_req`` high
   * - release
     - ``Y`` = ``e`` + 2, where ``e`` is the first edge at which the first synchronizer flop takes ``rst_ack`` high
     - ``cut_test_mode`` low, ``cut_tp_*`` low, every gate open
   * - end request
     - ``Y + 1``
     - ``rst_req`` low
   * - idle
     - ``f`` + 2, where ``f`` is the first later edge at which the first synchronizer flop takes ``rst_ack`` low
     - busy low, ``STICKY.done`` set with fail, aborted or timeout as they apply

If ``rst_ack`` does not rise within 65536 cycles of ``rst_req`` rising, or does not fall
within 65536 cycles of ``rst_req`` falling, ``STICKY`` bit 5 is set and the block keeps
waiting with its clocks as they are. It never leaves test state any other way than
through ``rst_ack`` or ``rst_n``.

Abort
-----

An abort comes from the ABORT key (APB or bridge), from the timeout, from a TAP reset
when the run was started through the TAP, from a stream error (Packetized streaming scan)
or from the critical request of the throttle (Shift throttling). It takes effect at the next pattern boundary:
the end of the load in progress, or the end of the capture window in progress, so no
shift period and no capture pulse is ever cut short. The block then runs the exit
handshake. The session in progress gets ``RES_STATUS`` bit 2, and ``STICKY`` gets bit 2
for an ABORT key or a TAP reset and bit 3 for a timeout, with ``ERROR_INFO`` giving the
source. When the abort stops a session after its filler load, the session has run to its
end, so it gets bit 0 and not bit 2, and the sessions after it are not run. When the abort
stops a session after a load whose unload closes an interval, that interval is still
compared in the tail. An abort during the exit handshake is ignored.

The sequencer decides at two points per pattern. At the cycle before slice edge
``P(L-1) - H`` of a load, a pending abort turns the following window into the tail, so the
load just shifted is unloaded but never captured again. At the cycle before edge
``P'(0) - H - 1`` of the next load, a pending abort ends the session without starting that
load. An ABORT key that completes at least 4 cycles before a decision point takes effect
there. One that completes closer may take effect there or at the next point. An abort
that becomes pending after the last decision point of a session, and meets no stream or
throttle wait, ends the run when that session ends. The session gets ``RES_STATUS`` bit 0,
the sessions after it are not run, and ``STICKY`` and ``ERROR_INFO`` record the abort.

The timeout counts from the start of the run. When ``TIMEOUT`` is non-zero, it becomes
pending at edge ``S`` + 1 + 1024 * ``TIMEOUT`` and aborts the run as above.

The TAP reset level is high while ``trst_n`` is low or the TAP controller is in
Test-Logic-Reset. It is taken from a flop of the TAP side, so a decoding glitch between
two TAP states cannot set it, and it reaches the clk side through an asynchronously set
flop and a two-flop synchronizer. A run started over APB ignores it.

An abort during the configuration check ends the run without entering test mode and
without a configuration error, with ``STICKY`` bits 0 and 2 (or 0 and 3) and the abort
source set. With ``E`` the edge at which the test entry would close every clock gate
(Test entry), an ABORT key (APB or bridge) that the register file takes at edge ``K`` ends the run in its
check when ``K`` is ``E`` - 3 or earlier. A key taken at ``E`` - 2 or later lets the entry
finish, and the abort then takes effect at the first decision point of session 0, before
its load 0. The register file takes an APB write at the first edge of its access phase,
the edge at which ``PREADY`` rises, one edge before the edge at which the transfer
completes.

A TAP reset of a TAP-started run whose ``trst_n`` falls after edge ``T`` and no later than
edge ``T`` + 1 acts as a key taken at ``T`` + 2, or at ``T`` + 3 when the fall comes too
close to edge ``T`` + 1 for the first synchronizer flop to take it. It therefore ends the
run in its check when ``T`` is ``E`` - 6 or earlier and lets the entry finish when ``T``
is ``E`` - 4 or later. At ``T`` = ``E`` - 5 the run can end either way.

Collisions
==========

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - APB and bridge access in the same cycle
     - APB is performed first and the bridge access in the next cycle; both complete
   * - APB or bridge access to the golden window and the golden prefetch in one cycle
     - the prefetch wins that cycle, the access waits; an access never waits more than 4 cycles in total
   * - START and ABORT keys in the same cycle from the two masters
     - the APB key is performed first, then the bridge key under the rules above
   * - ABORT key during a capture window
     - the window completes with every pulse, then the exit runs
   * - reseed and interval end in one window
     - both happen; the reseed at ``W0`` and the compare at ``W0 + 2``
   * - TAP reset during a bridge access
     - the access is dropped on the TAP side but still performed; a later request waits for its answer and is never paired with it
   * - ``rst_n`` during a bridge access
     - the access completes on the TAP side with its error flag set
   * - write of a sticky bit and its setting event in one cycle while idle
     - the event wins, the bit stays set

Test access
===========

The TAP is an IEEE 1149.1 controller with a 4-bit instruction register. Its IJTAG
instruction places an IEEE 1687 network of ten segment insertion bits (SIBs) between
``tdi`` and ``tdo``, one SIB per register window. An open SIB inserts an access segment
through which you read or write one word of its window. A bridge performs these accesses
on the register file, under the same rules as APB.

The TAP uses the ``tck`` edges that IEEE 1149.1 describes. The state, capture and shift
registers load at rising edges of ``tck``. The instruction register, the SIBs and the segments load their
updates at the falling edge of ``tck`` in Update-IR or Update-DR, and they return to
their reset values at the falling edge in Test-Logic-Reset. ``tdo`` and ``tdo_en`` change
on the falling edge of ``tck``. ``tdo_en`` is high in Shift-IR and Shift-DR only, and
``tdo`` is low whenever ``tdo_en`` is low. Every register shifts least significant bit
first.

Instructions
------------

.. list-table::
   :header-rows: 1

   * - Code
     - Instruction
     - Data register
     - Length
     - Capture-DR loads
   * - 0001
     - IDCODE
     - identification
     - 32
     - 0x1BDF0001
   * - 1000
     - IJTAG
     - 1687 network
     - 10 + 52 per open SIB
     - see Network
   * - 1111 and every code not listed
     - BYPASS
     - bypass
     - 1
     - 0

Capture-IR loads 0101 (bit 0 is 1, bit 1 is 0). IDCODE is the reset instruction. The
instruction register holds it while ``trst_n`` is low and from the falling edge of
``tck`` in Test-Logic-Reset until the next Update-IR.

Network
-------

SIB 0 is nearest to ``tdo`` and SIB 9 nearest to ``tdi``. An open SIB inserts its
segment on the ``tdi`` side of its own bit, so the SIB bit leaves ``tdo`` before its
segment. Read as one number shifted LSB first, the data register holds the sections of
SIB 0 to SIB 9 from the least significant end. A closed SIB's section is its bit alone,
and an open SIB's section is its bit followed by the 52 segment bits above it. With every
SIB closed, bit ``i`` of the 10-bit register is SIB ``i``. With only SIB 0 open, the
register has 62 bits: [0] SIB 0, [52:1] segment 0 and [61:53] SIBs 1 to 9.

.. list-table::
   :header-rows: 1

   * - SIB
     - Window
     - Base address
   * - 0
     - global registers
     - 0x0000
   * - 1
     - session list
     - 0x0400
   * - 2
     - result records
     - 0x0800
   * - 3
     - seed table
     - 0x1000
   * - 4
     - static chain mask
     - 0x2000
   * - 5
     - test points
     - 0x3000
   * - 6
     - golden table
     - 0x4000
   * - 7
     - memory result windows
     - 0x6000
   * - 8
     - stream registers
     - 0x7000
   * - 9
     - throttle registers
     - 0x7400

A SIB bit captures 1 when the SIB is open and 0 when it is closed. Update-DR opens the
SIB when its bit holds 1 and closes it otherwise. The path length changes only at
Update-DR, so the scan that opens a SIB still has the old length and the segment appears
in the next scan. A scan that shifts in zeros only closes every SIB and starts no access.

Segments
--------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Shifted in
     - Loaded by Capture-DR
   * - [0]
     - request
     - 1 starts an access
     - 0
   * - [1]
     - write
     - 1 for a write, 0 for a read
     - write bit of the last request taken
   * - [15:2]
     - word offset
     - word within the window
     - word offset of the last request taken
   * - [47:16]
     - data
     - write data
     - while busy, the data taken with the request, and after the access the read data of
       a read that ended done, otherwise 0
   * - [49:48]
     - status
     - ignored
     - status, see below
   * - [51:50]
     - reserved
     - ignored
     - 0

.. list-table::
   :header-rows: 1

   * - Status
     - Meaning
   * - 0 idle
     - no request taken since the last TAP reset
   * - 1 busy
     - a request is taken and its access has not ended
   * - 2 done
     - the access ended without error
   * - 3 error
     - the register file refused the access, or a clk-side reset cut it short

The access goes to byte address window base + 4 * word offset, modulo 0x10000. An offset
can therefore reach past its own window (offset 0x100 of window 0 is session 0's
``SESS_CTRL``). A bridge write always writes all four bytes.

Update-DR acts on every segment that was in the scan path, that is every segment whose
SIB was open before this Update-DR. A segment takes a request when its shifted request
bit is 1 and its status is not busy. It then stores the write bit, the word offset and
the data, and its status becomes busy. A request shifted into a busy segment is ignored,
and a segment whose request bit is 0 keeps every field. Apart from the status and data
that the end of the access sets, the fields keep their values until the next request is
taken. A segment whose SIB closes in the same Update-DR still takes its request, and the
access still runs.

Bridge
------

Whenever the bridge is free, it starts the access of the lowest-numbered busy segment.
Requests taken in one Update-DR are therefore performed in segment order, one at a time.
The register file treats a bridge access exactly as an APB access with ``PSTRB`` 1111
and reports an error where APB would give ``PSLVERR``. A write refused by the lock (any
write while the block is busy other than the ABORT key), a write to a read-only or
unmapped address, a ``CTRL`` write of a word other than a key and a read of an unmapped
address all end with status error.

A START key written through the bridge (word offset 8 of window 0, data 0x53545254,
write bit set) starts a run that is marked as started from the TAP in ``STATUS`` bit 2.
A TAP reset aborts such a run as described under Abort. When the clk side performs
the START while the TAP reset level is already high (``trst_n`` low, or the TAP in
Test-Logic-Reset after the Update-DR that requested it), the run is aborted in its check
with abort source 2. The ABORT key can be written the same way.

When the bridge is free at the Update-DR and ``rst_n`` is high, it raises the request of
the first requesting segment at the rising edge of ``tck`` that leaves Update-DR, and the
access is performed on the register file without waiting for another ``tck`` edge. When
``rst_n`` was also released more than three ``clk`` edges before, the register file takes
a write outside the golden window at the fourth ``clk`` edge after that ``tck`` edge, or
at the fifth when the first synchronizer flop misses the first ``clk`` edge, and one edge
later when an APB access is taken at that edge. For a START key this edge is ``S``.
Beyond that the bridge advances only on rising edges of ``tck``, and a segment records
the end of its access at a falling edge, so you must keep ``tck`` running
(Run-Test/Idle is the usual state) until the access has ended. With ``rst_n`` high, when
the bridge is free at the Update-DR, the access of the ``k``-th requesting segment in
segment order has ended before the ``10 * k``-th rising edge of ``tck`` after the
falling edge in Update-DR. A Capture-DR whose rising edge is that edge or a later one
loads the final status.

Resets
------

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - ``trst_n`` low, or Test-Logic-Reset reached through ``tms``
     - every SIB closes, every segment returns to status idle with all fields zero,
       ``tdo_en`` goes low, the instruction becomes IDCODE and the access in flight is
       dropped. The TAP reset level rises (see Abort).
   * - ``rst_n`` low
     - the access in flight stays busy while ``rst_n`` is low and then ends with status
       error. Queued segments are served normally afterwards.
   * - ``rst_n`` and ``trst_n`` low together (see Clocks and resets)
     - the handshake is cleared and the access in flight is dropped. It may have been
       performed before the reset and is never performed after the release.

A dropped access is still performed on the register file, unless ``rst_n`` ends it with
error first, and its answer is discarded. The bridge stays busy until that answer has
arrived, so the next request waits for it and never receives it. An access in flight
when ``rst_n`` falls ends with error, even when its answer is already on its way to the
TAP side. An access that the bridge starts while ``rst_n`` is low also ends with error,
and one that it starts within three ``clk`` edges of the release can end either way. It
ends at most 10 rising edges of ``tck`` after the third ``clk`` edge that follows the
release.
A write that ends with error this way may have been performed before the reset, which
cleared the registers again, except for the golden table. An access requested after
either reset behaves normally.

Diagnostic re-run
=================

A diagnostic re-run replays one interval of a BIST session and sends every captured
cell of each of its patterns to the tester, raw, on ``chan_out``. You use it after a
BIST session has failed: read the first failing interval from the session's result
record, set up a re-run session that names that session and interval, and start the run
again. The tester then compares each raw bit with the expected response and finds the
failing cells.

Setting up a re-run
-------------------

A re-run session has mode 2 in ``SESS_CTRL``, and its ``DIAG`` word names the target
session ``T`` and the target interval ``I``. Every other field of the re-run session is
ignored. The patterns, their seeds, fill, domain set, pulse program and test-point
enables are those of session ``T``, read from the session list, the seed table and the
test-point tables when the re-run session starts, so these must still hold what the
original run used. ``SHIFT_CFG`` must also be unchanged, because it sets the capture
window. A re-run session can stand anywhere in the run, before or after its target, and
session ``T`` itself need not be part of the run.

With ``N``, ``R``, ``K`` and ``B`` the pattern count, reseed interval, checkpoint
interval and seed base of session ``T``, the re-run applies patterns ``p0`` to ``p1`` - 1
of session ``T``, where ``p0`` = ``I`` * ``K`` and ``p1`` = min(``p0`` + ``K``, ``N``),
or ``p0`` = 0 and ``p1`` = ``N`` when ``K`` is zero.

Sequence
--------

Each pattern of a re-run session takes a load, a capture window and a raw unload:

#. Load ``j`` shifts pattern ``j`` into the chains exactly as load ``j`` of session
   ``T`` did, with the same ring and toggle LFSR states, so the ``cut_si`` stream of
   every chain, fill included, is that of the original run. What the chains return
   during the load is not used.
#. The capture window follows with the timing of session ``T``, including any reseed
   at ``W0``.
#. The raw unload shifts the captured response out through the bypass for ``U`` shift
   periods. Load ``j`` + 1 starts right after it, with no gap.

After the raw unload of pattern ``p1`` - 1 comes the session's tail. A re-run session
has no filler load.

The session's lead-in starts with a fast-forward, in which the sequencer puts the ring
generator and the toggle LFSR into the states they had at slice 0 of load ``p0``. It
loads ``seed[B + floor(p0 / R)]`` (``seed[B]`` when ``R`` is zero) and then steps both
``q`` * ``L`` times at one step per ``clk`` cycle, where ``q`` = ``p0`` mod ``R`` (``p0``
when ``R`` is zero) is the number of patterns since that seed was taken. The
fast-forward takes at most ``p0`` + ``q`` * ``L`` + 64 cycles, with no ``cut_clk``
pulse and every ``cut_se`` high. The rest of the lead-in has the timing of a BIST
lead-in without its reseed.

Raw unload
----------

For the raw unload the chains are concatenated into ``NUM_CHANNELS`` groups. Group
``g`` holds the chains ``c`` with ``c mod NUM_CHANNELS`` = ``g``, chain ``g`` nearest
to ``chan_out[g]`` and the highest chain of the group nearest to ``chan_in[g]``. The
scan-out of each chain feeds the scan-in of the chain below it in the group, through
the block's sample register and scan-in register, and ``chan_in[g]`` feeds the highest
chain through a channel register and its scan-in register. These registers add one bit
per hop, and that bit is zero. The ring generator and the toggle LFSR do not step, and
the MISR does not change.

With ``c_0`` < ``c_1`` < ... < ``c_(m-1)`` the chains of group ``g`` and ``l_k`` the
length of chain ``c_k``, the stream of group ``g`` is:

* the captured cells of ``c_0``, cell ``l_0`` - 1 first and cell 0 last, then one zero;
* the same for ``c_1``, then ``c_2``, up to ``c_(m-1)``;
* then the bits that ``chan_in[g]`` supplied in this raw unload, in the order they were
  sampled.

Masks do not apply, so a cell that captures X sends X. A raw unload lasts
``U`` = ceil(``NUM_CHAINS`` / ``NUM_CHANNELS``) * (``L`` + 1) shift periods, which
covers the longest group. A group with fewer chains sends ``chan_in`` bits for the rest
of the unload. A channel ``g`` at or above ``NUM_CHAINS`` has no group and keeps
``chan_out[g]`` low.

Raw unload timing
-----------------

The raw unload has shift pulses ``P_u(t)`` = ``W0 + WN + t * DIV`` for ``t`` = 0 to
``U`` - 1 on every domain, so its first pulse falls where the next load's first pulse
would fall in a BIST session. ``cut_so`` is sampled as stream bit ``t`` at edge
``E(t)`` = ``P_u(t) - H``, so bit 0 is sampled at ``W0 + WN - H`` as in any unload.

.. list-table::
   :header-rows: 1

   * - Event
     - Edge or cycle
   * - ``chan_out[g]`` holds stream bit ``t``
     - from edge ``E(t)`` to edge ``E(t) + DIV``
   * - ``chan_strobe`` high
     - the cycle from edge ``E(t)`` to edge ``E(t) + 1``
   * - ``chan_in[g]`` sampled
     - edge ``E(t) + 1``
   * - next load's shift pulse 0
     - ``P_u(U - 1) + DIV``

``chan_out`` is low at every other time. ``cut_se`` of every domain stays high through
the raw unload.

Status, results and exceptions
------------------------------

``STATUS`` shows the re-run session as the current session, and ``PATTERN_LIVE`` shows
the pattern number ``j`` of session ``T`` while load ``j`` and its raw unload run. The
control and observe point enables applied for a re-run session are those of session
``T``, also at test entry when the re-run is session 0. The MISR is cleared at the start of the session and never steps, no golden is read and no
interval is compared, so a re-run never sets ``STICKY.fail``. The result record of the
re-run session gets ``RES_STATUS`` bit 0 when the raw unload of pattern ``p1`` - 1 has
ended, and its other fields stay zero. ``STICKY.done`` and ``irq`` follow the end of the
run as for any run.

Abort, timeout, a TAP reset of a TAP-started run and ``rst_n`` act on a re-run session as
on any other. A pattern is not complete before its raw unload has ended, so an abort that
becomes pending during a capture window or a raw unload takes effect when that raw
unload has ended, at the decision point before the next load. An abort that becomes
pending during a load before the decision point of that load's last slice turns the
following window into the tail, so that pattern is neither captured nor unloaded. An
abort during the fast-forward ends it within 8 cycles, and the session ends without a
load. The aborted session gets ``RES_STATUS`` bit 2, and the exit is the usual
handshake. An abort that becomes pending during the capture window or the raw unload of
pattern ``p1`` - 1 lets that raw unload end, and the tail follows. The session has then
run to its end, so it gets bit 0 and not bit 2, ``STICKY`` gets done with aborted or
timeout, and the sessions after it are not run.

Memory BIST with repair
=======================

The block also tests the CUT's embedded SRAMs at speed and repairs them with their spare
rows and columns. A memory session is one entry of the session list, so a run can mix
memory and logic sessions in any order and shares the register file, the lock, abort,
timeout, result records, interrupt, TAP network and reset exit with logic BIST. The usual
key-on run is a memory session with repair followed by the logic sessions.

The controller ``bdf_mbist_ctrl`` sits in the block on ``clk``. Each memory is placed by
the integrator inside a collar, ``bdf_mbist_collar``, which is RTL of this IP but sits in
the CUT beside its memory, clocked by the gated clock of the memory's domain. The block
broadcasts one operation per ``clk`` cycle to every collar on a command bus. Each collar
forms its own data, compares what it reads, counts and logs its fails, and allocates its
spares. Nothing returns to the controller during a pass. After the passes the
controller reads every collar through a daisy chain, the result chain, into a result
window per memory in the register file.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Meaning
     - Large build
     - Small build
     - Range
   * - ``NUM_MEMS``
     - memories under test, one collar each
     - 16
     - 4
     - 1 to 16
   * - ``MBIST_ADDR_WIDTH``
     - address bits of the deepest memory, width of the bus address
     - 14
     - 12
     - 4 to 16
   * - ``MEM_ADDR_WIDTH``
     - address bits of memory ``m`` in bits [5m+4:5m], 80 bits
     - see below
     - see below
     - 4 to ``MBIST_ADDR_WIDTH``
   * - ``MEM_DOMAIN``
     - clock domain of memory ``m`` in bits [3m+2:3m], 48 bits
     - see below
     - see below
     - 0 to ``NUM_DOMAINS`` - 1
   * - ``MBIST_PIPE``
     - register stages of the command bus inside the block
     - 2
     - 1
     - 1 to 4

Entries of ``MEM_ADDR_WIDTH`` and ``MEM_DOMAIN`` at or above ``NUM_MEMS`` are ignored.
At least one memory must have ``MEM_ADDR_WIDTH`` equal to ``MBIST_ADDR_WIDTH``. An entry
outside its range fails elaboration in the same way as an illegal configuration.

.. list-table::
   :header-rows: 1

   * - Build
     - ``MEM_ADDR_WIDTH`` of memories 0, 1, 2, ...
     - ``MEM_DOMAIN`` of memories 0, 1, 2, ...
   * - small
     - 12, 10, 8, 6
     - 0, 1, 0, 1
   * - large
     - 14, 12, 10, 8, 14, 12, 10, 8, 11, 9, 7, 5, 13, 6, 4, 12
     - 0, 1, 2, 3, 4, 5, 6, 7, 0, 1, 2, 3, 4, 5, 6, 7

Each collar has its own parameters, set by the integrator for its memory:

.. list-table::
   :header-rows: 1

   * - Parameter
     - Meaning
     - Range
   * - ``BUS_ADDR_WIDTH``
     - the block's ``MBIST_ADDR_WIDTH``
     - 4 to 16
   * - ``ADDR_WIDTH``
     - word address bits of the memory, the block's ``MEM_ADDR_WIDTH`` entry
     - 4 to ``BUS_ADDR_WIDTH``
   * - ``DATA_WIDTH``
     - bits per word
     - 4 to 128
   * - ``COL_MUX``
     - words per physical row
     - 1, 2, 4 or 8
   * - ``READ_LATENCY``
     - cycles from the read edge to read data
     - 1 or 2
   * - ``SPARE_ROWS``
     - spare rows of the memory
     - 0 to 4
   * - ``SPARE_COLS``
     - spare columns of the memory
     - 0 to 2

Word address ``a`` of a memory lies in physical row ``r = a >> log2(COL_MUX)`` at mux
position ``x = a mod COL_MUX``, and bit ``b`` of that word sits in physical column
``b * COL_MUX + x``. A spare row replaces one physical row (``COL_MUX`` words). A spare
column replaces one data bit position ``b`` in every word, that is the ``COL_MUX``
physical columns of that bit. ``ROW_WIDTH`` = ``ADDR_WIDTH`` - log2(``COL_MUX``).

Ports
-----

The block's memory BIST ports are all on ``clk`` and all registered.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``mbist_cmd_op``
     - out
     - 3
     - operation, see Command bus
   * - ``mbist_cmd_addr``
     - out
     - ``MBIST_ADDR_WIDTH``
     - word address of a read or write
   * - ``mbist_cmd_data``
     - out
     - 1
     - data polarity of a read or write: 0 the background, 1 its inverse
   * - ``mbist_cmd_background``
     - out
     - 2
     - data background: 0 solid, 1 checkerboard, 2 row stripe, 3 column stripe
   * - ``mbist_cmd_element``
     - out
     - 3
     - index of the algorithm element
   * - ``mbist_cmd_pass``
     - out
     - 1
     - 0 test pass, 1 verify pass
   * - ``mbist_cmd_repair``
     - out
     - 1
     - 1 in a test pass with repair
   * - ``mbist_mem_sel``
     - out
     - ``NUM_MEMS``
     - memory set of the memory session in progress, zero at every other time
   * - ``mbist_chain_si``
     - out
     - 1
     - result chain data into collar 0
   * - ``mbist_chain_so``
     - in
     - 1
     - result chain data from collar ``NUM_MEMS`` - 1

While ``rst_n`` is low, outside memory sessions and in every cycle whose operation is
NOP, every ``mbist_cmd_*`` field is zero. A field that the operation does not use is zero
too. ``mbist_chain_si`` is zero outside chain
shifts.

The integrator connects every collar to the bus, bit ``m`` of ``mbist_mem_sel`` to the
``sel`` input of collar ``m``, ``cut_test_mode`` to every collar's ``test_en``, the
block's ``rst_n`` (the cold reset, never the CUT's functional reset) to every collar's
``rst_n``, and ``cut_clk[MEM_DOMAIN[m]]`` to collar ``m``'s ``clk``. The chain runs from
``mbist_chain_si`` into collar 0, from the ``chain_so`` of collar ``m`` into the
``chain_si`` of collar ``m`` + 1, and from collar ``NUM_MEMS`` - 1 back to
``mbist_chain_so``.

.. list-table:: Collar ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - the memory's domain clock, the cold reset
   * - ``test_en``
     - in
     - 1
     - ``cut_test_mode``
   * - ``sel``
     - in
     - 1
     - this memory's bit of ``mbist_mem_sel``
   * - ``cmd_op``, ``cmd_addr``, ``cmd_data``, ``cmd_background``, ``cmd_element``, ``cmd_pass``, ``cmd_repair``
     - in
     - as the bus
     - command bus
   * - ``chain_si``, ``chain_so``
     - in, out
     - 1
     - result chain
   * - ``func_ce``, ``func_we``, ``func_addr``, ``func_wdata``
     - in
     - 1, 1, ``ADDR_WIDTH``, ``DATA_WIDTH``
     - the CUT logic's memory port
   * - ``func_rdata``
     - out
     - ``DATA_WIDTH``
     - read data toward the CUT logic
   * - ``mem_ce``, ``mem_we``, ``mem_addr``, ``mem_wdata``
     - out
     - 1, 1, ``ADDR_WIDTH``, ``DATA_WIDTH``
     - the memory's port
   * - ``mem_rdata``
     - in
     - ``DATA_WIDTH``
     - the memory's read data
   * - ``mem_row_repair_en``, ``mem_row_repair_addr``
     - out
     - max(1, ``SPARE_ROWS``), max(1, ``SPARE_ROWS``) * ``ROW_WIDTH``
     - spare row ``i`` replaces row ``mem_row_repair_addr[i]`` while its enable is high
   * - ``mem_col_repair_en``, ``mem_col_repair_bit``
     - out
     - max(1, ``SPARE_COLS``), max(1, ``SPARE_COLS``) * 7
     - spare column ``j`` replaces bit ``mem_col_repair_bit[j]`` while its enable is high

The memory is a synchronous single-port SRAM. At a rising edge of its clock with
``mem_ce`` high it writes ``mem_wdata`` when ``mem_we`` is high and reads otherwise. Read
data appears ``READ_LATENCY`` edges after the read edge (just after the read edge for 1,
one edge later for 2) and holds until the next read's data. A read at the edge after a
write to the same address returns the new data. The repair outputs are driven from the
collar's applied repair register at every time, in mission mode too.

While ``test_en`` is low the collar connects the functional port to the memory and
``mem_rdata`` to ``func_rdata``. While ``test_en`` is high it disconnects the functional
port, drives ``func_rdata`` to zero, and drives ``mem_ce`` only for its own reads and
writes in a memory session that selects it. In a logic session no collar is selected,
so every memory is deselected and never an X source.

Command bus
-----------

.. list-table::
   :header-rows: 1

   * - ``mbist_cmd_op``
     - Operation
     - Fields used
     - What a collar does
   * - 0
     - NOP
     -
     - nothing
   * - 1
     - WRITE
     - addr, data, background, element, pass, repair
     - writes the background word of ``addr``, inverted when ``data`` is 1
   * - 2
     - READ
     - addr, data, background, element, pass, repair
     - reads ``addr`` and compares it with the background word, inverted when ``data`` is 1
   * - 3
     - PASS_START
     - pass, repair
     - starts a test or verify pass
   * - 4
     - PASS_END
     - pass, repair
     - ends the pass, see Repair
   * - 5
     - CAPTURE
     -
     - loads its chain segment from its registers
   * - 6
     - SHIFT
     -
     - shifts its chain segment by one bit
   * - 7
     - UPDATE
     -
     - loads its repair registers from its chain segment

An operation on the bus ports in the cycle after edge ``k`` is taken into every collar's
command register at edge ``k + 1``, together with ``sel``. A collar performs WRITE, READ,
PASS_START, PASS_END, CAPTURE and UPDATE only when ``test_en`` and its registered ``sel``
are high, and SHIFT whenever ``test_en`` is high. It performs a WRITE or READ only when
``addr`` is below its depth ``2^ADDR_WIDTH``, so a shallower memory idles while the
controller sweeps the addresses of a deeper one. Every effect of a READ (its compare, fail
count, fail log and spare allocation) is complete by edge ``k + 8``.

The background bit of bit ``b`` at address ``a`` (row ``r``, physical column ``c``) is
0 for solid, ``(r + c) mod 2`` for checkerboard, ``r mod 2`` for row stripe and
``c mod 2`` for column stripe. A WRITE writes every bit as its background bit XOR
``data``, and a READ expects the same value. Bit ``b`` of the compare result is 1 when
the bit read differs from the bit expected. A READ whose compare result is not zero is a
fail.

Algorithms
----------

The session's algorithm runs once for each background of its background set, in the
order solid, checkerboard, row stripe, column stripe. Each run is the list of elements
below. An element sweeps the addresses 0 to ``D`` - 1 upwards (⇑, and ⇕ in this
implementation) or ``D`` - 1 to 0 downwards (⇓), where ``D`` = 2^``max(MEM_ADDR_WIDTH)``
over the memories of the session's set, and performs its operations in order at each
address before moving on. ``w0`` and ``r0`` have ``data`` 0, and ``w1`` and ``r1`` have
``data`` 1. The element index on the bus counts from 0 in the order given.

.. list-table::
   :header-rows: 1

   * - Code
     - Algorithm
     - Elements
     - Operations per address ``K``
   * - 0
     - MATS+
     - ⇕(w0); ⇑(r0, w1); ⇓(r1, w0)
     - 5
   * - 1
     - March C-
     - ⇕(w0); ⇑(r0, w1); ⇑(r1, w0); ⇓(r0, w1); ⇓(r1, w0); ⇕(r0)
     - 10
   * - 2
     - March SS
     - ⇕(w0); ⇑(r0, r0, w0, r0, w1); ⇑(r1, r1, w1, r1, w0); ⇓(r0, r0, w0, r0, w1); ⇓(r1, r1, w1, r1, w0); ⇕(r0)
     - 22

With ``B`` backgrounds selected, a pass is ``P = B * K * D`` consecutive cycles, each
with one READ or WRITE on the bus. There is no idle cycle between operations, elements
or backgrounds.

The table states which fault classes each algorithm detects in every memory and at every
background. A fault class is detected when every fault of the class gives at least one
fail. Coupling faults are claimed only between cells of different words. "Read
destructive" is the deceptive kind, where a read returns the right value and flips the
cell. A stuck row or column is a set of stuck-at faults. With a background other than
solid, MATS+ misses a rising transition in a cell whose background bit is 1, because that
cell is never read after its last write, and an address reaching two words whose
background words are complementary.

.. list-table::
   :header-rows: 1

   * - Fault class
     - MATS+
     - March C-
     - March SS
   * - stuck-at, stuck row, stuck column
     - detected
     - detected
     - detected
   * - address decoder (an address reaching no cell, another cell, or two cells)
     - detected with the solid background
     - detected
     - detected
   * - rising transition (a cell that cannot go from 0 to 1)
     - detected with the solid background
     - detected
     - detected
   * - falling transition (a cell that cannot go from 1 to 0)
     - missed
     - detected
     - detected
   * - inversion coupling (a transition of one cell inverts another)
     - not claimed
     - detected
     - detected
   * - idempotent coupling (a transition of one cell forces another to a value)
     - not claimed
     - detected
     - detected
   * - state coupling (one cell in a state forces another to a value)
     - not claimed
     - detected
     - detected
   * - deceptive read destructive
     - missed
     - missed
     - detected

Sessions
--------

A memory session has mode 3 in ``SESS_CTRL``. Its ``MBIST`` word selects the memory mode
(0 test, 1 test with repair, 2 repair load), the algorithm and the background set, and
its ``MEM_SET`` word the memories. Every other field of a memory session is ignored.

During a memory session ``cut_test_mode`` stays high, the test point enables are zero,
every ``cut_se`` is low and ``mbist_mem_sel`` holds the memory set. The run domains are
the domains of the selected memories in a test session and every domain that holds a
collar in a repair load. Each run domain pulses at every edge from ``E0`` + 2 until the
session ends, where ``E0`` is the edge at which ``cut_se`` falls. During the chain phase
of a test session every domain that holds a collar pulses too. A domain that is neither
never pulses in a memory session.

The bus carries the session's operations in the order below, with NOP in every other
cycle. The first entry of the list (PASS_START, or the first NOP of a repair load) is on
the bus in the cycle after edge ``E0`` + ``MBIST_PIPE`` + 2, and each entry follows the
previous one with exactly the NOP cycles given. ``N`` is ``NUM_MEMS``.

.. list-table::
   :header-rows: 1

   * - Session
     - Operations
   * - test
     - PASS_START(test), ``P`` reads and writes, 8 NOP, PASS_END(test), 16 NOP, chain phase
   * - test with repair
     - PASS_START(test, repair), ``P`` reads and writes, 8 NOP, PASS_END(test, repair),
       16 NOP, PASS_START(verify), ``P`` reads and writes, 8 NOP, PASS_END(verify), 16 NOP,
       chain phase
   * - chain phase
     - 4 NOP, CAPTURE, ``256 * N`` SHIFT
   * - repair load
     - 4 NOP, ``256 * N`` SHIFT, UPDATE, CAPTURE, ``256 * N`` SHIFT

The chain phase starts at the first of its 4 NOP cycles. From the edge that ends that
cycle, every domain that holds a collar pulses at every edge until the session ends. For
a last SHIFT on the bus in the cycle after edge ``k``, the last pulse of every domain is
at edge ``k`` + 8, ``mbist_mem_sel`` clears at edge ``k`` + 9 and every ``cut_se`` rises
at edge ``k`` + 10. The next session's lead-in or the exit handshake follows.

Result chain
------------

Every collar holds a 256-bit segment laid out as its result window (bit ``32w + i`` is
bit ``i`` of word ``w``), with bit 0 nearest to its ``chain_so``. A SHIFT moves every
segment one bit toward ``chain_so``: bit ``i`` takes bit ``i + 1`` and bit 255 takes
``chain_si``. ``chain_so`` is bit 0 through a lockup latch that is open while the
collar's clock is low.

For a SHIFT on the bus in the cycle after edge ``k``, ``mbist_chain_si`` carries the bit
that collar 0 takes in the cycle after edge ``k + 1``, every collar shifts at edge
``k + 2``, and the block samples ``mbist_chain_so`` at edge ``k + 2``. The ``256 * N``
bits that the block samples in one chain shift are therefore segment bits 0 to 255 of
collar ``N`` - 1, then of collar ``N`` - 2, and so on to collar 0, and it sends the
windows on ``mbist_chain_si`` in the same order (window ``N`` - 1 word 0 bit 0 first),
so after a full shift the segment of collar ``m`` holds window ``m``.

The block writes each received 32-bit word into its window at most 4 cycles after its
last bit, but only for memories in the session's set and never in the first shift of a
repair load. The windows of the other memories keep their contents.

CAPTURE loads the segment from the collar's registers: status, fail count, fail log, and
the shadow and applied repair words. Entries past ``SPARE_ROWS`` and ``SPARE_COLS``, row
field bits at or above ``ROW_WIDTH``, column field bits at or above
ceil(log2(``DATA_WIDTH``)), and the row or column field of an entry whose valid bit is
clear are captured as zero. UPDATE loads the applied and the shadow repair registers from
segment words 5 to 7, ignoring those fields, and clears the status, the fail count and
the fail log.

Repair
------

Every collar has an applied repair register, which drives the memory's repair inputs,
and a shadow repair register. Both are reset by ``rst_n`` only, never by the CUT's
functional reset, so a repair holds through the exit and in mission mode until the next
cold reset.

PASS_START of a test pass clears the fail count, the fail log and the analysis state,
and loads the shadow from the applied register. The spares that the applied register
uses count as used, and their rows and columns as covered, so a repair from an earlier
session or from a repair load is kept. PASS_START of a verify pass clears the verify fail
flag.

During a test pass every fail increments the fail count (saturating at 65535), and the
first fail of the pass is logged with its address, its lowest failing bit, the element
and the background. In a test pass with repair, each fail then goes through the
allocation rule, which writes the shadow only, so the memory runs the whole pass with the
applied repair in place. During a verify pass a fail sets the verify fail flag and
nothing else.

PASS_END of a test pass with repair resolves the pending fails, copies the shadow to the
applied register, and sets the status. PASS_END of a test pass without repair sets the
status only. PASS_END of a verify pass turns a status of passed or repaired into failed
after repair when the verify fail flag is set.

.. list-table::
   :header-rows: 1

   * - Status
     - Meaning
     - Set by
   * - 0
     - not tested
     - reset, UPDATE
   * - 1
     - passed
     - PASS_END(test) with a fail count of zero
   * - 2
     - repaired
     - PASS_END(test, repair) with fails and no overflow
   * - 3
     - unrepairable
     - PASS_END(test, repair) after an overflow
   * - 4
     - failed after repair
     - PASS_END(verify) with the verify fail flag set, from 1 or 2
   * - 5
     - failed
     - PASS_END(test) without repair with fails

Allocation rule
~~~~~~~~~~~~~~~

The analysis takes one fail per cycle, and each fail sees every allocation of the fails
before it. It holds the spare rows and columns already used, and a table of
``SPARE_ROWS * (SPARE_COLS + 1)`` pending entries, each a row and a set of failing bits.
``rows_left`` and ``cols_left`` are the spare rows and columns not yet used. New spares
are taken lowest index first and new pending entries go into the lowest free slot. For a
fail in row ``r`` with compare result ``f``:

1. If row ``r`` is covered by a spare row, nothing changes.
2. ``u`` is ``f`` without the bits covered by spare columns. If ``u`` is zero, nothing
   changes.
3. ``w`` is ``u`` merged with the bits of the pending entry of row ``r``, if there is one.
4. Row must-repair: if ``w`` has more bits than ``cols_left``, row ``r`` takes a spare
   row and its pending entry is freed. Without a spare row left this is an overflow.
5. Column must-repair: otherwise, a bit ``b`` of ``w`` must take a column when one plus
   the number of pending entries of other rows that hold ``b`` is more than
   ``rows_left``. If there are such bits and no more of them than ``cols_left``, each
   takes a spare column, lowest bit first, and leaves ``w`` and every pending entry.
   Step 4 leaves ``w`` no more bits than ``cols_left``, so there are always enough.
   Entries left without bits are freed at once, the entry of row ``r`` included.
6. Pending: if ``w`` still has bits, it becomes the pending entry of row ``r``, in the
   entry it already had or in a new one. Without a free entry this is an overflow.

After an overflow the analysis makes no further change in that pass, the end-of-pass
resolution included, and the columns already taken for the same fail are kept. UPDATE
clears the pending table and the overflow. At PASS_END of a test pass with repair, the pending entries
are resolved one at a time in slot order: an entry whose row is now covered or whose bits
are all covered by columns is dropped, otherwise its row takes a spare row if one is
left, otherwise its uncovered bits take spare columns, lowest first, if enough are left,
and otherwise this is an overflow.

The rule was compared with an optimal allocation on a memory of 8 rows of 8 bits, with
the fails presented in address order, one per failing row with all its bits. It finds a
repair whenever one exists for every map of up to 5 failing cells at one spare row and
one spare column, and at all three mixes below for every map of up to 4 whole failing
rows and columns with up to 2 further failing cells. No repairable map overflows during
the pass. Every shortfall comes from the end-of-pass resolution, which gives the spare
rows to pending entries in slot order.

.. list-table::
   :header-rows: 1

   * - Spares (rows, columns)
     - Repairable maps of up to 5 cells missed
     - Smallest case missed
   * - 1, 1
     - none
     -
   * - 1, 2
     - 423,360 of 3,952,432 (10.7%)
     - row 0 fails in bit 0, row 1 in bits 1 and 2, row 2 in bit 3: the row goes to row 0
       and the columns to bits 1 and 2, where row 1 with columns 0 and 3 would repair it
   * - 2, 1
     - 454,720 of 3,952,432 (11.5%)
     - rows 0 and 1 fail in bit 0, row 2 in bit 1, row 3 in bit 2: the rows go to rows 0
       and 1, where column 0 with rows 2 and 3 would repair it

Memory registers
----------------

Memory ``m`` has a result window of 8 words at 0x6000 + 0x20 * ``m``. Windows past
``NUM_MEMS`` are unmapped. Words 0 to 4 are read-only. Words 5 to 7 are RW while idle and
are the source of a repair load. Every word resets to zero. When START passes the
configuration check, words 0 and 1 of every window are cleared, and words 2 to 7 keep
their values.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x00
     - ``MEM_STATUS``
     - [2:0] status, [31:16] fail count of the test pass
   * - 0x04
     - ``MEM_FIRST_FAIL``
     - [15:0] address, [22:16] lowest failing bit, [26:24] element, [29:28] background, [31] a fail was logged
   * - 0x08, 0x0C, 0x10
     - ``SHADOW_ROWS_LO``, ``_HI``, ``SHADOW_COLS``
     - shadow repair word
   * - 0x14, 0x18, 0x1C
     - ``APPLIED_ROWS_LO``, ``_HI``, ``APPLIED_COLS``
     - applied repair word

A repair word is three registers: ``ROWS_LO`` holds spare rows 0 and 1 in [15:0] and
[31:16], ``ROWS_HI`` spare rows 2 and 3, and ``COLS`` the bit replaced by spare column
0 in [6:0] and by spare column 1 in [14:8], the row valid bits in [19:16] and the column
valid bits in [21:20].

A memory session's result record gets ``RES_STATUS`` bit 0 when it ends, bit 2 when it
is aborted, bit 1 when a memory of its set ends with status 3, 4 or 5, and bit 3 when a
memory of its set ends repaired. Bits 1 and 3 come from the status words that the
session's chain shift writes, so an abort before that shift leaves them zero. Its other fields stay zero. At the end of the session
``STICKY.fail`` is set with bit 1, and ``STICKY`` bit 6 with bit 3.

A repair load writes the applied and shadow registers of every selected collar from words
5 to 7 of its window, and the second chain shift then reads the collars back, so each
selected window shows status 0 with the loaded repair in both repair words.

Configuration check
-------------------

A memory session is checked in this order, and its other fields are not checked: code 5
when the memory mode is 3, code 16 when the memory set is empty or names a memory at or
above ``NUM_MEMS``, then for the two test modes code 17 when the algorithm is above 2
and code 18 when the background set is empty.

Abort, timeout and resets
-------------------------

An abort or timeout in a memory session takes effect at the next cycle, because there
are no capture pulses to protect. With the abort pending from edge ``a`` (the edge that
accepts an ABORT key write is at most 2 edges earlier), the controller starts no new
operation from edge ``a`` + 1, and the operations already in the ``MBIST_PIPE`` bus stages
still reach the collars, so the bus carries NOP from the cycle after edge ``a`` +
``MBIST_PIPE`` on. The last pulse of every domain is at edge ``a`` + ``MBIST_PIPE`` + 8,
``mbist_mem_sel`` clears at the next edge and every ``cut_se`` rises one edge later. The exit handshake follows. The memory contents are then undefined, every applied
repair register holds the last value that a PASS_END or UPDATE on the bus gave it, and
window words written before the abort keep their new values. The session gets
``RES_STATUS`` bit 2 and ``STICKY`` says why, as for a logic session. An abort that becomes
pending after the session's last SHIFT is on the bus but before the session ends still
gives bit 2, with every window written.

A timeout becomes pending at the edge given under Abort. A TAP reset of a run started
through the TAP is pending at most 4 edges after ``trst_n`` falls or after the rising
edge of ``tck`` that enters Test-Logic-Reset.

``rst_n`` ends a memory session at once. ``cut_test_mode`` falls, so every collar
reconnects its memory to the functional port, and every collar register including the
applied repair is cleared. ``trst_n`` and a TAP reset abort a run started through the TAP
as above.

Timing
------

The bus and chain ports are single-cycle paths between ``clk`` and the collars' gated
domain clocks. Every collar register that takes the bus, ``chain_si``, ``sel`` or
``test_en`` samples one ``clk`` period after the block drives it, and the block samples
``mbist_chain_so`` at the edge at which the collars shift. The 15.6 ns period is shared
out as below, and the block's and the collar's constraints give the matching delays.

.. list-table::
   :header-rows: 1

   * - Path
     - Block
     - Wiring and clock skew
     - Collar
   * - bus, ``sel``, ``test_en``, ``chain_si``
     - clock to port at most 6.0 ns (output delay 9.6 ns maximum, 0 ns minimum)
     - at most 3.6 ns
     - port to register at most 6.0 ns (input delay 9.6 ns maximum, -1.5 ns minimum)
   * - ``chain_so``
     - port to register at most 2.2 ns (input delay 13.4 ns maximum, 0.5 ns minimum)
     - at most 3.6 ns
     - falling clock edge to port at most 2.0 ns through the lockup latch (output delay 5.8 ns maximum, -2.5 ns minimum)

The clock of a memory domain may be delayed against ``clk`` at the block by at most
2.0 ns either way, and the integrator must meet that bound inside the 3.6 ns of each
path. The collar's minimum input delay of -1.5 ns is the block's earliest change (0.5 ns
with the wire) less a collar clock 2.0 ns late, so the collar is checked for hold against
the late clock. Its minimum output delay of -2.5 ns keeps ``chain_so`` for those 0.5 ns
at the block or the next collar against a collar clock 2.0 ns early. ``test_en`` changes
only at a ``clk`` edge at which no domain clock pulses (see Test entry and Exit
handshake), so its hold is checked against the collar clock edge one cycle earlier. Use
``MBIST_PIPE`` stages to cross a large die.

Packetized streaming scan
=========================

In stream mode the tester reaches the block's channels through a narrow packetized bus
instead of ``chan_in`` and ``chan_out``. The bus runs through every die of a package in
series, one node per die, so several dies take top-up patterns and send raw unloads at
once from a few pins. Only top-up and diagnostic re-run sessions use the bus. BIST and
memory sessions run as in pin mode. ``STREAM_CTRL`` selects the channel source for the
whole run, and pin mode is the reset value.

In stream mode ``chan_in`` is ignored and ``chan_out`` and ``chan_strobe`` stay low. Each
event that takes a channel word in a top-up session takes the next word of a receive
FIFO instead, and each raw unload bit of a re-run goes into a transmit FIFO. The node on
``ssn_clk`` fills the receive FIFO from its field of the bus and empties the transmit
FIFO into it.

Clock, parameter and ports
--------------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Meaning
     - Large build
     - Small build
     - Range
   * - ``SSN_WIDTH``
     - bus lanes
     - 8
     - 8
     - 1 to 32

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Description
   * - ``ssn_clk``
     - in
     - 1
     -
     - bus clock from the tester, 64 MHz
   * - ``ssn_data_in``
     - in
     - ``SSN_WIDTH``
     - ``ssn_clk``
     - bus from the tester or the previous die, sampled at the rising edge
   * - ``ssn_data_out``
     - out
     - ``SSN_WIDTH``
     - ``ssn_clk``
     - bus to the next die or the tester, changes at the falling edge

In stream mode ``ssn_clk`` must have the frequency of ``clk`` and come from the same
reference, at any phase, so the two never drift apart. The block treats the two clocks
as asynchronous. The node's control logic is reset by ``rst_n`` through its own reset
synchronizer on ``ssn_clk``, so ``ssn_clk`` must run for two cycles after ``rst_n``
rises before the node can be enabled. In pin mode ``ssn_clk`` may be stopped.

Registers
---------

The stream registers form a window of their own at 0x7000, reached by SIB 8 of the TAP
network. ``PARAM4`` [29:24] holds ``SSN_WIDTH``. Every write is refused while the block
is busy, as for any register.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x7000
     - ``STREAM_CTRL``
     - RW
     - 0
     - [0] channel source (0 pins, 1 stream), [1] node enable
   * - 0x7004
     - ``STREAM_NODE``
     - RW
     - 0
     - [0] receive enable, [1] transmit enable, [15:8] ``PACKET_CYCLES`` - 1, [28:16] ``FIELD_OFFSET``
   * - 0x7008
     - ``STREAM_STATUS``
     - RO
     - 0
     - [0] overrun, [1] in step, [2] node enabled on the ``ssn_clk`` side
   * - 0x700C
     - ``STREAM_RX_COUNT``
     - RO
     - 0
     - [23:0] words taken from the receive FIFO since the last accepted START
   * - 0x7010
     - ``STREAM_TX_COUNT``
     - RO
     - 0
     - [23:0] words put into the transmit FIFO since the last accepted START

A write to ``STREAM_NODE`` while ``STREAM_CTRL`` [1] is set is refused with ``PSLVERR``
(the bridge's error flag) and changes nothing, so the node's fields are stable whenever
the node runs and always match what it runs. ``STICKY`` bit 7 is the stream error, set at
the edge after the overrun flag rises on the ``clk`` side, and ``IRQ_EN`` [7] enables it.
``ERROR_INFO`` [14:12] holds the abort source, where 4 is a stream error. The status
bits cross from ``ssn_clk`` through two-flop synchronizers, so they follow the node
within 4 ``clk`` cycles.

Packets
-------

The bus carries a continuous sequence of packets of ``PACKET_CYCLES`` bus cycles each,
with no gap between them. Bit ``b`` of a packet is on lane ``b mod SSN_WIDTH`` in the
packet's cycle ``floor(b / SSN_WIDTH)``. With ``C`` = ``NUM_CHANNELS``, an enabled node
owns one field of every packet, starting at bit ``FIELD_OFFSET``:

.. list-table::
   :header-rows: 1

   * - Part
     - Present when
     - Bits
     - Contents
   * - in part
     - receive enable is set
     - ``FIELD_OFFSET`` to ``FIELD_OFFSET + C``
     - valid bit first, then channel 0 to ``C`` - 1
   * - out part
     - transmit enable is set
     - ``O`` to ``O + C``, where ``O`` is ``FIELD_OFFSET + C + 1`` with receive enabled and ``FIELD_OFFSET`` otherwise
     - valid bit first, then channel 0 to ``C`` - 1

The field must end inside the packet, ``FIELD_OFFSET`` + ``F`` <= ``PACKET_CYCLES`` *
``SSN_WIDTH`` with ``F`` the bits of the enabled parts. Several dies share a packet at
different offsets, and the tester places them. A packet is as short as one bus cycle, and
the node takes one word and gives one word per packet at every ``PACKET_CYCLES`` that
holds its field.

An in part with its valid bit set carries one channel word for this die, which the node
writes into the receive FIFO. Channel ``k`` of the word is used exactly as ``chan_in[k]``
would be. With the valid bit clear the packet carries nothing for this die, which is how
the tester paces each die. The node fills its out part with the oldest word of the
transmit FIFO and the valid bit set, or with zeros when that FIFO is empty. The tester
captures the output stream, and the valid bits say which out parts are data, in order.

Node timing
-----------

Every lane passes through the node with a delay of exactly 2 bus cycles: a bit sampled at
rising edge ``e`` of ``ssn_clk`` leaves on ``ssn_data_out`` at the falling edge after edge
``e`` + 1, so the next node samples it at edge ``e`` + 2. The node replaces only the bits
of its out part. The pass-through registers are plain data flops outside every reset, so
a node that is in reset, disabled or out of step still forwards every cycle at that delay.
Note that ``ssn_data_out`` is unknown in simulation until two cycles of ``ssn_clk`` have
passed after power-up.

.. list-table::
   :header-rows: 1

   * - Event
     - ``ssn_clk`` edge
   * - a received word is written into the receive FIFO
     - ``s`` + 1, where ``s`` samples the last bit of the in part
   * - the word reaches the block
     - it can be taken at any ``clk`` edge at least 4 ``clk`` cycles after its write edge
   * - the node takes the word for a packet's out part from the transmit FIFO
     - the edge that samples cycle 0 of the packet
   * - a word put into the transmit FIFO at a ``clk`` edge can be taken
     - at any ``ssn_clk`` edge at least 4 cycles later

Sync
----

A node finds packet 0 by a sync cycle. Once enabled and not in step it passes the bus
through and waits for the first cycle that it samples with lane 0 high. The cycle it
samples next is cycle 0 of packet 0, and the node is in step from then on
(``STREAM_STATUS`` [1]). A node stays in step until it is disabled or reset, and while
it is in step a lane-0 bit is data.

To start a stream you enable every node of it, wait until each shows ``STREAM_STATUS``
[2] (or at least 8 ``ssn_clk`` cycles after the last enable write completes), holding
every lane low from before the first enable, and then send one sync cycle with lane 0
high. Packet 0 follows in the next cycle. Each node sees the sync at its own delay, so a
field offset means the same in every die whatever the nodes ahead of it. A node that
loses step, after a reset or a disable, can only be brought back by disabling every
node of the stream and syncing them all again.

FIFOs
-----

The receive FIFO (``ssn_clk`` to ``clk``) holds 32 words and the transmit FIFO
(``clk`` to ``ssn_clk``) holds 8. Both pass gray-coded pointers through two-flop
synchronizers and keep their words in flops.

A FIFO is emptied from its read side. The read side raises an empty request, which
crosses to the write side. From the edge at which the write side sees it, every word
offered to the write side is dropped without an overrun, and the write side answers.
When the answer has crossed back, the read side moves its read pointer to the write
pointer that it has received and drops the request, and the write side takes words again
once it sees the request low. The FIFO reads as empty on its read side from the request
until the answer has fallen again. Every word written before the write side saw the
request is therefore emptied, and no word offered after it sees the request low is lost.
The emptying takes at most 12 cycles of the slower clock while both clocks run.

An accepted START empties the receive FIFO, so words left from an aborted run or sent
after a run ended never reach the next run. The tester sends the first word of a run no
earlier than 32 cycles after START. Clearing the node enable empties both FIFOs.

Overrun
-------

A word that reaches the write side of the receive FIFO while the write side sees it full
is dropped, and the node sets its sticky overrun flag (``STREAM_STATUS`` [0]). The flag
crosses to ``clk``, sets ``STICKY`` bit 7, and aborts a run in stream mode with abort
source 4. The abort takes effect as any other abort below. Clearing the node enable
clears the flag. In pin mode the flag sets ``STICKY`` bit 7 and aborts nothing.

Flow control and the pattern timeline
-------------------------------------

While the receive FIFO holds each word when the block asks for it, a stream run follows
the pin-mode timeline cycle for cycle, with the differences of the next section, and
the pattern period and every capture edge are those of pin mode.

In a top-up session each edge that takes a channel word in pin mode takes the next word
of the receive FIFO: each slice edge ``P(t) - H`` of a load and each INIT edge of a
capture window or lead-in. When the FIFO has no word for such an edge, the event waits:

.. list-table::
   :header-rows: 1

   * - Event that waits
     - What happens
   * - slice edge of load slice ``t``
     - the shift period stretches before the slice is presented: the slice edge, shift pulse ``t`` and everything after them move later by the cycles waited, and no pulse and no slice edge happens meanwhile
   * - INIT word ``i``
     - the step waits with the ring held; the INIT steps that follow come one per cycle as words arrive
   * - SE_PRE, capture slots, SE_POST
     - never wait: each keeps its edge from ``W0``, so every launch-to-capture interval stays one ``clk`` period
   * - slice 0 of the next load
     - is presented at the later of its pin-mode edge ``W0 + WN - H`` and the second edge after the last INIT step, and then takes its own word

A raw unload in stream mode feeds zeros into the head of each group instead of
``chan_in`` and takes no word. At edge ``E(t)`` + 1 it puts stream bit ``t`` of every
group into the transmit FIFO as one word, bit ``g`` from group ``g`` and zero for a
channel without a group. Before edge ``E(t)`` it waits while the transmit FIFO has no free
entry for bit ``t``, and the period stretches as a load's does. ``STREAM_RX_COUNT`` and
``STREAM_TX_COUNT`` count the words taken and put.

.. list-table::
   :header-rows: 1

   * - Event
     - Pin mode
     - Stream mode
   * - load slice ``t`` of a top-up session
     - ``chan_in`` sampled at ``P(t) - H``, ``chan_strobe`` high in the cycle before
     - next receive word taken at ``P(t) - H``, waits for a word
   * - INIT word ``i``
     - ``chan_in`` sampled at its edge
     - next receive word taken at its edge, waits for a word
   * - raw unload bit ``t``
     - ``chan_out`` holds it from ``E(t)``, ``chan_in`` sampled at ``E(t) + 1``
     - put into the transmit FIFO at ``E(t) + 1``, waits for a free entry; zeros enter the group heads
   * - ``chan_strobe``, ``chan_out``
     - as in pin mode
     - low

Stream run timing
-----------------

The tester must know the edge at which the block takes each word, so every stream run
follows an exact timeline from the start of the run at ``S`` + 1 (Access behaviour). A
stream run that passes the configuration check begins its test entry (every clock gate
closes) at edge ``S`` + 1 + 64 * (``NUM_SESSIONS`` + 1), however long the check took. In
a stream run the lead-in of a top-up session is 32 * ``PACKET_CYCLES`` cycles longer than
in pin mode, and its INIT steps and everything after them come that much later, so that
the tester can fill the receive FIFO before the first INIT step.

Every session of a stream run has a lead-in start ``LS`` and an end edge ``Z``. The
lead-in of session 0 starts 7 edges after test entry begins, and the lead-in of every
later session starts 7 edges after the end of the session before it. A re-run session
adds its fast-forward ``F`` in front of its lead-in. A memory session has no lead-in,
and its ``cut_se`` falls at its ``LS``. Within a session the pattern timeline applies unchanged: the loads follow
shift pulse 0 of load 0 at the pattern period, each window's INIT edges stand at their
offsets from ``W0``, and the raw unloads of a re-run follow Raw unload timing. ``E`` is the
last shift pulse of a logic session: shift pulse ``L`` - 1 of the filler load in a BIST or
top-up session, and the last pulse ``P_u(U - 1)`` of the raw unload of pattern ``p1`` - 1
in a re-run session. ``q`` and ``R`` are those of the target session as in Diagnostic
re-run, ``PC`` is ``PACKET_CYCLES``, and ``WN`` and ``INIT_eff`` are those of the
session.

.. list-table::
   :header-rows: 1

   * - Event
     - Edge in a stream run
   * - test entry begins (every gate enable falls, last mission pulse of ``cut_clk``)
     - ``T0`` = ``S`` + 1 + 64 * (``NUM_SESSIONS`` + 1)
   * - lead-in start ``LS`` of session 0
     - ``T0`` + 7, plus ``F`` for a re-run session
   * - lead-in start ``LS`` of a later session
     - ``Z`` + 7 of the session before, plus ``F`` for a re-run session
   * - fast-forward ``F`` of a re-run session
     - 25 + ``q`` * ``L`` cycles, plus 24 when ``R`` is non-zero
   * - shift pulse 0 of load 0, BIST and re-run session
     - ``LS`` + ``DIV`` + ``H`` + ``WN`` + 1
   * - shift pulse 0 of load 0, top-up session
     - ``LS`` + ``DIV`` + ``H`` + ``WN`` + 1 + 32 * ``PC``
   * - first INIT edge of a top-up session (ring cleared, INIT word 0 taken)
     - ``LS`` + ``DIV`` + ``WN`` - ``INIT_eff`` + 32 * ``PC``, and INIT word ``i`` one edge later per word
   * - end ``Z`` of a BIST, top-up or re-run session (its tail is ``DIV`` + 5 cycles from ``E``)
     - ``E`` + ``DIV`` + 5
   * - ``cut_se`` falls (``E0``) in a memory session
     - ``LS``
   * - end ``Z`` of a memory session
     - the edge at which every ``cut_se`` rises, given in Memory BIST with repair, plus 1
   * - stop of the exit handshake (every ``cut_se`` low)
     - ``Z`` + 1 of the last session

The lead-in of a BIST or re-run session therefore lasts ``DIV`` + ``H`` + ``WN`` + 1
cycles from ``LS`` to the first shift pulse, and that of a top-up session 32 * ``PC``
cycles more. A re-run session keeps to this timeline only while its raw unloads do not
wait for the transmit FIFO. A wait moves every later edge of the run, which is why a
top-up session after a re-run session with ``PC`` > ``DIV`` is refused.

The configuration check of a stream run takes 5 cycles for each BIST or memory session,
9 for each top-up session and 23 for each re-run session, so it always ends long before
``T0``.

The bandwidth rule below lets a tester meet every word in time. Let ``T_k`` be the edge at
which the block takes word ``k`` of the run in this timeline, counting every word of every
top-up session of the run in order, and let ``w_k`` be the ``ssn_clk`` edge at which the
node writes word ``k`` into the receive FIFO, counted in ``clk`` cycles like ``S`` (the
tester knows it to within one cycle, because the clocks share a reference). The tester
sends word ``k`` in the first packet after the packet of word ``k`` - 1 for which

* ``w_k`` >= ``S`` + 1 + 32, and
* ``w_k`` >= ``T_(k-24)`` + 8 when ``k`` >= 24.

With a run that passes the check, a tester on this schedule always meets ``w_k`` <=
``T_k`` - 8, so no event waits, and the receive FIFO never holds more than 28 words, so
no word overruns it. The 8 cycles on either side absorb the phase between the clocks,
the synchronizers and the tester's jitter. A tester that stops sending leaves the block
waiting, and the session timeout ends the run, so a stream run needs a non-zero
``TIMEOUT``.

Bandwidth rule
--------------

A top-up session takes ``L`` + ``INIT_eff`` words per pattern period of ``L * DIV + WN``
cycles, and the bus gives a die at most one word per packet. With ``PC`` =
``PACKET_CYCLES``, a top-up session in stream mode is accepted only if

* ``PC`` <= ``DIV``, so the bus keeps up with a load;
* ``PC`` * (``L`` + ``INIT_eff`` + 2) <= ``L * DIV + WN``, so the bus keeps up over a
  pattern period with two packets to spare;
* ``INIT_eff`` <= 16, so the INIT words of a window can wait in the receive FIFO beside
  the 8 words of margin.

A raw unload puts one word per shift period. A re-run session with ``PC`` > ``DIV`` is
accepted but waits on the transmit FIFO, which moves everything after it, so a top-up
session that follows such a re-run in the same stream run is refused by the same code.

With 8 lanes, the in parts of a large and a small die (17 and 3 bits) fit one packet of
3 bus cycles, which serves both at ``DIV`` 4 and 8. ``DIV`` 2 on a large die needs
``PC`` = 2 (at least 9 lanes for its in part alone) with a capture window (``WN``) of at
least 12 cycles, and ``PC`` = 1 (at least 17 lanes) with a shorter one.

Configuration check
-------------------

In stream mode START also checks the following. Codes 19 to 21 are global and are
checked after code 4. Code 22 or 23 and then code 24 are checked after a session's other
codes.

.. list-table::
   :header-rows: 1

   * - Code
     - Check, stream mode only
   * - 19
     - ``TIMEOUT`` is zero
   * - 20
     - the overrun flag is set
   * - 21
     - the node is enabled and its field passes the end of the packet
   * - 22
     - top-up session: the node or its receive part is off
   * - 23
     - re-run session: the node or its transmit part is off
   * - 24
     - top-up session: the bandwidth rule is broken, or an earlier re-run session of the run has ``PC`` > ``DIV``

The check uses no divider, so it may take several cycles per session. It always ends
before the test entry edge of a stream run.

Abort in stream mode
--------------------

A pending abort (ABORT key, timeout, TAP reset of a TAP-started run, or stream error) ends a
stream wait only where no capture pulse is in progress. With ``A`` the edge at which the
abort becomes pending (for a stream error, the edge that sets ``STICKY`` bit 7) and ``Z``
the end of the session as in Stream run timing:

.. list-table::
   :header-rows: 1

   * - The abort meets
     - Effect
   * - a load of a top-up session waiting for a word, slice 0 included
     - at once: ``Z`` = ``A`` + 2, and every ``cut_se`` falls (stop of the exit handshake) at ``A`` + 3
   * - a raw unload waiting for a free transmit entry
     - at once, as a load wait
   * - an INIT step waiting in the lead-in
     - at once, as a load wait
   * - an INIT step waiting inside a capture window
     - after the window's capture slots and ``SE_POST``: with ``Q`` = ``W0`` + ``SE_PRE`` + ``NSLOT`` + ``SE_POST``, ``Z`` = ``Q`` + 1 and the stop is at ``Q`` + 2, or at once as a load wait when the abort becomes pending after edge ``Q`` - 1 and the step still waits
   * - no wait
     - at the next pattern boundary, as in pin mode

The INIT steps overlap the capture slots, so an abort that meets an INIT wait lets the
window's capture pulses and its ``SE_POST`` cycles complete, also when the wait lasts past
the slice 0 edge of pin mode. A load interrupted by an abort neither captures nor closes an
interval. The session gets ``RES_STATUS`` bit 2 in every case, also when the interrupted
load is the filler load. An abort while a passed stream run waits for its test entry edge
ends the run as an abort during the configuration check does, without entering test mode.
The edge rule of Abort decides the last edges of that wait, with ``E`` = ``T0``.

Resets and the stream
---------------------

While ``rst_n`` is low the node keeps forwarding the bus at its fixed delay and loses
step, and the dies before and after it are not disturbed. After the reset the node is
disabled, both FIFOs are empty, and the node needs a new enable and a sync of the whole
stream. ``trst_n`` and a TAP reset do not touch the node or the stream registers.

.. list-table::
   :header-rows: 1

   * - What meets the stream
     - Outcome
   * - write to ``STREAM_NODE`` while the node is enabled
     - refused, nothing changes
   * - write to any stream register while busy
     - refused, except that reads are always answered
   * - clearing the node enable while idle
     - the node leaves step, both FIFOs are emptied and the overrun flag clears
   * - START in stream mode
     - the receive FIFO is emptied; the check runs; test entry at its fixed edge
   * - a word arriving while the receive FIFO is being emptied
     - dropped without an overrun
   * - a word arriving while the receive FIFO is full
     - dropped, overrun flag set, a stream run is aborted with ``STICKY`` bits 2 and 7
   * - ABORT, timeout or TAP reset during a load or raw-unload wait
     - at once, exit handshake next
   * - ABORT, timeout or TAP reset during an INIT wait
     - after the last capture slot and ``SE_POST`` of the window
   * - ``rst_n`` of this die during a stream run of another die
     - this node forwards every cycle; the other die's run and words are unaffected
   * - ``rst_n`` of this die during its own stream run
     - the run ends as for any ``rst_n``; the node loses step and is disabled
   * - ``trst_n`` or a TAP reset during a stream run
     - the node is untouched; a TAP-started run aborts as in pin mode

Stream port timing
------------------

``ssn_data_out`` leaves from registers on the falling edge of ``ssn_clk``, which gives a
die-to-die hop half a period of hold margin against the skew between the dies' branches
of ``ssn_clk``. The constraints assume the budget below for a hop between adjacent dies,
and the block's timing constraints give the matching port delays.

.. list-table::
   :header-rows: 1

   * - Item
     - Budget
   * - ``ssn_clk`` skew between adjacent dies, either way
     - at most 2.0 ns
   * - falling edge of ``ssn_clk`` to ``ssn_data_out`` at the port
     - at most 3.0 ns, at least 0 ns
   * - die-to-die wire and pads
     - at most 0.8 ns
   * - ``ssn_data_in`` at the port before the rising edge of ``ssn_clk`` (setup)
     - at least 2.0 ns
   * - ``ssn_data_in`` at the port after the rising edge of ``ssn_clk`` (hold)
     - at least 1.0 ns

In-field test of one domain
===========================

A run has a scope. A whole-chip run, the default and the only scope of every section
above, tests every domain at once and hands the chip back through a reset of the whole
CUT. A run of one domain ``D`` tests only domain ``D`` while the car drives. ``D`` is
isolated from the rest of the chip, tested by BIST sessions with only its clock, scan
enable and chains taking part, and returned to mission mode through a reset of ``D``
alone. Every other domain keeps its clock, its state and its function. It never loses a
clock pulse, never sees scan enable, test mode or a reset from the block, and sees only
the fixed values of the isolation cells from ``D``.

Parameters
----------

Four packed tables of ``bdf_lbist_top`` tell the block how the CUT is divided. They are
integration parameters, fixed when the block is connected to its CUT.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Entry ``i``
     - Width
     - Large build
     - Small build
   * - ``CHAIN_DOMAIN``
     - domain of chain ``i``, bits [3i+2:3i]
     - 1536
     - ``i`` mod 8
     - ``i`` mod 2
   * - ``TP_CTRL_DOMAIN``
     - domain of ``cut_tp_ctrl_en[i]``, bits [3i+2:3i]
     - 768
     - ``i`` mod 8
     - ``i`` mod 2
   * - ``TP_OBS_DOMAIN``
     - domain of ``cut_tp_obs_en[i]``, bits [3i+2:3i]
     - 768
     - ``i`` mod 8
     - ``i`` mod 2
   * - ``DOMAIN_CHAIN_LEN``
     - ``L_d``, the longest chain of domain ``d``, bits [13d+12:13d]
     - 104
     - 1024 for every domain
     - 256 for both domains

Entries past ``NUM_CHAINS``, ``NUM_TP_CTRL``, ``NUM_TP_OBS`` and ``NUM_DOMAINS`` are
ignored. Elaboration fails, as for any illegal configuration, unless every used entry of
the three domain tables is below ``NUM_DOMAINS``, every ``L_d`` is from 2 to
``MAX_CHAIN_LEN``, and the largest ``L_d`` equals ``MAX_CHAIN_LEN``. ``L_d`` must be at
least the length of every chain of domain ``d``, which the block cannot check.

The shipped file lists set the values in the table. The block's own defaults put every
chain and test point in domain 0 and set every ``L_d`` to ``MAX_CHAIN_LEN``, which is
legal for any sizes. With the defaults, a run of any domain other than 0 masks every
chain and compacts nothing.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Description
   * - ``cut_domain_test``
     - out
     - ``NUM_DOMAINS``
     - clk
     - test mode of each domain: X blocking, functional reset held off, memory collars in test. Equal to ``cut_test_mode`` on every bit in a whole-chip run and while idle. In a run of ``D`` only bit ``D`` rises, and ``cut_test_mode`` stays low.
   * - ``cut_iso``
     - out
     - ``NUM_DOMAINS``
     - clk
     - isolation of each domain, high only in a run of that domain
   * - ``rst_domains``
     - out
     - ``NUM_DOMAINS``
     - clk
     - domains that ``rst_req`` asks to reset: all ones while idle and in a whole-chip run, only bit ``D`` in a run of ``D``, from ``S`` + 1 until the edge at which the run returns to idle

While ``rst_n`` is low and after its release until a run starts, ``cut_domain_test`` and
``cut_iso`` are low and ``rst_domains`` is all ones.

A run of ``D`` that the configuration check refuses or that an abort ends in the check
also shows bit ``D`` alone on ``rst_domains`` from ``S`` + 1 until the edge at which it
returns to idle, while ``rst_req`` stays low. When ``D`` is at or above
``NUM_DOMAINS`` no bit of ``rst_domains`` is set in those cycles.

CUT-side rules
--------------

You must connect the CUT as follows for a run of one domain to be safe.

* While ``cut_iso[d]`` is high, isolation cells hold every signal that enters domain
  ``d`` from another domain at a fixed value, and every signal that leaves domain ``d``
  for another domain at the value it has while ``d`` is in functional reset.
* ``cut_domain_test[d]`` holds the functional reset of domain ``d`` off and blocks its X
  sources, as ``cut_test_mode`` does for the whole CUT. Connect it instead of
  ``cut_test_mode`` wherever a domain's own logic is concerned.
* The reset controller resets exactly the domains whose ``rst_domains`` bit is high
  when ``rst_req`` rises, holds them in reset while ``rst_ack`` is high, and releases
  them before it drops ``rst_ack``. It must keep running the other domains.
* Each memory collar takes its ``test_en`` from ``cut_domain_test`` of the memory's
  domain (``MEM_DOMAIN``).
* ``cut_iso`` switches signals that running domains capture in the next ``clk`` cycle,
  so it is a single-cycle path. The block drives it within 6.0 ns of the ``clk`` edge at
  its port. The isolation cells, the wiring and the setup of the capturing flop get the
  remaining 9.6 ns, including any delay of the capturing domain's clock against ``clk``,
  and must hold for at least 0 ns after the edge.
* The APB master must not sit in the domain under test. With ``CPU_IN_CUT`` at 1 the
  APB rules of test mode follow ``cut_test_mode``, which stays low in a run of one domain.

Registers
---------

``RUN_CFG`` (0x0024) gets two fields and ``STATUS`` (0x0028) two more. The new
``RUN_CFG`` fields are under the lock like the rest of the register.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
   * - ``RUN_CFG``
     - [8]
     - scope: 0 whole chip, 1 one domain
   * - ``RUN_CFG``
     - [14:12]
     - ``D``, the domain of a one-domain run
   * - ``STATUS``
     - [12]
     - scope of the run in progress, 0 while idle
   * - ``STATUS``
     - [15:13]
     - ``D`` of the run in progress, 0 while idle or in a whole-chip run

The TAP reaches both through SIB 0 like every global register. ``STATUS`` bit 1 is
high while any ``cut_domain_test`` bit is high, so it shows test mode in both scopes. The
isolate and close steps of the entry show sequencer state 2 (enter), and the unisolate
step of the exit shows state 8 (release).

Configuration check
-------------------

A run of one domain is checked as a whole-chip run, with the codes below added. Code 25
is checked after code 4 and before the stream codes 19 to 21. Each session of a run of
one domain is checked for codes 26, 27 and 28 in this order before any other code of the
session, and its other codes follow as for a whole-chip run. Stream mode changes none of
these rules. A refused run leaves every CUT-side output other than ``rst_domains`` unchanged,
and ``rst_domains`` behaves as stated under Ports.

.. list-table::
   :header-rows: 1

   * - Code
     - Check, run of one domain only
   * - 25
     - ``D`` is at or above ``NUM_DOMAINS``
   * - 26
     - the session is not a BIST session (a top-up session or a diagnostic re-run needs a tester, and a memory session needs the test enable of every collar on the result chain)
   * - 27
     - the session's domain set is not exactly ``{D}``
   * - 28
     - the session enables a control point ``i`` with ``TP_CTRL_DOMAIN[i]`` not ``D``, or an observe point ``i`` with ``TP_OBS_DOMAIN[i]`` not ``D``

Pattern timeline
----------------

A run of ``D`` follows the pattern timeline of a whole-chip run with ``L`` =
``L_D``. Each load has ``L_D`` shift periods, and the pattern period is ``L_D * DIV +
WN``. Shift pulses reach ``cut_clk[D]`` only, and capture pulses follow ``D``'s
program. ``cut_se[D]`` follows the rules of ``cut_se`` for a domain in the set.
``cut_si`` drives every chain as in a whole-chip run, and chains outside ``D`` ignore it
because their scan enable is low. A chain of ``D`` shorter than ``L_D`` is padded by the
rule of Loading and unloading a chain at length ``L_D``. An X slice entry at or above
``L_D`` never matches a slice.

In every unload of a run of ``D``, each chain ``c`` with ``CHAIN_DOMAIN[c]`` not ``D``
is masked before the compactor, in addition to the static and dynamic masks, because it
carries functional data of a running domain. Load 0 of each session unloads ``D``'s
functional state and is not compacted, as in every session.

Every domain ``d`` other than ``D`` keeps its clock gate enable high in every cycle from
edge ``S`` + 1 until the edge at which the run returns to idle, so ``cut_clk[d]``
follows ``clk`` throughout, and its ``cut_se``, ``cut_domain_test``, ``cut_iso`` and
``rst_domains`` bits and the enables of its test points stay low.

Entry and exit of a run of one domain
-------------------------------------

``E`` is the edge at which a whole-chip run would close its clock gates after the
configuration check. In a run of ``D`` the entry is:

.. list-table::
   :header-rows: 1

   * - Step
     - Edge
     - Outputs
   * - isolate
     - ``E``
     - ``cut_iso[D]`` high
   * - close
     - ``E + 2``
     - ``D``'s gate enable low, so the last mission pulse of ``cut_clk[D]`` is at ``E + 2``
   * - test mode
     - ``E + 3``
     - ``cut_domain_test[D]`` high, session 0's test point enables applied
   * - scan on
     - ``E + 4``
     - ``cut_se[D]`` high, session 0's lead-in follows

``D`` therefore runs two mission cycles on isolated inputs before its clock stops.
In a stream run ``E`` is ``T0`` of Stream run timing, and every step from the close on
comes two edges later than in a whole-chip stream run, so the lead-in of session 0
starts at ``E`` + 9.
After the last session's tail, or after an abort or timeout takes effect, the exit is:

.. list-table::
   :header-rows: 1

   * - Step
     - Edge
     - Outputs
   * - stop
     - ``X``
     - ``cut_se[D]`` low, ``D``'s clock already stopped
   * - request
     - ``X + 1``
     - ``rst_req`` high, ``rst_domains`` is bit ``D`` alone
   * - release
     - ``Y`` = ``e`` + 2 as in Exit handshake
     - ``cut_domain_test[D]`` low, ``D``'s gate open, ``D``'s test point enables low
   * - unisolate
     - ``Y + 2``
     - ``cut_iso[D]`` low
   * - end request
     - ``Y + 3``
     - ``rst_req`` low
   * - idle
     - ``f`` + 2 as in Exit handshake
     - busy low, ``STICKY.done`` set with fail, aborted or timeout as they apply, ``rst_domains`` all ones

``D`` is held in reset and clocked from ``Y`` on, so its functional reset takes hold
whether it resets synchronously or asynchronously, and its outputs already have their
reset values when ``cut_iso[D]`` falls. The handshake timeouts of Exit handshake apply
to both waits.

Handshake retry
---------------

A handshake timeout in a run of ``D`` leaves ``D`` stopped and isolated and every other
domain running, and in a whole-chip run leaves the chip in test. In both scopes the
ABORT key (APB or bridge) is then a retry while the block waits for ``rst_ack`` to rise
after ``STICKY`` bit 5 was set in that wait. A retry taken by the register file at edge
``K`` drops ``rst_req`` at ``K + 1``, so an APB retry's ``rst_req`` falls at the edge at
which its transfer completes (see Abort for the edge that takes an APB write).
``rst_req`` rises again at edge ``g`` + 2, where ``g`` is the first edge from ``K`` on at
which the first synchronizer flop takes ``rst_ack`` low, with ``rst_domains`` unchanged,
and the handshake timeout of that wait starts again. The exit then continues as above.
An ABORT key in that wait before the timeout, in any other exit step, or in the wait for
``rst_ack`` to fall, is ignored as before. A retry write completes without ``PSLVERR``.
``STICKY`` bit 5 stays set until software clears it after the run.

A key taken at the edge that sets ``STICKY`` bit 5, or at any later edge of the wait, is
a retry, and a key taken at an earlier edge is ignored. When the release ``Y`` of the
exit falls at ``K + 1``, the key is ignored. ``STATUS`` shows state 7 (request)
throughout a retry.

Abort, timeout and resets
-------------------------

An ABORT key, the timeout and a TAP reset of a TAP-started run act in a run of ``D`` as
in a whole-chip run, at a pattern boundary outside a capture window, and the run leaves
through the exit of ``D``. Near the end of the configuration check the edge rule of Abort
applies unchanged, with ``E`` the isolate step. An abort that ends a run of ``D`` in its
check leaves ``cut_iso`` untouched, and one that comes later lets the entry finish and
then leaves through the exit of ``D``. ``rst_n`` is part of the chip's
cold reset, so it resets every domain and ends the run at once, with every output as
listed under Clocks and resets. The lock refuses writes during a run of ``D`` exactly as
during a whole-chip run, and reads are answered as always.

Invariants
----------

The mission-mode invariant is stated per domain, in both scopes:

* ``cut_domain_test[d]`` falls only while ``rst_n`` is low, or while ``rst_ack`` and
  ``rst_domains[d]`` are both high, and then with ``cut_se[d]`` low.
* ``cut_se[d]`` is high only while ``cut_domain_test[d]`` is high.

In a run of ``D`` a fourth invariant holds: every other domain's clock gate enable is high
in every cycle from edge ``S`` + 1 until the run is idle again, and its ``cut_se``,
``cut_domain_test``, ``cut_iso``, ``rst_domains`` and test point enable bits stay low.
No X reaches the MISR, and ``D`` receives exactly its programmed pulses.

Shift throttling
================

The on-die temperature sensor and the supply monitor pace the loads of logic BIST
sessions. At throttle level 1 or 2 every shift period of a load is stretched by a
programmed number of idle cycles, at level 3 shifting holds, and a critical temperature
aborts the run. Throttling changes only when shift pulses happen. What is shifted,
captured and compacted is the same at every level, so every signature, result record and
golden is that of the unthrottled run, and every launch-to-capture interval stays one
``clk`` period. Capture windows are never stretched or held.

Parameter and ports
-------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Meaning
     - Large build
     - Small build
     - Range
   * - ``TEMP_WIDTH``
     - bits of the temperature code
     - 10
     - 10
     - 6 to 16

A ``TEMP_WIDTH`` outside its range fails elaboration as under Legal region.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Meaning
   * - ``mon_temp_code``
     - in
     - ``TEMP_WIDTH``
     - async, see below
     - latest conversion of the temperature sensor, unsigned, a higher code is a hotter die
   * - ``mon_temp_toggle``
     - in
     - 1
     - async
     - changes level once per new conversion
   * - ``mon_vdd_warn``
     - in
     - 1
     - async
     - under-voltage warning of the supply monitor, active high

The sensor may run on a clock of its own. It must set ``mon_temp_code`` no later than it
changes ``mon_temp_toggle`` and hold the code for at least 4 ``clk`` periods after the
toggle changes, and two toggle changes must be at least 8 ``clk`` periods apart. The code
bus then needs no synchronizer per bit, because the block takes it into a ``clk``
register two edges after the toggle change has been synchronized (see Event timing).
The timing constraints give the code bus a maximum delay of one ``clk`` period from its
pins to that register. ``mon_vdd_warn`` must stay at each level for at least two ``clk``
periods. ``mon_temp_toggle`` and ``mon_vdd_warn`` each pass a two-flop synchronizer.

Levels
------

The unit computes three temperature flags, a critical flag, a supply request and the
level in force in every cycle, while idle too, so you can read them before you start a
run.

* Temperature flag ``k`` (``k`` = 1 to 3) sets when the code is ``TH_k`` or more and
  clears when the code plus ``HYST`` is less than ``TH_k``. Between the two it keeps its
  value. The sum is formed one bit wider than the code, so it never wraps. The
  temperature level is the highest ``k`` whose flag is set, whatever the order of the
  thresholds, and 0 when no flag is set.
* The critical flag sets and clears in the same way against ``TH_CRIT``.
* The code is valid from the first conversion taken after ``rst_n``. It is stale while
  it is not valid, and when ``TEMP_MAX_AGE`` is non-zero, also once 1024 *
  ``TEMP_MAX_AGE`` cycles have passed since the last conversion was taken.
* The supply request is on while the synchronized warning is high and for
  ``SUPPLY_HOLD`` cycles after it falls. While it is on, the supply asks for
  ``SUPPLY_LEVEL``.
* The level in force is 3 while the critical flag is set or the code is stale, and
  otherwise the larger of the temperature level and the supply's level (0 while the
  supply request is off).

After ``rst_n`` the code reads 0, the flags are clear and the code is not valid, so the
level in force is 3 until the first conversion is taken. The flags are compared with the
thresholds only once a code is valid, so they stay clear until then whatever the
thresholds. The level of ``mon_temp_toggle`` that the first synchronizer flop takes at the
first ``clk`` edge after the block leaves reset (the third edge after ``rst_n`` rises) is
the block's starting copy of the toggle, and no code is taken for it, whether it is high
or low. Only a change taken at a later
edge counts as a conversion, so every code is taken inside the sensor's hold time.

Throttling is on when ``THR_CTRL.enable`` is set. It applies to a run when it is on at
START and the run's sessions (0 to ``SESSIONS`` - 1) hold no top-up session and no
diagnostic re-run session. The decision is made at START for the whole run. A tester
follows the block's timeline in ``clk`` cycles from START, so a stretched session ahead
of a top-up session would bring every later tester word early. In a run to which
throttling does not apply every session runs at full rate at every level, and only the
critical abort acts. With throttling off, the level is still computed and shown, and
nothing acts on it.

Event timing
------------

Let ``e0`` be the first ``clk`` edge at which the first synchronizer flop takes a new
level of ``mon_temp_toggle`` or ``mon_vdd_warn``. An input that changes well away from a
rising edge of ``clk`` (for example on the falling edge) is taken at the next rising
edge. One that changes close to a rising edge may be taken at that edge or at the next
one, so on silicon ``e0`` is uncertain by one cycle and every edge below moves with it.

.. list-table::
   :header-rows: 1

   * - Event
     - Edge
   * - synchronized toggle or warning changes
     - ``e0`` + 1
   * - code taken (``THR_STATUS`` code, valid set, age restarts)
     - ``e0`` + 2
   * - temperature flags, critical flag and stale state follow the new code
     - ``e0`` + 3
   * - level in force follows the new flags and stale state
     - ``e0`` + 4
   * - supply request on, after a rise of the warning first taken at ``e0``
     - ``e0`` + 2
   * - supply request off, after a fall of the warning first taken at ``e1``
     - ``e1`` + 2 + ``SUPPLY_HOLD``, unless the warning rises again before
   * - level in force follows the supply request
     - one edge after it changes
   * - stale state set, with ``C`` the edge that took the last code and ``TEMP_MAX_AGE`` non-zero
     - ``C`` + 1024 * ``TEMP_MAX_AGE`` + 1, unless a code is taken before
   * - level in force follows the stale state
     - one edge after it changes
   * - critical request (the level in force is 3 because of the critical flag or a stale code)
     - with the level in force, while throttling is on
   * - thermal abort pending in a run
     - one edge after the critical request rises

A write to a threshold, ``HYST``, ``SUPPLY_LEVEL`` or ``TEMP_MAX_AGE`` while idle acts in
the same way: the flags, the supply's level and the stale state follow it one edge after
the register changes, and the level in force one edge later. The critical request follows
a write of the enable one edge after the register changes. ``SUPPLY_HOLD`` is taken when
the warning falls, so a write while the supply request is held after a fall acts from the
next fall.

Shift periods
-------------

In a run to which throttling applies, every shift period of every load of a BIST session
is paced by the level in force, in whole-chip runs and in runs of one domain alike. Load
``j`` has shift pulses ``t`` = 0 to ``L`` - 1 (``L`` is ``DOMAIN_CHAIN_LEN[D]`` in a run
of domain ``D``). Period ``t`` begins at pulse ``t`` and ends at pulse ``t`` + 1, or for the last period
of a load at ``W0``, the first edge of the capture window or, after the filler load, the
edge from which the session's tail is timed.
In an unthrottled period the slice edge ``S0`` = ``P(t)`` + ``H`` presents slice ``t`` +
1, and the last period has no slice, but ``S0`` is still ``P(L-1)`` + ``H``.

With ``l`` the level in force in the cycle that begins at edge ``P(t)``, and ``g`` =
``GAP_1`` for ``l`` = 1, ``GAP_2`` for ``l`` = 2 and 0 otherwise:

* the slice edge ``S`` of period ``t`` is the first edge at or after ``S0`` + ``g`` such
  that the level in force is below 3 in the cycle that ends at ``S``;
* pulse ``t`` + 1 follows at ``S`` + ``H``, or for the last period of a load ``W0`` =
  ``S`` + ``H``;
* the period adds ``S`` - ``S0`` cycles, its wait cycles, which are the cycles that end at
  ``S0`` to ``S`` - 1.

In the wait cycles no shift pulse and no slice edge happens, every gate of the domains
under test stays closed and their ``cut_se`` stays high. The ring, the toggle and mask
LFSRs, the compactor and the MISR step once per shift period as before, so their
sequences are the same at every level, and ``cut_si`` and ``cut_so`` keep their timing
against the pulses on either side of the wait. Everything after ``S`` moves later by the
wait: the capture window follows the load's last period with its own timing from ``W0``,
and the session's tail follows the filler load's last period.

At a constant level ``k`` = 1 or 2, each period lasts ``DIV`` + ``GAP_k`` cycles and the
pattern period is ``L * (DIV + GAP_k) + WN``. At level 3 the period holds before its
slice edge until the level falls. If the level in force falls below 3 at edge ``R``
(it is below 3 in the cycle that begins at ``R``), the held period's slice edge is ``R`` +
1 and the next shift pulse ``R`` + 1 + ``H``.

A level change takes effect only at these two points: the level at pulse ``t`` sets
``g``, and the level in the cycle before each candidate slice edge decides a hold. A
change inside a capture window, a lead-in, a tail or the exit changes nothing there and
acts from the first shift period after it. A rise to level 3 between a slice edge and
the pulse that follows it lets that pulse happen, and the next period holds. A shift
pulse at edge ``E`` of a throttled load therefore always has the level in force below 3
in the cycle that ends at ``E`` - ``H``.

Only loads of BIST sessions are stretched or held. The lead-in of a session, capture
windows, tails, memory sessions and every session of a run to which throttling does not
apply keep their timing.

The run length at level ``k`` = 1 or 2 throughout is that at level 0 plus (``N`` + 1) *
``L`` * ``GAP_k`` cycles for each BIST session of ``N`` patterns. A run held at level 3
ends only by an abort, so set ``TIMEOUT`` for the slowest level that you allow.
``THR_ADDED`` counts the wait cycles of the run.

Critical abort
--------------

While throttling is on, the critical request is an abort source beside the ABORT key,
the TAP reset and the timeout, in every run, also in one to which throttling does not
apply and in memory sessions. It covers a stale code too. It becomes pending one edge
after the critical request rises, in the check, the entry and the sessions, and it is
ignored during the exit handshake like any abort. The run leaves through the normal
exit, ``ERROR_INFO`` gives abort source 5 (thermal), and ``STICKY`` bit 8 is set with
``STICKY.done`` at the idle edge. The session in progress gets ``RES_STATUS`` bit 2. An
abort of this source during the configuration check ends the run as under Abort, with
``STICKY`` bits 0 and 8.

Every abort source takes effect at once in a wait cycle of a throttled period, as in a
stream wait: with ``A`` the first edge such that the abort is pending at ``A`` and the
cycle that begins at ``A`` is a wait cycle, the session ends at ``Z`` = ``A`` + 2 and
every ``cut_se`` falls (the stop of the exit handshake) at ``A`` + 3. The interrupted load
neither captures nor closes an interval, also when it is the filler load. Outside wait
cycles an abort acts at the decision points given under Abort. The critical flag forces
level 3, so a throttled load holds at its next slice edge and the run leaves within one
shift period of the critical request, or at the end of the capture window in progress.

The timeout keeps counting through wait cycles. A TAP reset does not touch the throttle.

Configuration check
-------------------

While throttling is on, START also checks the following, codes 29 and 30 after code 4
and the stream codes 19 to 21, and code 31 after every session of the run. Code 31 names
session ``SESSIONS`` - 1. A refused run leaves the chip untouched, as any configuration
error does.

.. list-table::
   :header-rows: 1

   * - Code
     - Check, throttling on only
   * - 29
     - the critical flag is set
   * - 30
     - the code is stale or not yet valid
   * - 31
     - throttling applies, the run holds at least one BIST session, and ``TIMEOUT`` is zero

Code 31 exists because a warning that stays high with ``SUPPLY_LEVEL`` 3, or a die that
stays above ``TH_3`` and below ``TH_CRIT``, would otherwise hold every domain in test
until a cold reset, with the CPU stopped inside the CUT.

Registers
---------

The throttle registers lie in their own window at 0x7400, behind SIB 9 of the TAP
network. The configuration words are RW, reset to zero and written only while idle,
like every register. Threshold and ``HYST`` fields hold ``TEMP_WIDTH`` bits, and bits at
or above ``TEMP_WIDTH`` read as zero.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x7400
     - ``THR_CTRL``
     - RW
     - 0
     - [0] enable, [5:4] ``SUPPLY_LEVEL``, [15:8] ``GAP_1``, [23:16] ``GAP_2``, [31:24] ``TEMP_MAX_AGE``
   * - 0x7404
     - ``THR_TH_LOW``
     - RW
     - 0
     - [15:0] ``TH_1``, [31:16] ``TH_2``
   * - 0x7408
     - ``THR_TH_HIGH``
     - RW
     - 0
     - [15:0] ``TH_3``, [31:16] ``TH_CRIT``
   * - 0x740C
     - ``THR_HOLD``
     - RW
     - 0
     - [15:0] ``HYST``, [31:16] ``SUPPLY_HOLD``
   * - 0x7410
     - ``THR_STATUS``
     - RO
     - 0x03800000
     - [15:0] code, [18:16] temperature flags 1 to 3, [19] critical flag, [20] synchronized warning, [21] supply request, [22] valid, [23] stale, [25:24] level in force, [27] critical request
   * - 0x7414
     - ``THR_RUN``
     - RO
     - 0
     - [1:0] highest level in force of the run, [8] throttled
   * - 0x7418
     - ``THR_ADDED``
     - RO
     - 0
     - [31:0] wait cycles added by throttling in the run, saturating at 0xFFFFFFFF

``THR_STATUS`` is live. Its reset value shows the code not valid, stale and level 3,
with the critical request set only once throttling is enabled. ``THR_RUN`` and
``THR_ADDED`` are cleared at edge ``S`` + 2, one edge after the run starts. Each wait
cycle of a throttled period adds one to ``THR_ADDED`` at the edge that ends it, and the
throttled bit is set at the same edge with the first one. The highest level takes the
level in force of every cycle in which the sequencer state is 2 to 9 (past the
configuration check) of a run to which throttling applies, and stays 0 in any other run.
``rst_n`` clears every throttle register, the code, the flags, the counters and the
enable. A TAP reset does not touch them.
