=====================================
Signature Matcher Design Review
=====================================

1 Method
========

The plan of the signature matcher was reviewed before design work by a
reviewer who had only the requirements and the plan. The reviewer worked
concrete cases through it (ordinary operation, limits, mode changes and
budgets) and checked the hash construction numerically by building tables for
structured and random sets. The plan was fixed for every finding, and the
architecture and interface specifications describe the fixed design.

Once the matcher passed its tests, the RTL of the front end, index, verify,
events, register block and top level was read line by line against the
interface specification by a designer who wrote none of it. Rows 4 on give
its findings, including cases that were worked through and found to hold.
The hash unit was left out of this reading.

2 Findings
==========

Table 1 lists the findings with their severity, fix and covering tests. Test
names are bench:test:seed as registered in the make fragments.

.. table:: Table 1. Review findings

   ==  ==================================================  ========  ==================================================  ==============================================
   No  Failing case                                        Severity  Fix                                                 Covered by
   ==  ==================================================  ========  ==================================================  ==============================================
   1   Class 0 filled with the strings "0000" to "1023"    High      The CRC pair is XORed with a per-class seed and     sig:structured_counter:102,
       found no displacement for a two-key bucket with               mixed by an S-box layer, MixColumns and a second    sig:structured_ascii:103,
       six entries free. Counters, ASCII numbers and                 S-box layer. The table builder retries seeds.       sig:structured_prefix:104 (every class at
       strings sharing a prefix failed alike in every                                                                    full capacity against the model);
       class, because linear hashes put an affine set                                                                    sig_model:selftest:1 (every set kind at 100 %
       into buckets of one shape, and no seed existed.                                                                   and 70 % load, the review's failing set
                                                                                                                         included)
   2   Three-beat packets with two matches in the first    Medium    A beat without events writes no record and returns  sig:throughput:127, sig:latency:126,
       beat gave three events in three beats but needed              its credit at stage R. The record FIFO is 16        sig:records:128, sig:slack_burst:129;
       four serializer cycles, so intake fell to three               entries deeper than the credit round trip, and the  sig_events:throughput:7, sig_events:eventless:5,
       beats in four and a later match left one cycle                throughput target is stated over every run of       sig_events:overslack:9; make formal (flow
       late with the port free.                                      beats.                                              proof of the front end and events units)
   3   With traffic at one beat per cycle, a readback of   Medium    Every table, count and seed access, read or write,  sig:busy_traffic:117, sig:busy_idle:118,
       copy 0 stole lane 0's lookup or waited forever,               is accepted only while stopped and refused with     sig:disable_reload:116, sig:readback:119
       and a count write with enable set and no traffic              SLVERR otherwise. Readback has its own registers.
       was taken as idle, so the next packet used pilots
       built for another count.
   4   A read arrives while a write has its address taken  Low       None in the RTL. The interface specification,       sig:split_write:134 (address or data held back
       but not yet its data. The register block serves               Section 9.1, now says that a write is waiting       while reads are answered, and offered during
       the read first, because it counts a write as                  once both its address and its data have been        a read)
       waiting only once its address and data are both               taken.
       held. The specification does not say when a write
       is waiting.
   5   An end event with framing_err is handed over in     Low       None in the RTL. Section 9.3 now says that an       sig:framing_clear:135 (a scan of the write
       the cycle in which software writes 1 to                       error in the cycle of a write that clears its       timing that must put one clear in the cycle of
       ERR_STATUS.FRAMING. The register block keeps the              bit leaves the bit set.                             the end event, and the clears around it)
       bit set, and the interrupt with it, because a new
       error is applied after the clear. The
       specification does not say which wins.
   6   A TBL_CMD write sets bit 11, just above INDEX,      Low       None in the RTL. Section 9.4 now says that bits     sig:tbl_cmd_unused:136 (every unused bit set
       with INDEX below the limit. The register block                of TBL_CMD outside its fields are ignored.          in reads, writes and refusals of both tables
       ignores every bit outside the fields and runs the                                                                 in every class)
       command. The specification does not say whether
       such bits are ignored or refused.
   7   The top level was not in the Verible format of the  Low       Formatted with verible-verilog-format. The logic    make lint; the sig bench tests.
       other units, against the house style.                         is unchanged.
   8   The register block gave the capacity check, the     Low       Every width, code and field is named, in a package  make lint, make elab and every sig test;
       class tables, the strobes and the response codes              of the register block or as a module constant. The  mutants s1 to s3 and s6 to s15 (all killed);
       literal widths instead of named ones.                         block is split into its AXI4-Lite port              ABC dprove of a miter of the block against the
                                                                     (macl_sig_csr_axi), its table staging, command and  earlier file, which found them equivalent at
                                                                     readback (macl_sig_csr_table), and the register     the ports (run once, not in CI)
                                                                     file with the decode, checks, counters and
                                                                     interrupt (macl_sig_csr). The 13 mutant rows moved
                                                                     to the new lines with the same faults.
   9   At one beat per cycle with the event port ready, a  None      None needed. The slack of 16 in the interface       sig_events:throughput:7 and :8 (largest
       run whose events exceed its beats by exactly 16               specification is exact.                             backlog exactly 16, no stall),
       was worked through the credit loop. At the worst                                                                  sig:exact_slack:153 (excess exactly 16 over
       edge 14 beats lie between I0 and C2 and 17 records                                                                runs at the top level, no stall),
       hold events not yet sent, which leaves one of the                                                                 sig_events:overslack:9, sig:slack_burst:129.
       32 credits, so intake never stalls. A run with one
       event more can stall it.
   10  A COUNT write followed by ENABLE. The index unit    None      None needed.                                        sig_index:counts:4, sig:disable_reload:116;
       reduces with a registered copy of the count, one                                                                  assertions ConfigHeldWhileRunning_A and
       cycle behind the register. The copy settles at                                                                    CountOnlyWhenIdle_A.
       least two cycles before the earliest ENABLE write
       can take effect, and counts change only while
       stopped, so no lookup sees a stale count.
   11  A reset in mid-packet with random initial state.    None      None needed. Only the datapath and these qualified  frontend:reset:7 and :8 (at least 20 resets
       The front end does not reset the first, last and              flags are left without reset.                       inside a packet at each width),
       keep flags of stage I0, but it reads them only                                                                    sig:reset_traffic:121 (at least 2 of its 3
       under the beat valid, which is reset, and the                                                                     resets inside a packet), sig:random_init:123
       first beat after reset starts a packet and clears                                                                 and :124.
       the history.
   ==  ==================================================  ========  ==================================================  ==============================================

3 Checked and found to hold
===========================

The reviewer also checked these points of the plan and found no fault: every
value of v is reachable from every bucket for an odd f2, every index lies
below the loaded count and a count of 0 is gated, 4 bits of pilot per
signature suffice once the hash is nonlinear, the eight table copies need
5.28 Mbit, and 8 bytes per cycle at 533 MHz give 34.1 Gb/s. The stage budget
of each multiply, the CRC trees, the 256-bit masked compare and the event pick
each fit one stage, and 14 nominal stages fit within 16. At most one match
per class can end at one offset, and 31 bytes of history suffice for a
32-byte signature ending in lane 0.

The reading of the RTL found these rules implemented as specified: the
framing check, the packet length and its saturation, the last matching offset
of 65,534 and the valid length of every lane, the bucket, displacement and
range reduction of the index with the gate on a count of 0, the compare of
B[0] to B[len-1] under the length check, the event order and the end event
with its saturating match count, the credit count and the stopped state, every
register address and strobe rule, the refusals in their specified order, the
wrapping counters, the sticky error bits, the interrupt timing, and the reset
values with every port closed in reset. Every unit carries assertions on its
handshakes, FIFOs and invariants, resets its control state, and has neither a
divide on signals nor a loop over a RAM.
