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
