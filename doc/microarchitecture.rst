==============================
Bideford-LBIST microarchitecture
==============================

This document describes how the units of ``bdf_lbist_top`` divide the work and what
passes between them. The port-level behaviour is defined in the interface
specification. Every unit runs on ``clk`` with the synchronized active-low reset
``rst_sync_n``.

Conventions
===========

A strobe named after an event edge E is high for exactly the cycle before E, so a
register enabled by the strobe updates at E. Registered outputs of a unit carry the
unit's prefix (``seq_``, ``shift_``, ``rf_``, ``prpg_``, ``diag_``). Inside a unit,
registers end in ``_q`` and pipeline stages in ``_s1``, ``_s2``.

Timing engine
=============

``bdf_shift_ctrl`` owns the pattern timeline. The slice edge of shift period ``t`` is
``E(t) = P(t) - H``. Everything that moves one slice per period happens at the slice
edge, so the datapath needs a single strobe:

.. list-table::
   :header-rows: 1

   * - Signal
     - Timing
     - Use
   * - ``shift_slice``
     - strobe for ``E(t)``, ``t`` = 0 to ``L`` - 1
     - ring and toggle LFSR step, ``cut_si`` register load, ``cut_so`` sample
   * - ``shift_slice_first``, ``shift_slice_index``
     - qualify ``shift_slice``
     - slice 0 always taken, X slice list
   * - ``shift_pulse_early``
     - high in cycle ``P(t) - 2``
     - D input of every domain's gate enable flop
   * - ``shift_capture_valid``, ``shift_capture_slot``
     - high in cycle ``W0 + SE_PRE + k - 2`` with slot ``k``
     - D input of the gate enable flops of the domains that pulse in slot ``k``
   * - ``shift_lead_w0``
     - strobe for the lead-in's window start
     - reseed at session start, first golden prefetch
   * - ``shift_window_w0``
     - strobe for ``W0`` of a capture window
     - reseed, snapshot, compare, golden prefetch
   * - ``shift_tail_w0``
     - strobe for the start of the session's tail
     - last snapshot and compare, no prefetch
   * - ``shift_load_start``
     - one cycle, with the first ``shift_slice`` of each load
     - sequencer counts loads
   * - ``shift_done``
     - one cycle, after the tail or after a stop
     - sequencer ends the session
   * - ``shift_topup_clear``, ``shift_topup_inject``
     - strobes for the INIT edges of a top-up window
     - ring clear and channel injection
   * - ``shift_raw_slice``, ``shift_raw_first``
     - strobe for the slice edge ``E(t)`` of a raw unload, ``t`` = 0 to ``U`` - 1, and its qualifier for ``t`` = 0
     - sample register and bypass scan-in load, ``chan_out`` load
   * - ``shift_raw_end``
     - strobe for ``E(U-1) + DIV``
     - ``chan_out`` returns low
   * - ``shift_rx_take``
     - in stream mode, the ``chan_strobe`` cycles of a top-up session
     - stream link pops the receive word that the datapath takes at the same edge
   * - ``shift_tx_push``
     - in stream mode, the ``chan_strobe`` cycles of a raw unload
     - stream link pushes the raw word into the transmit FIFO
   * - ``shift_cut``
     - one cycle, with a ``shift_done`` that ends a stream wait on an abort
     - sequencer reports the session as aborted even in its last load

``seq_stop`` is sampled twice per pattern: in the cycle of the load's last
``shift_slice`` (high turns the following window into the tail) and two cycles before
the next load's first slice edge (high ends the session without starting that load).
Both points lie outside any capture window and between shift pulses.

In a re-run session the window is followed by the raw unload (state ``SHIFT_UNLOAD``),
which shifts like a load for ``U`` periods but strobes ``shift_raw_slice`` instead of
``shift_slice``, so the ring, the toggle LFSR and the mask LFSR hold. A raw counter counts
the ``U`` slices. The gap decision point moves to the period after the last raw slice:
there ``seq_load_last`` sends the engine to the tail, ``seq_stop`` ends the session, and
otherwise the next load's slice 0 is strobed. The sequencer keeps ``load_last`` out of
``seq_stop`` in a re-run, so the load decision point reacts to an abort only.

Stream waits
------------

In stream mode the link tells the engine with ``ssn_rx_ok`` whether a take in the next
cycle finds a receive word, and with ``ssn_tx_ok`` whether a push finds a free transmit
entry. Each event that needs a word or an entry is decided one cycle ahead, so the engine
checks the flag in the cycle in which it would decide the event and otherwise repeats
that cycle:

* A load holds its phase counter at the slice decision phase. The slice strobe, the
  slice index and, at ``DIV`` = 2, the pulse decided in the same cycle all wait, so the
  shift pulse stays ``H`` after its slice edge and the period stretches.
* A raw unload holds its phase counter in the same way on ``ssn_tx_ok``.
* INIT steps are decoded from the gap counter minus a lag register, which counts the
  cycles in which an INIT step waited in the current window. The lag is zero in pin mode,
  so the decode is the pin-mode one, and after a wait the remaining steps follow one per
  cycle. The ring holds while a step waits.
* Slice 0 is due from its pin-mode gap value plus the lag on, so it keeps its distance
  from the last INIT step, and is decided when its own word is there. The engine then
  enters ``SHIFT_LOAD`` (or ``SHIFT_UNLOAD``) at phase ``H``, so the following periods
  keep their phases.

The gap counter never waits in a window. Scan enable, the capture slots, ``W0`` and the
INIT due edges are decoded from it, so they keep their pin-mode edges whatever the
stream does. In stream mode it stops at its top value, which lies past every decoded gap
value. The lag then stops counting waits and counts down by one in each cycle that does
not wait, so the INIT steps and slice 0 still move on after a wait of any length.

The lead-in of a streamed top-up session starts with ``seq_lead_extra`` cycles (32
packets) in which the gap counter stays at zero, so the lead-in and all later edges of the
session move by that amount. The sequencer computes the extension from
``PACKET_CYCLES`` when it latches the session.

``seq_abort`` is the pending abort. A load wait or a raw-unload wait with ``seq_abort``
high ends the session in that cycle, as does a slice 0 wait. An INIT wait ends it once the
gap counter has reached ``W0`` + ``SE_PRE`` + ``NSLOT`` + ``SE_POST``, and in the lead-in at
once. A pending abort at the slice 0 decision waits for that gap value too while an INIT
step waits, so the capture slots and ``SE_POST`` always complete. ``shift_cut`` marks
the ends in a wait, so a filler load cut short is reported aborted and not run.

Stream entry and check
----------------------

The sequencer latches the channel source at START. In a stream run it counts the cycles
from START and enters test mode only when the count reaches 64 * (``NUM_SESSIONS`` + 1)
- 1, holding a passed check in ``check_passed_q`` meanwhile. The configuration check adds
the stream codes in stream mode only, so pin-mode runs keep their check length. The
bandwidth rule needs ``PACKET_CYCLES`` times the words of a pattern. The check first
requires ``PACKET_CYCLES`` <= ``DIV``, which bounds the factor to 8, and then forms the
product in four shift-and-add steps, most significant multiplier bit first. The packet
size in bits, ``PACKET_CYCLES`` * ``SSN_WIDTH``, is a product with a constant and is
registered every cycle. A stream check takes 5 steps for a BIST or memory session, 9 for
a top-up session and 23 for a re-run session.

The sequencer starts a session with ``seq_sess_start`` after it has latched every
session field that the timing engine and the datapath use (``seq_div_sel`` through
``seq_xslice``). ``seq_window`` is the window length ``WN`` and ``seq_nslot`` the slot
count. The per-load flags ``seq_load_first``, ``seq_interval_end``, ``seq_reseed_next``,
``seq_interval`` and ``seq_pattern`` change only in the cycle after
``shift_load_start`` and hold through the load and the window that follows it. Reset
clears them, so no reseed, snapshot or MISR hold is pending before the first load.
``seq_seed_index`` names the seed of the next reseed and changes at least four cycles
before it.

Re-run setup
============

The configuration check follows a re-run session to its target. After the re-run's own
mode and ``DIAG`` word are read, ``check_sess_sel`` switches to the target, the target's
fields pass through the same pipeline as a BIST session's, and a 16-cycle shift-and-add
forms ``I * K`` for the interval check. A re-run session therefore takes 22 check cycles
instead of 5. ``check_session`` keeps the index of the session that is reported.

In the lead-in, ``bdf_seq`` sees mode 2 in the latch step, moves ``seq_sess_sel`` to the
target and hands over to ``bdf_seq_rerun``. That unit reads the target's ``N``, ``R``,
``K`` and seed base, forms ``p0 = I * K`` by shift-and-add (16 cycles) and divides it by
``R`` with a restoring divider (24 cycles). The session fields of the target are then
latched with mode 2, ``seq_pattern`` at ``p0``, the load counter so that load ``p1 - 1``
is the last, and the reseed counter at ``R - q``, so that every later reseed falls as in the original run.
``seq_seed_index`` names ``B + floor(p0 / R)``, ``seq_ff_load`` loads the ring and the
toggle LFSR from it two cycles later, and ``seq_ff_step`` steps both once per cycle,
``L`` steps for each of the ``q`` patterns, counted by a cell counter and a pattern
counter. The whole fast-forward takes ``q * L + 50`` cycles or less. An abort ends it in
the next cycle, and the session then leaves through the exit handshake without a load.

For a re-run at session 0, the check hands the target over to the entry step, so the
test-point enables applied with ``cut_test_mode`` are those of the target.

Run of one domain
=================

``bdf_seq`` latches ``RUN_CFG`` scope and ``D`` at the START edge and drives the
domain outputs from its own flops, so none of them has a combinational path from an
input. ``seq_domain_run`` and ``seq_rst_domains`` are the same register.

.. list-table::
   :header-rows: 1

   * - Signal
     - Whole-chip run and idle
     - Run of ``D``
   * - ``seq_scope``
     - 0
     - 1 from the START edge to the idle edge
   * - ``seq_scope_domain``
     - 0
     - ``D`` while ``seq_scope`` is high
   * - ``seq_domain_run``, ``seq_rst_domains``
     - all ones
     - bit ``D`` only, same edges as ``seq_scope``
   * - ``seq_domain_test``
     - every bit equal to ``seq_test_mode``
     - bit ``D`` from the test mode step to the release edge
   * - ``seq_iso``
     - 0
     - bit ``D`` from the isolate step to the unisolate step

In a run of ``D`` the check-pass edge starts the entry at an isolate step instead of
the close step, with ``seq_gates_open`` still high. ``seq_iso`` rises at the next edge
(``E``), a settle step lasts ``ISO_SETTLE_CYCLES`` - 1 cycles, and ``seq_gates_open``
falls at its end, so the gate enable flop in ``bdf_occ`` falls at ``E + 2``. The close
and test mode steps then run as in a whole-chip run, except that ``seq_domain_test``
takes bit ``D`` and ``seq_test_mode`` stays low. ``bdf_occ`` holds every other gate open
through ``seq_domain_run``, so ``seq_gates_open`` acts on ``D`` alone.

At the release edge ``seq_domain_test`` clears together with ``seq_test_mode`` and the
release state loads a counter with ``ISO_RELEASE_CYCLES`` - 1. While ``seq_iso`` is
still set the state counts down and clears it, and only in the cycle after does it take
the whole-chip release step, which drops ``rst_req`` and moves to the wait state or
idle. A whole-chip run has ``seq_iso`` clear and takes that step at once.

The check adds code 25 to the global decode and codes 26 to 28 to the field stage of
each session, ahead of its other codes. Two registered masks mark the control and
observe points of ``D``, formed from ``TP_CTRL_DOMAIN`` and ``TP_OBS_DOMAIN`` one cycle
after START. In the fields step each 32-bit word of ``rf_tp_ctrl`` and ``rf_tp_obs`` is
ANDed with the inverted mask and reduced to one flag, and the products step ORs the
flags into the code 28 condition. No step is added, so a session still takes 5 check
cycles. A re-run session is not followed to its target in a run of ``D``, because code 26
refuses it from its own mode.

A retry is held by ``retry_q`` inside state 7. ``hs_retry_ok_q`` follows
``hs_expired_q`` one cycle later, the edge at which ``STICKY`` bit 5 is set, and only
then does ``rf_abort`` start a retry. With ``retry_q`` set, ``rst_req`` is low, the
watchdog is held, and the release is blocked. The first cycle with the synchronized
``rst_ack`` low raises ``rst_req`` again, clears ``retry_q`` and restarts the watchdog.

Datapath
========

The ring steps at every slice edge. ``bdf_phase_shifter`` registers the phase shifter
outputs every cycle, so ``ps_bits`` seen at ``E(t)`` is ``PS(S(t))``. ``bdf_scan_in``
loads ``cut_si`` at ``E(t)`` from ``ps_bits``, or holds it when fill says so. The unload
side samples ``cut_so`` at ``E(t)`` (stage 1, with ``xmask_bits`` aligned to it),
masks and compacts it at ``E(t) + 1`` (stage 2) and updates the MISR at ``E(t) + 2``.
The MISR is therefore complete two cycles after the last slice edge, before ``W0`` at
every ``DIV``.

The raw unload uses the same sample register and scan-in register. ``bdf_bypass``
feeds chain ``c`` from the sample register of chain ``c + NUM_CHANNELS``, or from its
channel register when no such chain exists, and ``bdf_scan_in`` loads that value at each
raw slice edge, zero at the first. The channel register takes ``chan_in`` one cycle after
each raw slice edge, where ``chan_strobe`` is high. ``chan_out[g]`` is a register loaded
from ``cut_so[g]`` at each raw slice edge and cleared by ``shift_raw_end`` or
``shift_done``, the latter for a raw unload that an abort ends in a wait, and channels at
or above ``NUM_CHAINS`` are tied low. The compactor does not pass a re-run's slices to
the MISR, and ``bdf_diag`` makes no golden fetch in a re-run.

``bdf_diag`` copies the MISR into the interval signature at ``W0 + 1`` and clears it at
the same edge, compares at ``W0 + 2``, and asks for the next golden with
``diag_golden_req`` in cycle ``W0 + 1``. The register file gives the golden RAM to that
request in that cycle and returns ``rf_golden_rdata`` with ``rf_golden_valid`` one
cycle after the RAM read.

Register file ports
===================

APB and the bridge reach ``bdf_regfile`` through identical request ports. A request is
a level that stays high until the one-cycle response (``*_rsp_valid``); the register
file never takes a request in the cycle in which it responds to that port. Responses are
registered, so ``PREADY`` is the response valid itself. When both ports present a new
request in the same cycle, the APB request is performed first. The session fields
(``rf_sess_*``) and test-point words (``rf_tp_*``) are registered multiplexers selected
by ``seq_sess_sel``, and ``rf_seed`` by ``seq_seed_index``. Each shows its selection one
cycle late.

Clock gating
============

``bdf_occ`` keeps one gate enable flop per domain, reset to 1. Its D input is
``seq_gates_open``, or ``shift_pulse_early``, or a capture slot that falls inside the
domain's program. The flop drives ``bdf_clock_gate``, whose latch is open while ``clk``
is low, so a flop that is high in cycle ``P - 1`` gives exactly one pulse at edge ``P``.

Datapath in a run of one domain
===============================

The datapath units take ``seq_scope``, ``seq_scope_domain`` and ``seq_domain_run`` as
constants of the run, because the sequencer holds them from the START edge to the idle
edge.

.. list-table::
   :header-rows: 1

   * - Unit
     - Change in a run of ``D``
   * - ``bdf_occ``
     - The gate enable of every domain whose ``seq_domain_run`` bit is low is forced
       high, so its ``cut_clk`` follows ``clk`` and ``seq_gates_open`` governs ``D``
       alone. Shift and capture pulses therefore show only on ``cut_clk[D]``.
   * - ``bdf_shift_ctrl``
     - ``shift_load_last_q`` takes ``L_D - 2`` from ``DOMAIN_CHAIN_LEN`` at
       ``seq_sess_start``, or ``MAX_CHAIN_LEN - 2`` in a whole-chip run, and ends each
       load when the slice index reaches it. The scan enable register is masked with
       the run's domain, so ``cut_se`` of every running domain stays low.
   * - ``bdf_xmask``
     - ``xmask_outside_q`` has one bit per chain, high when the chain's
       ``CHAIN_DOMAIN`` entry is not ``D``. It is ORed into ``xmask_bits`` at every
       slice edge with the static and dynamic masks.

Every other timeline edge is counted from a slice edge or from ``W0``, so it keeps its
rule at ``L_D``. The raw unload length stays at ``MAX_CHAIN_LEN``, because the
configuration check refuses a re-run in a run of one domain. An X slice entry at or
above ``L_D`` never matches, because the slice index stops at ``L_D - 1`` and the
look-ahead match for the slice after the last is replaced at ``W0``.

``bdf_lbist_top`` fails elaboration through ``bdf_illegal_configuration`` when a used
entry of ``CHAIN_DOMAIN``, ``TP_CTRL_DOMAIN`` or ``TP_OBS_DOMAIN`` is at or above
``NUM_DOMAINS``, when an ``L_d`` of a built domain is outside 2 to ``MAX_CHAIN_LEN``, or
when no ``L_d`` equals ``MAX_CHAIN_LEN``. The new ports ``cut_domain_test``, ``cut_iso``
and ``rst_domains`` are the sequencer's registers ``seq_domain_test``, ``seq_iso`` and
``seq_rst_domains`` without further logic.

Test access
===========

``bdf_tap`` and ``bdf_ijtag`` use both edges of ``tck``. The state register, the
instruction and data shift registers and the SIB shift bits load at the rising edge. The
update registers load at the falling edge while ``tap_state`` shows Update-IR or
Update-DR: ``tap_ir_q`` in ``bdf_tap``, and the SIB open bits and every segment field in
``bdf_ijtag``. The same falling-edge registers clear at the falling edge while
``tap_reset_tck`` is high, that is in Test-Logic-Reset. ``tdo`` and ``tdo_en`` are
falling-edge registers as well. Every path between the two edges gets half a ``tck``
period, which the constraints time without exception.

The segment status changes at falling edges only, so ``ijtag_busy`` is stable at every
rising edge of ``bdf_jtag_bridge_tck``. A request taken at the falling edge in Update-DR
starts the bridge at the rising edge that leaves Update-DR. ``bridge_tck_done`` is
combinational from two rising-edge registers and is high for exactly one ``tck`` period,
so the segment sees it at one falling edge. The read data behind it comes from the
``clk`` half, which holds it until its next access ends.

The handshake registers of both bridge halves (the request, both synchronizers, the
``clk`` half's state and acknowledge) are reset by ``bridge_link_rst_n``, the OR of
``trst_n`` and ``rst_n``. A reset of one side alone cannot tell the other side, so the
request is never dropped half way. Instead a TAP reset sets ``bridge_drop_q``, which
keeps ``bridge_tck_done`` low for the request in flight, and ``rst_n`` sets
``bridge_lost_q``, which sends the request in flight to the acknowledge without an
access once ``rst_n`` has risen. ``bridge_lost_q`` clears once the handshake is idle
with no request, two edges after the release. The request data of the ``tck`` half has
no reset and loads only when a request is raised, so it is stable for as long as the
``clk`` half can sample it. The answer registers of the ``clk`` half reset to the error
answer (data 0, error set), because the ``tck`` half can already have seen the
acknowledge and will read them. ``bridge_link_rst_n`` releases only while every register
it resets has its reset value at its input, apart from the acknowledge synchronizer,
which settles within its two stages. A runt pulse on ``bridge_link_rst_n`` can still
leave each of these registers at either value. The ``clk`` half therefore treats the
unused state encoding 3 as the acknowledge state when the request is high and as idle
when it is low, so every combination returns to idle without a reset.

Memory BIST
===========

``bdf_mbist_ctrl`` runs a memory session for ``bdf_seq``. The sequencer latches the
session's fields as for any session and pulses ``seq_mb_start`` in place of
``seq_sess_start``. The shift controller stays idle for the whole session. The
controller owns the bus stages, the run domains and the result chain, and reads and
writes the memory result windows of ``bdf_regfile`` through a private port.

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Meaning
   * - ``seq_mb_start``
     - seq, ctrl
     - one-cycle strobe, the session's ``rf_sess_mem_*`` fields are valid and stay valid until ``mb_done``
   * - ``rf_sess_mem_mode``, ``rf_sess_mem_algorithm``, ``rf_sess_mem_backgrounds``, ``rf_sess_mem_set``
     - regfile, seq and ctrl
     - fields of the session selected by ``seq_sess_sel`` (2, 4, 4 and 16 bits)
   * - ``seq_mb_abort``
     - seq, ctrl
     - level, the run's abort is pending
   * - ``mb_active``
     - ctrl, shift controller and test points
     - registered, high from edge ``E0`` (every ``cut_se`` falls) until the edge at which every ``cut_se`` rises again; test point enables are zero meanwhile
   * - ``mb_domains_run``
     - ctrl, occ
     - registered, ``NUM_DOMAINS`` bits ORed into the gate enables, so a bit high after edge ``E`` gives a pulse at ``E + 2``
   * - ``mb_done``
     - ctrl, seq
     - one-cycle strobe in the cycle after ``mb_active`` falls
   * - ``mb_res_fail``, ``mb_res_repaired``
     - ctrl, seq
     - valid with ``mb_done``, the session's ``RES_STATUS`` bits 1 and 3
   * - ``mb_win_rd_index``, ``mb_win_rd_word``
     - ctrl, regfile
     - window read address (memory, word)
   * - ``rf_win_rdata``
     - regfile, ctrl
     - 32-bit word of that address, registered, valid in the next cycle
   * - ``mb_win_we``, ``mb_win_wr_index``, ``mb_win_wr_word``, ``mb_win_wdata``
     - ctrl, regfile
     - window write, one word per cycle, performed at the next edge whatever the lock says

The register file performs a window write from the controller and an APB or bridge
write to the same word in the same cycle in that order, but the lock refuses every master
write while a run is busy, so the two never meet.

Streaming scan
==============

``bdf_ssn`` contains the stream node on ``ssn_clk``, a receive FIFO from ``ssn_clk`` to
``clk``, a transmit FIFO from ``clk`` to ``ssn_clk`` and the link on ``clk``. Its node
side is reset by ``bdf_reset_sync`` on ``ssn_clk`` from the raw ``rst_n``, and its
``clk`` side by the block's synchronized reset.

.. list-table::
   :header-rows: 1

   * - Unit
     - Clock
     - Contents
   * - ``bdf_ssn_node``
     - ``ssn_clk``
     - bus pipeline, enable synchronizer, sync and packet position, in-part extraction,
       out-part insertion, overrun flag
   * - ``bdf_async_fifo``
     - both
     - flop storage, gray pointers, registered head word, emptying handshake (receive
       FIFO 32 words, transmit FIFO 8 words)
   * - ``bdf_ssn_link``
     - ``clk``
     - word handshake with the shift controller, emptying on START and on disable, word
       counters, status synchronizer

Node pipeline
-------------

Every lane passes three registers. ``node_in_q`` samples ``ssn_data_in`` at the rising
edge, ``node_pass_q`` takes it at the next rising edge with the bits of the out part
replaced, and ``node_out_q`` drives ``ssn_data_out`` from the following falling edge.
The three are plain data flops without reset, so the bus moves at the same delay
whatever the control logic does. The enable crosses through ``bdf_sync`` and is
``node_on``. The configuration fields are copied into ``ssn_clk`` flops without a
synchronizer, because the register file refuses every change while the node is enabled.

The control registers describe the bus cycle held in ``node_in_q``:

.. list-table::
   :header-rows: 1

   * - Register
     - Meaning
   * - ``node_in_step_q``
     - set in the cycle after the sync cycle, cleared at the first edge that sees
       ``node_on`` low
   * - ``node_cycle_q``
     - packet cycle, 0 to ``PACKET_CYCLES`` - 1
   * - ``node_in_rel_q``, ``node_out_rel_q``
     - bit base of the cycle (cycle x ``SSN_WIDTH``) minus the first bit of the in part
       or of the out part, 15-bit signed
   * - ``node_in_part_q``
     - in-part bits gathered in earlier cycles of the packet
   * - ``node_out_part_q``
     - out part of the packet, the transmit word with its valid bit or zeros

A packet starts in the next cycle when ``node_in_q`` holds the sync cycle (lane 0 high
while enabled and not in step) or the last cycle of a packet. In that cycle both
relative bases are loaded with minus the part's first bit, the cycle count returns to
0, and the transmit FIFO's head word is taken into ``node_out_part_q`` when it is valid.
In every other cycle in step the bases move up by ``SSN_WIDTH``. No lane needs a divide
or a multiply.

Extraction and insertion
------------------------

A part touches the current cycle when its relative base lies between 1 - ``SSN_WIDTH``
and ``NUM_CHANNELS``. Only then are the low 7 bits of the base used, which is enough for
every lane and every part bit. Bit ``k`` of the in part is on lane ``k`` minus the base
when that lane exists, so each part bit has its own lane multiplexer and keeps its value
from ``node_in_part_q`` otherwise. The cycle that holds the last in-part bit offers the
word to the receive FIFO when the valid bit is set, so the write takes place at the next
edge. Lane ``l`` carries out-part bit ``l`` plus the base, and ``node_pass_q`` takes
that bit of ``node_out_part_q`` in place of the bus bit. A field may start at any bit and
span any number of cycles, and the same logic serves a packet of one cycle, in which
both bases are reloaded every cycle.

When ``node_on`` falls the node leaves step, clears the overrun flag and pulses
``node_tx_empty_start``. A bus cycle is handled at the edge after the one that samples it,
and ``node_in_step_q`` alone marks the cycles to handle, so the cycle sampled at the last
edge with ``node_on`` high is still handled when ``node_on`` is already low. Its out-part
bits are filled, and a word whose last in-part bit it holds is offered to the receive
FIFO. A transmit word is taken only at an edge that sees ``node_on`` high. A word taken at
the last such edge for a part that spans later cycles is sent only in part, and the
emptying that follows clears the transmit FIFO anyway. The overrun flag is set by a word that the receive FIFO drops
while full and not emptying.

FIFOs
-----

Both FIFOs are ``bdf_async_fifo`` with the words in flops. The write pointer and the read
pointer cross in gray code through ``bdf_sync``, and each side computes its count from
its own binary pointer and the decoded pointer that it receives. The read side moves the
oldest word into a head register (``rd_data`` with ``rd_valid``) as soon as it is
visible. ``rd_count`` counts the head word, so a count above one guarantees the next head
word after a take. The write side frees an entry only when the head word is taken, which
keeps the capacity at exactly ``2 ** DEPTH_LOG2`` words.

An emptying runs as a four-phase handshake:

#. ``rd_empty_start`` raises the read side's request and clears the head register. The
   read side reports a count of zero from this cycle on.
#. The write side drops every offered word from the cycle in which its synchronizer
   shows the request, and raises its answer one cycle later, after its pointer has
   settled.
#. When the answer arrives, the read side copies the received write pointer into its
   read pointers. It drops the request one cycle later, so the read pointer has settled
   before the write side can resume.
#. The write side takes words again in the cycle in which it sees the request low, and
   drops its answer. The read side reads the FIFO again once the answer is low.

A start that arrives while the answer of the previous emptying is still high waits for
it to fall before it raises a new request. An earlier request would meet the old answer
and copy a pointer that may lack words written since the write side resumed.

The link empties the receive FIFO on ``seq_run_start`` and when ``rf_ssn_node_en``
falls. It passes a take to the receive FIFO only while ``rx_valid`` is high, and derives
``ssn_rx_ok`` and ``ssn_tx_ok`` from the counts, less one in a cycle that takes or pushes.

Shift throttling
================

``bdf_throttle`` runs on ``clk`` in every cycle, idle too. The toggle and the warning
pass ``bdf_sync``, and the code is taken into ``thr_code_q`` in the cycle after the
synchronized toggle differs from its registered copy. The synchronizer and the copy reset
low, so ``thr_arm_q`` counts the first three edges after ``rst_n`` and enables the take
only once the copy holds the level sampled at the first of them. A toggle that is high
through the release therefore takes no code. Each stage is one register:

.. list-table::
   :header-rows: 1

   * - Register
     - Contents
   * - ``thr_code_q``, ``thr_valid_q``
     - the code taken and its valid bit, set by the first conversion after ``rst_n``
   * - ``thr_prescale_q``, ``thr_age_q``
     - the age of the code in units of 1024 cycles, saturating, cleared by each
       conversion
   * - ``thr_flags_q``, ``thr_critical_q``, ``thr_stale_q``
     - the flags with hysteresis (a compare against ``TH`` and one against code plus
       ``HYST``, one bit wider) and the stale state
   * - ``thr_hold_q``, ``thr_supply_on_q``, ``thr_supply_level_q``
     - the supply hold count and the supply's level
   * - ``thr_level_q``, ``thr_crit_req_q``
     - the level in force and the critical request
   * - ``thr_max_level_q``, ``thr_added_q``, ``thr_throttled_q``
     - the run's highest level, its wait cycles (saturating) and the throttled bit

The shift controller decides a hold in the cycle before the candidate slice edge, but
the specification decides it by the level in the cycle that ends at that edge. The unit
therefore also gives ``thr_level_next``, the D input of ``thr_level_q``, and the shift
controller reads it for the hold and, in the cycle after a pulse, for the gap. The gap
count of a period is loaded from ``GAP_1`` - 1 or ``GAP_2`` - 1, which are registered
when the session starts.

A throttled period waits at the slice decision of the load, or for the last period of a
load at the window or tail cycle where that decision would stand, through the same hold
of the phase counter that a stream wait uses. ``shift_thr_wait`` marks each wait cycle.
An abort pending in a wait cycle stops the session at once, as in a stream wait.

The configuration check notes whether the run's sessions hold a top-up or a re-run
session and whether they hold a BIST session, and the sequencer keeps the decision in
``seq_throttle`` from the end of the check to idle. The sequencer takes the rising edge
of ``thr_crit_req`` as abort source 5, so a critical flag already set at START is
reported as code 29 and not as an abort.
