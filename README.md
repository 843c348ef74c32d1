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

The worst setup path of each stage at WC is given below. These figures come
from the `make synth` run made before the stride-bank write registers were
split per table and per slice, a change that touched only the T0 write path;
the run after it has the overall worst slack given above and no failing
endpoint.

| Stage boundary | Worst path | Slack (ps) | Logic levels |
|----------------|------------|-----------:|-------------:|
| queue head to key_ready_o | update engine to key port | +695 | 11 |
| K1 to K2 | checker compares | +1,328 | 10 |
| K2 to K3 | override pattern compare | +1,118 | 13 |
| T0 to T1 | write registers to macros (before the fix) | -11,010 | 0 |
| T1 to R1 | AND of tables | +1,390 | 4 |
| R1 to R2 | readback tap | +1,073 | 14 |
| R2 to P1 | encoder, first two levels | +1,302 | 10 |
| P1 to P4 | encoder | +1,500 or more | 5 |
| P4 to G | global resolver | +1,222 | 13 |
| G to A1 | action memory address | +1,481 | 4 |
| A1 to A2 | override action select | +1,266 | 10 |

Timing is before placement, without wires, and covers data pins of flops and
macros and every output. The T1 to R1 AND gathers bits from tables spread over
the macro area of a bank, so the +1,390 ps of that stage will shrink once wires
are known.

## Known issues

Each line names a missing check or feature, or a weakness, and its reason.
Tests listed in `dv/known_failures.txt` would run in CI and be reported as
known failures; the list is empty.

- Mutant rows of the units tested only at the top level (front end, range
  checkers, stride tables, resolver, control registers) need a full-size
  top-level build each, so they run only in `make mutants`, outside CI. Of
  them, m1, m2, m3, m4, m20 and m22 were run and killed. m10 (extra table reads
  of a bank the key does not search) survived its test, and its eqy proof on
  the formal-size top level did not finish. m24 and m25 (reset values of hit
  flags read only with the lookup's valid bit) survived their test, and their
  eqy runs on the resolver failed on the mutated register itself, which eqy
  matches by name, so they stand as survivors with no proof yet. m5, m9, m11, m15, m18, m28, m32,
  m33 and m34 have not been run.
- Mutant m30 (reset value of the readback tap bit) is waived: the tap bit is
  read only together with tap valid. Mutants m26 and m27 were proved
  equivalent with eqy. The other rows of the reduction, update engine and
  wrapper units run in CI and are killed.
- The gate-level test of review finding 8 (a rule rewritten with a new action
  and then deleted, on the synthesized netlist with the macro models) is not
  built. The macro models are checked at RTL by the `common` bench only.
- `make formal` (SymbiYosys proof of ordering and update atomicity on the
  two-bank, three-stride, eight-rule build), `make coverage` and `make pnr`
  are not built. The formal-size build elaborates in `make elab`, and the
  update engine bench runs at that size with an atomicity check.
- Timing is checked before placement only, at the slow corner. Hold, the fast
  corner and wire delay are not checked.
- CI takes about 30 minutes here (8 cores), over its ten-minute aim: the two
  full-size top-level benches take several minutes each to compile, and the
  mutant rows in CI build their benches again.
- The testbenches write the RAM arrays through the simulation backdoor, which
  slang reports as a second driver, so they are built with Verilator only.
- The default action is changed only with no key in flight, so its visibility
  window under traffic (interface specification, Section 9.5) is not tested.
- Throughput under a saturating update load is exactly 15 keys per 16 cycles,
  the target, with no margin.
