# Motala-ACL

Motala-ACL holds two IP blocks in SystemVerilog, each usable alone: a packet
classifier (`macl_top`, described first) and a signature matcher
(`macl_sig_top`, section Signature matcher). They share only the wrappers in
`rtl/common`.

The classifier is a five-tuple packet classifier. It
holds 4,096 IPv4 rules or 2,048 IPv6 rules in two banks, matches ports against
explicit ranges, and returns one lookup per cycle at a fixed latency of 16
cycles, whatever the rule set and the update load. Rules are written under
traffic through an AXI4-Lite register interface. The search is the StrideBV
bit-vector method with explicit range checkers of "A Scalable and Modular
Architecture for High-Performance Packet Classification" (Sections 3 and 4),
in its parallel low-latency arrangement.

This is release 1.0 of the classifier. Every feature of the interface
specification is built and tested at the top level, and all seven units
passed their layouts in one `make pnr` on the released tree. The figures
below name the make target that measured each.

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
- `doc/architecture.rst`: pipeline, units, update override, memories, layout
  build.
- `doc/verification.rst`: testbenches, test plan with its cover points,
  coverage targets and formal proofs.
- `doc/design_review.rst`: review findings with their fixes and tests.
- `sw/macl_regs.h`: register header for software.
- `doc/sig/` and `sw/macl_sig_regs.h`: the same documents and header for the
  signature matcher.

## Building and testing

The test command is:

```
make lint elab test coverage formal mutants
```

`.ci/run` installs what it needs, starts every target of that command at
once under the jobserver of one make and ends with a line `N passed, M
failed`. Bench builds, tests, proofs, lint and elaboration steps and mutant
rows each take a slot of that jobserver as one frees up, the longest proofs
and the largest benches first, and coverage starts once the tests are done.
Without `-j`, `make test`, `make formal` and `make mutants` still use every
core. Tools: Verilator 5.052 (with verilator_coverage), slang, Yosys
with read_slang, SymbiYosys with yices, bitwuzla and boolector, eqy, g++ and Python 3. `make synth`,
`make pnr` and `make netlist` run the OpenROAD flow for ASAP7 outside CI,
with `FLOW_HOME` pointing to the flow.

| Target   | What it does                                                         |
|----------|----------------------------------------------------------------------|
| lint     | Verilator -Wall and slang on the shipped file lists of both blocks, waivers in `rtl/lint`, and a C compile of the register headers |
| elab     | Yosys reads the shipped and formal-size builds of both blocks, checks for latches, loops, undriven and multiply driven nets |
| test     | Unit and top-level testbenches on fixed seeds, random initial state, assertions and bound checkers on, coverage data per test |
| coverage | Merges the coverage data of the last `make test`: lines and branches of `rtl/` per unit of each block against 90 %, every cover bin of both test plans, exclusions in `dv/coverage/exclusions.txt` |
| formal   | SymbiYosys proofs of order, progress and update atomicity at the formal size (`dv/formal`), and of the matcher's event flow and lookup path (`dv/sig/formal`) |
| mutants  | Every row of `dv/mutants/mutants.tsv` and `dv/sig/mutants/mutants.tsv` applied to its own copy and run against its test or eqy proof |
| synth    | OpenROAD flow synthesis of the whole top at ASAP7, setup at WC and hold at BC before placement with the worst path of each stage (`SIZE=full` by default; `TOP=sig` for the signature matcher) |
| pnr      | Layout of each unit named in `syn/Makefile` alone, at the layout size and from the one `syn/config.mk` and `syn/constraint.sdc`, then sign-off timing and the check `syn/check_pnr.py` over every unit (`TOP=sig` for the matcher's units) |
| netlist  | Gate-level tests of the synthesized tops of `make synth SIZE=layout` and `make synth TOP=sig SIZE=layout` (run both first with the same `BUILD`; `NETLIST=` and `SIG_NETLIST=` name other netlists), see `dv/netlist/netlist.mk` and `dv/sig/netlist.mk` |

## Measured results

Every figure below was measured by the target named in its row. Simulation
figures are for the shipped build (4,096 IPv4 rules, full tables) unless the
row says otherwise.

| Figure | Target | Measured | Measured by |
|--------|--------|----------|-------------|
| Latency, full table, saturating keys | exactly 16 cycles | 16 for all 3,000 keys | make test (top:latency) |
| Latency with Write rule doorbells saturating the slots | exactly 16 cycles | 16 for all 6,814 keys | make test (upd:saturate) |
| Throughput under that update load | at least 15 keys per 16 cycles | 15.015 keys per 16 cycles (6,569 keys in 7,000 cycles), at least 15 in every 16-cycle window | make test (upd:saturate, top:throughput) |
| Latency of keys accepted after a result stall | exactly 16 cycles | 16 for every key accepted after each of four stalls of 135 to 190 cycles (282 keys each) | make test (top:stall) |
| Doorbell to commit (W to B handshake, four doorbells back to back) | within 300 cycles | 2 to 6 cycles in IPv4 and IPv6 banks; the fourth write-back ends 972 to 974 cycles after its doorbell | make test (upd:burst4) |
| Write-back of one entry after it reaches the head of the queue, saturating keys, readback sharing slots | at most 275 cycles (Write rule) and 35 cycles (other commands), interface specification Section 8.3 | 272 cycles for 30 Write rules, 32 cycles for 6 other commands; a full queue of four Write rules empty 1,090 cycles after its last doorbell (bound 1,100) | make test (upd:queue_drain) |
| QUEUE_FULL refusal with software retrying at once | at most 275 cycles plus one retry | 267 cycles from the first refused W to the accepted W (89 refusals), retries 3 cycles apart | make test (upd:queue_drain) |
| Tests | every test passes | 279 on the CI test list of both blocks (162 of the classifier, 117 of the signature matcher), all passed in the final `.ci/run`; 0 known failures | make test |
| Line coverage of `rtl/` | 90 % per unit | 100 % in every unit (898 of 898 lines) after the exclusions, final `.ci/run` | make coverage |
| Branch coverage of `rtl/` | 90 % per unit | 100 % in every unit (280 of 280 branches), same run | make coverage |
| Cover bins of the test plan | every bin hit | 160 of 160, same run | make coverage |
| Order, latency and progress proofs, formal size | complete | order, progress of intake and progress of the engine proved by k-induction (k = 18); every proof file of both blocks (30) passed in the final `.ci/run` | make formal |
| Update atomicity proof, formal size | depth 90 or induction | complete by k-induction, two proofs: the whole committed rule set (doorbell k=6, state k=2, lookup k=15) and one rule at a time (k=4 to 16); cover points of review findings 4 and 10 reached; bounded port-level proof at depth 26 kept | make formal |
| Mutants | every row killed, equivalent or waived (at most two) | 42 rows: 37 killed, 3 proved equivalent by eqy (m26, m27, m36), 2 waived (m30, m38), in the final `.ci/run` | make mutants |
| Setup at WC, 533 MHz, before placement, shipped build | 0 ps or more | +587.8 ps, no violating endpoint, worst path from the engine queue head to key_ready_o (13 cells) | make synth |
| Hold at BC before placement, shipped build | 0 ps or more | -25.4 ps on 2,981 endpoints with ideal clocks, left to hold repair after clock tree synthesis | make synth |
| Standard cells and macros, shipped build | none | 220,410 cells (30,032 um2), 2,688 fakeregfile_64x64 and 2 fakeram7_2048x39 (635,981 um2) | make synth |
| Setup at WC / hold at BC before placement, whole top at the layout size | 0 ps or more | +766.2 ps / -31.6 ps on 7,794 endpoints (left to hold repair after clock tree synthesis) | make synth SIZE=layout |
| Whole top at the layout size, cells and macros | none | 64,823 cells, 64 fakeregfile_64x64, 1 fakeram7_2048x39 | make synth SIZE=layout |
| Layout of every unit: routed nets, router DRC, setup at WC and hold at BC after routing, 533 MHz | every net routed, no DRC violation, 0 ps or more | 7 of 7 units passed (table below) in one `make pnr` on the released tree, the stride bank alone first and the other six three at a time | make pnr |
| Gate-level reset from X, synthesized layout netlist | every control output known | passed, key_ready_o high 4 cycles after reset | make netlist (netlist-reset) |
| Gate-level update test, synthesized layout netlist | passes | passed: 3,601 results checked against the model with latency 16, each key type hitting each bank in each mode (456 to 1,266 hits), a rule rewritten with a new action and deleted (524 action checks), 34 doorbells with W to B in 2 to 6 cycles | make netlist (netlist-update) |
| CI wall time, machine to itself | about half an hour | 22.8 minutes for both blocks (1,369 s on a fresh clone with an empty HOME and an empty compiler cache, nothing else running; every target started at once: lint 21 s, elab 24 s, formal 450 s, test 1,366 s, mutants 1,251 s for 72 rows and 3 port proofs, coverage 3 s after the tests); 10,110 s of user CPU on 8 cores. An earlier run with a unit layout beside it took 45.4 minutes | .ci/run |

The worst setup path of each stage of the shipped build at WC before
placement, from the same `make synth` run (`timing_stages.rpt`), is given
below. Cells counts the cells between the start and end pins. Timing is
without wires and covers data pins of flops and macros and every output.

| Stage boundary | Worst path | Slack (ps) | Cells |
|----------------|------------|-----------:|------:|
| Inputs to K0 | engine queue head to the K0 key register enable | +983 | 16 |
| K0 to K1 | key valid register to the K1 key register enable | +1,483 | 5 |
| K1 to K2 | K1 source port to the checker hit registers | +1,301 | 10 |
| K2 to K3 | engine queue head to the K3 action operation register | +910 | 16 |
| K3 to T0 | bank write-mask register hold | +815 | 1 |
| T0 to T1 | write-mask register to the register-file macros | +1,008 | 0 |
| T1 to R1 | macro read data to the slice AND | +1,390 | 4 |
| R1 to R2 | readback probe delay line to the readback tap | +1,052 | 16 |
| R2 to P4 | search register to the priority encoder levels | +1,246 | 10 |
| P4 to G | lookup context delay line to the global index | +1,225 | 12 |
| G to A1 | lookup context to the action memory address | +1,438 | 4 |
| A1 to A2 | action index to the action read register | +1,297 | 9 |
| A2 to O | res_ready_i to the result buffer read pointer | +980 | 7 |
| Context delay lines | K3 context to the R1 delay line | +1,430 | 1 |
| Key front end | engine queue head to the credit counter | +982 | 16 |
| Update engine | queue head to the readback stride counter | +776 | 20 |
| Register block | AXI read address to read data | +769 | 12 |
| Range bank | register block command index to the active bounds | +1,091 | 15 |
| Outputs | engine queue head to key_ready_o | +588 | 13 |

The layout of each unit from `make pnr` is given below (`syn/check_pnr.py`
over the sign-off reports `6_signoff.rpt`). Cells are counted after
synthesis. Slacks are the worst of each check after routing, in ps. Run
times are wall times of the flow with three layouts and other builds on the
8-core machine.

| Unit | Cells | Macros | Setup WC | Hold BC | Hold WC | Setup BC | Nets, unrouted | Router DRC | Run time | Result |
|------|------:|--------|------:|------:|------:|------:|------|------:|------:|--------|
| macl_key_frontend (shipped strides) | 6,117 | none | +6.1 | +13.9 | +84.6 | +201.7 | 8,537, 0 | 0 | 76 min | passed |
| macl_range_bank | 11,607 | none | +2.5 | +14.4 | +61.3 | +203.4 | 16,969, 0 | 0 | 107 min | passed |
| macl_stride_bank | 1,652 | 32 fakeregfile_64x64 | +157.9 | +26.0 | +38.3 | +304.7 | 8,606, 0 | 0 | 51 min, alone | passed |
| macl_match_reduce | 9,845 | none | +151.8 | +10.7 | +75.4 | +300.9 | 15,057, 0 | 0 | 38 min | passed |
| macl_resolver | 6,298 | 1 fakeram7_2048x39 | +41.2 | +20.3 | +118.0 | +252.6 | 8,394, 0 | 0 | 26 min | passed |
| macl_update_engine | 11,597 | none | +96.1 | +9.7 | +61.6 | +278.7 | 18,354, 0 | 0 | 26 min | passed |
| macl_csr | 11,737 | none | +6.2 | +17.5 | +85.3 | +184.9 | 18,572, 0 | 0 | 90 min | passed |

The released tree's `make synth` (full and layout size) and `make netlist`
reproduced the figures above to the last digit, and the layouts of the
stride bank and the register block reproduced those of their earlier runs.

## Signature matcher

The signature matcher is the repository's second block, usable alone with
its own top level `macl_sig_top`, register header `sw/macl_sig_regs.h` and
documents in `doc/sig/`. It scans packet payload 8 bytes per cycle for up to
4,096 byte-string signatures of 4 to 32 bytes in three length classes, and
reports every occurrence as an event. Each class is a minimal perfect hash
(hash and displace with a 16-bit pilot per bucket of four keys), so every
lookup costs one pilot read, one entry read and one exact compare, and the
pipeline has no search and no data-dependent stall. It shares only the common
wrappers in `rtl/common` with the classifier.

```
 payload stream                                                              event stream
 (8 bytes, keep, +-----------+   +----------+   +-----------+   +----------+   +-----------+
  last, tag) --->| front end |-->| hash     |-->| index     |-->| verify   |-->| events    |--> tag, match,
                 | credits,  |   | CRC pair,|   | pilots,   |   | entries, |   | records,  |    class, ID,
                 | framing,  |   | seed,    |   | f1+d0 f2, |   | 32-byte  |   | serializer|    offset, end
                 | history   |   | S-box mix|   | (v n)>>16 |   | compare  |   | end event |
                 +-----^-----+   +----------+   +-----^-----+   +----^-----+   +-----+-----+
                       |  window and context delay lines  |          |               |
                       +----------------------------------------------------------+ credits
                       | enable, stopped    seeds   counts | pilot   | entry
                 +-----+-----------------------------------+---------+------------------+
 AXI4-Lite <---->|         control and status: table load and readback, counters       |--> irq
                 +-----------------------------------------------------------------------+
```

Features:

- 1,024, 2,048 and 1,024 signatures in classes of 4 to 7, 8 to 15 and 16 to
  32 bytes, all full at once, random and structured sets alike.
- One 8-byte beat per cycle (34.1 Gb/s at 533 MHz). Every match event leaves
  exactly 16 cycles after the beat holding its last byte when the event port
  is free. Events leave in packet, offset and class order, and each packet
  ends with one end event carrying its length, match count and error flags.
- Event backpressure stops intake through credits and never stretches the
  latency. A beat without events costs no serializer cycle, and a record FIFO
  slack of 16 events absorbs bursts.
- Framing check, a 65,535-byte matching limit, tables loaded and read back
  over AXI4-Lite while stopped, per-class seeds and counts, counters, sticky
  errors and an interrupt.

### Measured results of the signature matcher

Every figure below was measured by the target named in its row, on the
shipped build (8-byte beats, capacities 1,024, 2,048 and 1,024) where the row
names no other size.

| Figure | Target | Measured | Measured by |
|--------|--------|----------|-------------|
| Latency from the accepted beat to its event, port free | exactly 16 cycles (at most 16) | 16 for every such event in every test, for example 771 events in sig:latency and 1,161 in sig:throughput | make test (sig:latency:126, sig:throughput:127) |
| Intake rate within the throughput bound, full capacity | one beat per cycle, no intake stall | 12,525 beats in 12,525 cycles, no stall, with runs whose events exceed their beats by exactly the slack of 16; three-beat packets with two matches in the first beat, 1,200 beats in 1,200 cycles | make test (sig:throughput:127, sig:records:128) |
| Burst beyond the slack of 16 events (24 events a beat) | intake throttled, nothing lost | first stall after 33 beats, 100 beats in 1,623 cycles with the event port busy 2,376 of 2,441 cycles, every event matched the model, then one beat per cycle again | make test (sig:slack_burst:129) |
| Capacity | 4,096 signatures, every class full, random and structured | random, 4-byte counter, ASCII number and shared-prefix sets at full capacity in every class built with the first seed and matched the model | make test (sig:random_full:101, sig:structured_*:102-104, sig_model:selftest:1) |
| Tests of the matcher | every test passes | 117 on the CI test list (60 top-level, among them 5 soak runs of 90,000 cycles mixing reloads, traffic, register accesses, stops and resets, and 7 specification probes; 52 unit and checker bench tests; 4 traffic runs of the gate bench at the layout size and at capacities 4, 8 and 4; the C model self-test), all passed in the final `.ci/run` | make test |
| Mutants of the matcher | 30 rows, every row killed, equivalent or waived (at most two) | 30 rows: 28 killed, 2 proved equivalent (s22 by eqy, s26 by a sequential proof at the ports of `macl_sig_top`), none waived, in the final `.ci/run`. s4, s19 and s40, killed by their unit benches, are also proved equivalent to the matcher at the ports at the formal size | make mutants |
| Line coverage of `rtl/sig` | 90 % per unit | 100 % in every unit (545 of 545 lines), final `.ci/run` | make coverage |
| Branch coverage of `rtl/sig` | 90 % per unit | 100 % in every unit (200 of 200 branches) | make coverage |
| Cover bins of the test plan | every bin hit | 83 of 83, same run | make coverage |
| Event flow proof, formal size | complete | order, one end event per packet, credits, latency of 16 and progress proved by k-induction (k = 1, base depth 4); cover run to depth 40 | make formal |
| Lookup path proofs, 2-byte beats, capacities 8, 16 and 8 | complete, or bounded with the depth stated | all 7 complete: index (latency, count gating, index below the count, pilot broadcast and readback) by k-induction (k = 6) and its formula by induction (k = 1); verify (hit exactly on a length and byte match, ID, latency, broadcast, readback) by k-induction (k = 4); hash against the specification's function in every lane and class and its two column proofs by k-induction (k = 2), with the MixColumns words and the second S-box layer cut and proved apart; about 5 minutes of CPU | make formal |
| Register block proofs | complete | all 6 complete: AXI4-Lite handshakes and responses by abc pdr; reads, outputs, table commands, errors and counters (the wrap at 2^32 included) by induction (k = 1) with bitwuzla, closed by invariants on the block's registers; cover run to depth 12; about 130 s of CPU | make formal |
| Setup at WC, 533 MHz, before placement | 0 ps or more | +59.7 ps, no violating endpoint, worst path from a window register through the class-2 CRC, the seed and the field inverse to the H2 register (25 cells) | make synth TOP=sig |
| Hold at BC before placement | 0 ps or more | -42.3 ps on 8,855 endpoints with ideal clocks, left to hold repair after clock tree synthesis | make synth TOP=sig |
| Standard cells and macros | none | 426,314 cells (53,955 um2), 120 fakeram7_2048x39 (406,437 um2): 112 for the entry tables, 8 for the class-1 pilot tables. With table S-boxes the block had 560,803 cells (66,294 um2) | make synth TOP=sig |
| Setup at WC / hold at BC before placement, layout size (2-byte beats, capacities 256, 2,048 and 256) | 0 ps or more | +311.4 ps (window register through the class-2 CRC, seed and field inverse to the H2 register, 26 cells) / -42.3 ps on 5,255 endpoints, left to hold repair after clock tree synthesis | make synth TOP=sig SIZE=layout |
| Cells and macros at the layout size | none | 100,369 cells (14,380 um2), 30 fakeram7_2048x39 (101,609 um2) | make synth TOP=sig SIZE=layout |
| Gate-level reset from X, synthesized layout-size netlist | every control output known and low through reset | passed: ID read in the first cycle after reset answered 0x4D530100, eight registers at their reset values, pay_ready_o high in the cycle after the B response of ENABLE | make netlist (netlist-sig-reset) |
| Gate-level traffic test, synthesized layout-size netlist | every event matches the model, latency 16 | passed on seeds 60, 61 and 62: 2,003, 2,100 and 2,046 events (607 to 609 packets, 1,396 to 1,491 matches in every class and lane) matched the C model in order, every event that found the port free at 16 cycles, under event backpressure, with two resets in mid-traffic, refused register accesses and packets past 65,535 bytes. Run before the bench's set-up moved into the include it shares with the top-level bench; the RTL runs of the same seeds (sig_layout:traffic) give the same figures after the move | make netlist (netlist-sig-traffic) |
| Table memory | 5.3 Mbit | 5,226,496 logical bits: entry tables 5,152,768 (8 copies), class-1 pilots 65,536 (8 copies), class-0 and class-2 pilots 8,192 in flip-flops (one array each with 8 read ports). The macros hold 9,584,640 bits, 54 % used | make synth TOP=sig |

The worst setup path of each stage of the matcher's shipped build at WC
before placement, from `make synth TOP=sig` (`timing_stages.rpt`), is given
below. Cells counts the cells between the start and end pins.

| Stage boundary | Worst path | Slack (ps) | Cells |
|----------------|------------|-----------:|------:|
| Inputs to I0 | evt_ready_i through the credit return to the credit flag | +628 | 14 |
| I0 to I1 | keep register to the context length | +1,287 | 10 |
| I1 to H1 | key valid to the window register enable | +1,264 | 10 |
| H1 to H2 | window bytes through the class-2 CRC, seed and field inverse | +60 | 25 |
| H2 to H3 | output map, MixColumns and second S-box to the hash register | +568 | 23 |
| H3 to P0 | class count to the P0 valid | +1,082 | 10 |
| P0 to P1 | bucket address through the flip-flop pilot table read | +788 | 14 |
| P1 to M0 | class-1 pilot macro read data through d0 x f2 | +478 | 25 |
| M0 to M1 | f1 + d0 f2 + 256 d1 | +712 | 27 |
| M1 to M2 | class count through v x n to the index register | +431 | 29 |
| Index table port | pilot macro read data to the readback register | +1,248 | 6 |
| M2 to E0 | table select to the entry address | +1,394 | 9 |
| E0 to E1 | table valid to the entry macro chip enable | +1,308 | 2 |
| E1 to C1 | entry macro read data to the length check | +1,359 | 5 |
| C1 to C2 | byte mismatches to the hit and ID registers | +1,417 | 6 |
| Verify table port | entry macro read data to the readback register | +1,389 | 5 |
| C2 to R | evt_ready_i to the record store | +473 | 17 |
| R to O | evt_ready_i to the event register | +801 | 11 |
| Delay lines | front end context to the context delay line | +1,669 | 2 |
| Register block | evt_ready_i through the event statistics to the framing error counter | +440 | 13 |
| Reset synchronizer | first to second stage | +1,707 | 1 |
| Outputs | enable register to pay_ready_o | +1,115 | 3 |

The matcher's unit layouts from `make pnr TOP=sig` are given below, in the
form of the classifier's table. The front end and the events unit were laid
out from the tree of the matcher's mutant and S-box work, whose front end,
hash, index, verify and events RTL is the same as this tree's, and the other
four from this tree's register block split. Four of the six units passed;
the index and the hash are described in the known issues. Run times are wall times on
the 8-core machine shared with other layouts and builds.

| Unit | Cells | Macros | Setup WC | Hold BC | Hold WC | Setup BC | Nets, unrouted | Router DRC | Run time | Result |
|------|------:|--------|------:|------:|------:|------:|------|------:|------:|--------|
| macl_sig_frontend (shipped size) | 1,986 | none | +104.4 | +15.8 | +76.7 | +280.0 | 3,172, 0 | 0 | 8 min | passed |
| macl_sig_csr (shipped size) | 6,008 | none | +33.3 | +13.6 | +76.6 | +283.0 | 9,001, 0 | 0 | 94 min | passed |
| macl_sig_verify | 3,985 | 28 fakeram7_2048x39 | +17.3 | +24.2 | +85.1 | +245.1 | 11,796, 0 | 0 | 239 min | passed |
| macl_sig_index | 24,442 | 2 fakeram7_2048x39 | +50.3 after global routing | | | | | | | not finished: global routing without overflow, detailed routing not run (see known issues) |
| macl_sig_events | 26,773 | none | +17.4 | +16.5 | +57.3 | +107.0 | 30,583, 0 | 0 | 89 min | passed |
| macl_sig_hash | 31,759 | none | +114.6 after global routing | | | | | | | not finished: global routing without overflow, detailed routing not run (see known issues) |

## Known issues

Each entry names a missed target, a missing check or a weakness, with its
reason. No feature is missing, and no fault is known that corrupts data or
hangs the block. A test listed in `dv/known_failures.txt` would still run in
CI and be reported as a known failure. That list is empty.

- The stride bank's clock skew is large though timing is met: the clock
  latency at WC is about 300 to 540 ps at the macros and 300 to 700 ps at
  the registers, because its macro clock tree is not balanced to the
  register tree (architecture specification, Section 9.5). Its layout needs
  the machine to itself (12.3 GB at detailed routing), and the register
  block's takes 90 minutes, most of it in detailed routing.
- The layout is made unit by unit, because the whole top has 64,741 cells
  at the layout size, past the 40,000 up to which the flow lays out a block
  whole. The wires between units, the reset net from the synchronizer and
  the balancing of the units' clock trees are left to the integrating
  design, which has 50 ps of every period for them (architecture
  specification, Section 9.2). No routed netlist of the whole top exists, so
  the gate-level tests run on the synthesized netlist only.
- Hold at BC before placement fails on data pins: -25.4 ps at full size
  (2,981 endpoints) and -31.6 ps at the layout size (7,808 endpoints), from
  the 40 ps clock uncertainty and the 50 ps hold time of the macros with
  ideal clocks. These are left to the flow's hold repair after clock tree
  synthesis, as in the unit layouts.
- The atomicity proofs are complete at the formal size, but the step from
  the proved properties to the visibility window of the interface
  specification (Section 8.2) is a written derivation, not a tool-checked
  property (`dv/formal/atomicity/README.rst`, Sections 3.1 and 3.8). Both
  use bitwuzla where yices had not finished after about 10 minutes.
- Only part of the atomicity invariants run in simulation. The queue
  invariants of the whole-set proof and the per-rule invariants for index 0
  are bound into the benches. The table and action-memory invariants need
  the committed rule set, which the benches do not know, because they preload
  tables behind the port.
- The atomic take-over of a checker bound set by Commit checkers is not in a
  proof, because at the formal size the checker hits lie outside the key. It
  is checked in simulation (upd:commit_shadow).
- CI has little room left under its half-hour aim on a shared machine. It
  keeps the 8 cores busy, and a run with a unit layout beside it took 45.4
  minutes. The mutant target is the longest chain: the three port proofs of
  the matcher run before the rows, and the 13 rows of the matcher's register
  block each rebuild the full top-level bench. Running the port proofs
  beside the rows, or rows on a smaller bench, would shorten it; neither was
  done.
- The atomicity checker bound into the simulation benches skips a result that
  leaves before the B response of the write it races (BREADY held low),
  because the outcome after that write is not known yet. The update
  scoreboard checks those results against the visibility window instead.
- The matcher's layout is not complete: the index and the hash miss after
  two attempts each. `make pnr TOP=sig` lays out its six units alone at the
  layout size (2-byte beats, capacities 256, 2,048 and 256; the front end and
  register block at the shipped size). Four units passed (table in the
  matcher's section). The index (24,442 cells) and the hash (31,759 cells)
  were placed, given clock trees and globally routed without overflow, with
  +50.3 ps and +114.6 ps of setup slack at WC after global routing, but their
  detailed routing, 11 to 12 GB each, could not run beside the verify unit's,
  which needed 16.8 GB and 168 minutes. In the first attempt the index
  stopped with 3,290 violations left in its second pass of detailed routing,
  and the hash was stopped after 6 minutes. The verify unit's die of 482 by
  396 um, sized for two rows of seven facing macro pairs, holds only 3,985
  cells, and the router's memory and run time follow the die, so a tighter
  macro array would free the machine for the others. The stopped-state gate
  and the delay lines of the top level are in no unit layout.
- The matcher's H1 to H2 stage has only +59.7 ps of setup slack at WC
  before placement at full size, since the composite-field S-box replaced
  the tables (+627 ps with tables). The path runs from a window register with
  1,560 endpoints through the class-2 CRC, the seed and the field inverse.
  Registering the window per lane or taking the CRC's first XOR level into
  H1 would widen it; neither was done, and the full-size hash has not been
  laid out.
- The matcher is larger than it needs to be. The flip-flop pilot tables of
  classes 0 and 2 need 16 read ports of 256 words (about 66,000
  multiplexers), and the record store of 32 records of 459 bits is in
  flip-flops. Both are 4,096 bits or less per table, so the RAM wrappers keep
  them in flip-flops, and a macro for them would need a change to the common
  wrappers that the classifier's release shares. The S-boxes of the hash are
  composite-field circuits of about 220 to 300 cells each, where the
  synthesis maps them for speed, several times the gate count of the
  published circuit.
- The matcher's hold at BC before placement fails by -42.3 ps on 8,855
  endpoints with ideal clocks, the same case as the classifier's, left to
  hold repair after clock tree synthesis.
- Three mutant rows of the matcher (s4 in the front end, s19 in verify, s40
  in the index) change nothing at the ports of `macl_sig_top`, as proved at
  the formal size (`dv/mutants/README.rst`, Section 8.5), so only their unit
  benches kill them. The same kind of proof makes s26 equivalent. These
  proofs were not run at the shipped size, and each takes 7 to 10 minutes of
  CPU in `make mutants`.
- The specification probes (`sig:framing_kinds:160` to `sig:record_hold:166`)
  were run against seven faults planted in copies of the design (verification
  plan, Table 12). The fault aimed at `enable_pulse` was caught by the bench's
  closed-port check before any pulse, so the pulse check itself has not been
  seen to fail, and `enable_race` had no fault of its own. `record_hold` took
  its expected record count from the design package and missed a deeper
  record FIFO; it now uses the specified 32.
- Some exact figures of the interface specifications are read from the RTL
  and not checked exactly by any test. In the classifier's, the R response
  and the B response of a write other than a doorbell (Section 9.1) are
  bounded only by the bench's time-out, and RB_STATUS.MODE and INDEX are
  compared with the model in DONE only (Section 10). In the matcher's,
  stopped_rise:133 checks only that STATUS.STOPPED does not rise before the
  cycle that Section 8.1 gives. No test of either block applies a reset pulse
  with no clock edge inside it.
- The exact cycle of a forced bubble (classifier interface specification,
  Section 7.1) is checked only by `top:bubble_reset` and
  `top_macro:bubble_reset`, for the first two bubbles of a doorbell rung after
  a reset. Elsewhere the port checker checks only that forced bubbles are at
  least 16 cycles apart and fall only while updates are expected, so a bubble
  held back or left out under load is seen only through the write-back bounds.
- `make mutants` with an `ONLY` pattern that selects no row reports 0 passed,
  0 failed and exits with success. CI sets no pattern.
- The 1,024-deep entry tables fill half of each 2,048-word macro, so the
  matcher's 120 macros hold 9.6 Mbit for 5.2 Mbit of tables.
- The matcher's top-level bench repeats about 40 lines of the classifier
  bench's AXI4-Lite master and interface, and the index and verify lookup
  proofs share the shape of their table trackers. The matcher's macro
  placement script repeats about 30 lines of the stride bank's. They were not
  merged into common libraries, because the classifier's benches and scripts
  are part of its release. The duplicates check reads no `.svh` file, so the
  bench includes were compared by eye.
