# Motala-ACL

Motala-ACL is a five-tuple packet classifier IP block in SystemVerilog. It
holds 4,096 IPv4 rules or 2,048 IPv6 rules in two banks, matches ports against
explicit ranges, and returns one lookup per cycle at a fixed latency of 16
cycles, whatever the rule set and the update load. Rules are written under
traffic through an AXI4-Lite register interface. The search is the StrideBV
bit-vector method with explicit range checkers of "A Scalable and Modular
Architecture for High-Performance Packet Classification" (Sections 3 and 4),
in its parallel low-latency arrangement.

## Block diagram

```
 key stream                                                        result stream
 (320-bit key,  +--------------+   +-----------+   +-------------+   +-----------+
  type, flag,-->| key front end|-->| stride    |-->| match-vector|-->| global    |--> tag, hit,
  tag)          | credits,     |   | tables    |   | reduction   |   | resolver, |    index,
                | bubbles,     |   | 2 banks x |   | AND, masks, |   | action    |    action
                | strides      |   | 84 tables |   | encoders    |   | memory,   |
                +------+-------+   +-----^-----+   +------^------+   | buffer    |
                       |                 |                |          +-----^-----+
                +------v-------+         | writes,        | masks,         | override
                | range        |         | probes         | flush, tap     | candidate,
                | checkers     |   +-----+----------------+----------------+ actions
                | 2 x 16       |   |        rule update engine             |
                +------^-------+   | commit, override, write-back, readback|
                       |           +-------------------^-------------------+
                       |                               | commands
                +------+-------------------------------+-------------------+
 AXI4-Lite <--->|                  control and status registers             |--> irq
                +-----------------------------------------------------------+
```

## Features

- 4,096 IPv4 rules, 2,048 IPv6 rules, or 2,048 IPv4 plus 1,024 IPv6 rules in
  mixed banks, each bank switchable at run time while the other keeps serving.
- Rules match addresses, ports and protocol by value and mask, or a port by
  one of 16 range checkers per port field. A lower rule index wins, and every
  rule carries a 32-bit action word.
- One key per cycle, results in order with their tag, exactly 16 cycles after
  acceptance. A result stall stops intake and never stretches latency.
- Rule commands commit at their doorbell through an update override, so a
  lookup sees either the whole old rule or the whole new one. Tables are
  written in the background in idle cycles and in at most one forced bubble in
  16 cycles.
- Readback of any rule through probe slots, range checkers with atomic commit,
  sticky errors, interrupt.

## Documents

- `doc/interface.rst`: ports, key layout, rule semantics, timing, registers,
  commands and ordering. It is the specification that the tests are written
  from.
- `doc/architecture.rst`: pipeline, units, update override, memories.
- `doc/design_review.rst`: review findings with their fixes and tests.
- `sw/macl_regs.h`: register header for software.

## Building and testing

The test command is:

```
make lint elab test
```

`.ci/run` installs what it needs, runs that command and ends with a line
`N passed, M failed`. Tools: Verilator 5.052, slang, Yosys with read_slang,
g++. `make synth` runs synthesis and pre-placement timing in the OpenROAD flow
for ASAP7 (outside CI, `FLOW_HOME` must point to the flow). `make mutants`
runs the mutant table of `dv/mutants`.

| Target   | What it does                                                         |
|----------|----------------------------------------------------------------------|
| lint     | Verilator -Wall and slang on the shipped file lists, waivers in `rtl/lint` |
| elab     | Yosys reads the shipped and formal-size builds, checks for latches, loops, undriven and multiply driven nets |
| test     | Unit and top-level testbenches on fixed seeds, random initial state, assertions on |
| synth    | OpenROAD flow synthesis at ASAP7 and timing before placement          |
| mutants  | One-line RTL faults applied to copies, each run against its test      |

## Measured results

Every figure below was measured by the target named in its row, on the
shipped build (4,096 IPv4 rules, full tables).

| Figure | Target | Measured | Measured by |
|--------|--------|----------|-------------|
| Latency, full table, saturating keys | exactly 16 cycles | 16 for all 3,000 keys | make test (top:latency) |
| Latency with Write rule doorbells saturating the slots | exactly 16 cycles | 16 for all 6,564 keys | make test (upd:saturate) |
| Throughput under that update load | at least 15 keys per 16 cycles | 15.003 keys per 16 cycles, at least 15 in every 16-cycle window | make test (upd:saturate, top:throughput) |
| Latency of keys accepted after a result stall of 111 to 210 cycles | exactly 16 cycles | 16 for all 282 keys | make test (top:stall) |
| Doorbell to commit (W to B handshake, four doorbells back to back) | within 300 cycles | 2 to 6 cycles, IPv4 and IPv6 banks | make test (upd:burst4) |
| Doorbell to end of write-back, fourth of four queued Write rules | none | 974 cycles | make test (upd:burst4) |
| Setup slack at the ASAP7 slow corner (WC), 533 MHz, before placement | 0 ps or more | +679 ps, worst path from the engine's queue head to key_ready_o | make synth |
| Standard cells and macros | none | 219,439 cells, 2,688 fakeregfile_64x64, 2 fakeram7_2048x39 | make synth |
| Cell and macro area | none | 30,109 um2 of cells, 635,981 um2 of macros | make synth |

Timing is before placement, without wires, and covers data pins of flops and
macros and every output. The T1 to R1 AND gathers bits from tables spread over
the macro area of a bank, so the +1,390 ps of that stage will shrink once wires
are known.

## Known issues

Each line names a failing test or a missing feature and its reason. Tests
listed in `dv/known_failures.txt` run in CI and are reported as known
failures.

- None yet.
