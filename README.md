# Bideford-LBIST

Bideford-LBIST is an at-speed logic BIST and scan-compression controller written in
Verilog-2005. It loads the scan chains of a circuit under test (CUT) from a reseedable
ring-generator PRPG through a phase shifter, captures at speed in up to eight clock
domains, masks and compacts the responses into a MISR, and compares interval signatures
with golden values on chip. A safety CPU runs it over APB4. Every structural size is a
parameter, and the block ships as a large and a small build.

```
              APB4                          tester channels
               |                                 |
        +------+-------+    +-----------+        |
        | bdf_apb_slave|--->|bdf_regfile|<-- golden RAM (bdf_ram_1p)
        +--------------+    +-----+-----+        |
                                  | session fields, seeds, goldens
                            +-----+-----+
                            |  bdf_seq  |--- rst_req / rst_ack
                            +-----+-----+
                                  |
                         +--------+--------+
                         | bdf_shift_ctrl  |--- cut_se, chan_strobe
                         +---+---------+---+
                             |         |
                      +------+--+   +--+------+
                      | bdf_occ |   |bdf_prpg |<-- chan_in
                      +----+----+   +----+----+
                           |             |
                        cut_clk   bdf_phase_shifter
                                         |
                                    bdf_scan_in --> cut_si
                                                       |
                                                      CUT
                                                       |
   irq <-- bdf_regfile <-- bdf_diag <-- bdf_misr <-- bdf_compactor <-- cut_so
                                                       ^
                                                   bdf_xmask
```

## Features that work today

- APB4 register file with the full register map, a lock that refuses every write while
  a run is busy except the 32-bit ABORT key, keyed START, sticky status with interrupt,
  a golden-signature RAM arbitrated cycle by cycle, and an option for a CPU that sits
  inside the CUT.
- Session sequencer: configuration check before test entry, sessions in order,
  pattern, reseed and checkpoint counters, abort and timeout at pattern boundaries, and
  the exit through the reset handshake.
- Shift controller at clk/2, /4 and /8 with scan-enable settling, the capture window
  and the exact pattern period of the specification.
- On-chip clock control: one to four capture pulses per domain at the functional
  period, programmable start slots, domains left out of a session, mission pass-through
  through latch-based clock gates.
- Ring-generator PRPG at any width from 16 to 64 with a generated phase shifter, seed
  table with reseeding, and low-toggle fill at hold settings 1/2, 3/4, 7/8 and 15/16.
- Static X masking, odd-weight space compactor, MISR at any width from 16 to 64,
  interval signatures, on-chip golden compare and per-session result records.
- Test-point enables per session.

## Using it

The interface specification (`doc/interface.rst`) defines every port, register, the
pattern timeline and the reference model's rules. `doc/microarchitecture.rst` shows how
the units divide the work. `sw/bdf_lbist_regs.h` is the register header for software.

| Path | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, `bdf_lbist_small.f` and `bdf_lbist_large.f` file lists |
| `rtl/include/` | register map, encodings, polynomial and phase shifter tables with their generator |
| `rtl/tech/` | clock gate, synchronizers and RAM wrappers |
| `rtl/sva/` | bound SystemVerilog checkers and `bdf_lbist_sva.f` |
| `dv/` | reference model, CUT fixtures, unit and top-level testbenches |
| `syn/` | elaboration checks and timing constraints |

## Build and test

Run `bash .ci/run`. It creates `.venv` with the pinned Python packages of
`dv/requirements.txt` and runs `make ci`, which is `make lint`, `make elab` and
`make test`. Verilator, slang, Yosys, Icarus Verilog and Verible must be on `PATH`.
kyupy 0.0.6 needs Python 3.12 or newer, so the script uses Python 3.12.

## Measured results

Not measured yet.

## Known issues

- The TAP, the 1687 network and the bridge are not built. `tdo_en` is held low and the
  bridge port of the register file is idle.
- The decompressor (top-up sessions), dynamic X masking and the diagnostic re-run with
  raw unload are not built. START refuses modes 1 and 2 with configuration error 5, and
  `chan_out` is held low.
- Verilator is a two-state simulator, so the bound check that no X reaches the MISR
  cannot fire in Verilator runs. X sources in the CUT fixtures are driven with random
  values instead, so an unmasked X cell changes the signature.
