======================================
Signature Matcher Verification Plan
======================================

1 Environment
=============

The block is verified at the top level in one testbench, ``tb_sig``, which
drives ``macl_sig_top`` through its own ports only. A payload driver sends
packets with idle cycles inside and between them, an event monitor applies
random backpressure, and an AXI4-Lite master with random channel delays loads
the tables through the table command. Every accepted beat is fed to a C
reference model over DPI, written from the interface specification. The
model is a direct search: for each packet, each end offset and each loaded
signature in class order, it compares the bytes. Every event is compared in
order with the model's on all fields, and the test fails on a missing or
extra event, on a wrong register response, on an assertion or on a
watchdog. A register predictor computes each AXI response from the order of
checks of the interface specification (Section 10.2). It expects the
readback registers to read 0 from reset until the first table read, and a
table, count or seed access to be refused for BUSY while ENABLE is clear and
a packet is still open or an event still outstanding at the response. A
guarded access made while ENABLE is clear and neither holds fails the test,
because the stopped state of its cycle cannot be told.

The driver, monitor, master, predictor and scoreboard are classes of the
package ``macl_sig_tb_pkg``, each in its own file in ``dv/sig/tb``. The
clock, the design and its connection to the bench interface, the
construction of the classes from the test seed and the reset task are in
``macl_sig_bench.svh``, which ``tb_sig`` and the gate bench ``tb_sig_gate``
both include. The bench module ``tb_sig`` adds the port checkers and the
tasks that the tests share. The tests themselves are grouped by subject in
the files of ``dv/sig/tb/tests`` (traffic, framing and limits, registers,
races, reset, targets and soak), which ``tb_sig`` includes, and
``dispatch.svh`` there maps each test name to its task.

Two watchdogs end a test that hangs. The first fails any test that reaches
3,000,000 cycles (``+WATCHDOG=<cycles>`` sets another limit). The second
fails a test once neither a payload beat is accepted nor an event is handed
over for 20,000 cycles while events are expected, or while beats wait with
the matcher enabled. The longest such stretch in a passing test is 409 cycles
(``soak_reset:211``, under heavy event backpressure), and every test reports
its own longest stretch in its log.

The signature sets and the tables are built in C on fixed seeds, and every
class is built with a nonzero seed chosen by the test. The table
builder follows Section 6 of the interface specification: buckets largest
first, a pilot search over the 65,536 values of each bucket, and a seed
retry. It fails with an error when a set cannot be built. A second
computation of the index, written separately (CRCs bit-reversed and most
significant bit first, the S-box from the field inverse, 64-bit arithmetic),
checks after every build that each signature lands on its own entry and that
every entry below the count is written once.

Every test runs on a fixed seed from random initial state
(``--x-assign unique --x-initial unique``, ``+verilator+rand+reset+2``) with
the assertions of every module on and the flow checker of Section 4 bound
into the top level. The benches are listed in Table 1. The index and events
units are the hardest and have full unit benches, and the others have short
ones with their own references.

.. table:: Table 1. Testbenches

   =================  ==================  ==========================  ================================================
   Bench              Top                 Size                        Checks
   =================  ==================  ==========================  ================================================
   sig                tb_sig              Shipped                     Events against the model, registers, latency,
                                                                      throughput, reset
   sig_index          tb_sig_index        Shipped and formal          Index against a separate implementation of
                                                                      Section 6.3, pilot port, latency of 5
   sig_verify         tb_sig_verify       Shipped and formal          Hits, IDs and length checks, entry port
   sig_verify_macro   tb_sig_verify       Shipped, macro models       As sig_verify on the RAM macro models
   sig_events         tb_sig_events       Shipped                     Records, order, counts, credits, latency of 2,
                                                                      slack, reset, against a reference queue
   sig_events_small   tb_sig_events       Formal                      As sig_events
   hash               tb_sig_hash         Shipped and formal          Hashes of every lane and class against a C
                                                                      implementation of Section 6.2
   frontend           tb_sig_frontend     Shipped and formal          Windows, valid lengths, context, credits. The
                                                                      reset tests fail with fewer than 20 resets
                                                                      inside a packet at either width
   sig_flow           tb_sig_flow         Formal                      Flow checker on front end and events
   sig_flow_full      tb_sig_flow         Shipped                     As sig_flow
   sig_small          tb_sig_gate         Capacities 4, 8 and 4,      Traffic test of Section 6.2 on seed 142, with
                                          2-byte beats                one bucket in classes 0 and 2
   =================  ==================  ==========================  ================================================

``sig_model:selftest:1`` runs the C model, builder and index check alone: the
hash vectors of the specification, every set kind built at full and at 70 %
load in every class, forced seed retries, faults planted in tables, and
hand-made packets with expected events written from the specification.

2 Coverage
==========

2.1 Metrics
-----------

``make test`` builds every bench of the signature matcher with Verilator
line, branch and user coverage, and every test writes its own data file.
``make coverage`` merges these files with those of the classifier through
``verilator_coverage`` and reports each folder under ``rtl/sig`` as a unit,
with a total of its own beside the classifier's. It needs no build or run of
its own. The targets are given in Table 2.

.. table:: Table 2. Coverage targets

   ==========  ========================================================  ======
   Metric      Counted                                                   Target
   ==========  ========================================================  ======
   Lines       Source lines of ``rtl/sig`` reached by any test of any     90 %
               bench, per unit (folder under ``rtl/sig``) and in total
   Branches    Verilator branch points (both arms of every ``if`` and     90 %
               conditional operator), per unit and in total
   Cover bins  Every bin of Table 4 and every cover property of the       Every
               signature matcher RTL                                      bin
   ==========  ========================================================  ======

A line reached at any size counts, so the formal-size benches
(``sig_events_small``, ``sig_flow``) add to the shipped ones. The shared
wrappers of ``rtl/common`` are counted once, as the unit ``common`` of the
classifier. The top level and the package hold only instances, continuous
assignments and constants, so they carry no line or branch point and are not
listed. The model self-test (``sig_model:selftest:1``) is a C program and
writes no data file. It is named in ``NOCOV_TESTS``, and a missing data file
of any other test fails the check, as does a data file of a test named there.

Table 3 gives the figures of the final CI run, which the README quotes.

.. table:: Table 3. Coverage results

   ============  ==============  ======  ==============  ======
   Unit          Lines           %       Branches        %
   ============  ==============  ======  ==============  ======
   sig/csr       213 of 213      100.0   106 of 106      100.0
   sig/events    86 of 86        100.0   18 of 18        100.0
   sig/frontend  72 of 72        100.0   36 of 36        100.0
   sig/hash      43 of 43        100.0   12 of 12        100.0
   sig/index     70 of 70        100.0   16 of 16        100.0
   sig/verify    61 of 61        100.0   12 of 12        100.0
   Total         545 of 545      100.0   200 of 200      100.0
   ============  ==============  ======  ==============  ======

2.2 Exclusions
--------------

Exclusions share ``dv/coverage/exclusions.txt`` with the classifier, with the
same rules. The signature matcher has one kind. The constant functions of
the CRC (``shift_bit``, ``crc_matrix`` and ``crc_offset`` in
``macl_sig_crc``) are called only to set localparams. Verilator evaluates
them at elaboration, so the counters of their 20 lines never run. The XOR
trees built from them are covered and checked by the hash vectors. No
reachable line or branch of the block is excluded.

2.3 Cover points
----------------

The cover points of the test plan are covergroups and cover properties in
``dv/sig/coverage/macl_sig_cover.sv``, bound into ``macl_sig_top`` in the
top-level bench. They observe the ports and, where a port does not show the
case, the credit counter, packet state, hits and register decode of the
units. Cover properties in the RTL of the front end, events unit and
register block complete the list. Table 4 gives each case of the plan with
its cover points and the tests that reach it.

.. table:: Table 4. Cover points

   ====================================  ==============================================  ===========================================
   Case                                  Cover points                                    Tests
   ====================================  ==============================================  ===========================================
   A match in every lane and class       ``match_cg.lane_x_class`` (24 bins)             sig:lanes, sig:random_full
   A match at the first possible         ``first_offset_cg.cls`` (offsets 3, 7 and 15)   sig:edges, sig:every_offset
   offset of each class
   A match at the last byte of a packet  MatchAtLastByte_C                               sig:edges, sig:lanes
   A beat with every hit set             EveryHitInBeat_C                                sig:every_offset, sig:slack_burst,
                                                                                         sig:count_saturation
   Empty packet                          EmptyPacket_C, EmptyLastBeat_C                  sig:short_packets, frontend:random
   One-byte packet                       OneBytePacket_C                                 sig:short_packets, sig:boundary
   Framing error on a non-last beat      FramingNonLastBeat_C, FramingError_C            sig:framing, frontend:framing
   Framing error on a last beat          FramingLastBeat_C, FramingError_C               sig:framing, frontend:framing
   Oversize packet                       OversizeEnd_C, Oversize_C                       sig:oversize, sig:count_saturation
   Credit stall, ENABLE set and no       CreditStall_C, CreditsExhausted_C               sig:every_offset, sig:slack_burst,
   credit left                                                                           frontend:starve
   Record store full                     StoreFull_C                                     sig:count_saturation, sig_events:dense
   Event backpressure                    EventBackpressure_C                             sig:backpressure
   Table access refused while running    TableRefusedRunning_C, RefusedBusy_C            sig:busy_traffic, sig:busy_idle
   Each table kind read back, per class  ``table_read_cg.kind_x_class``, PilotRead_C,    sig:readback
                                         EntryRead_C
   Reset in mid-packet                   ResetMidPacket_C                                sig:reset_traffic
   ====================================  ==============================================  ===========================================

The first possible offset of a class is the key length minus one, reached by
a signature of that length at the first byte of the packet. A match at the
last byte is counted at the end event, when the offset of the packet's last
match event is one below its length. The other cover properties of the RTL
(register refusals and table commands, AW and W order, drain after a disable,
record handover, double credit return, count saturation and every key valid)
are counted with these.

3 Tests
=======

Table 5 lists the top-level tests. Each runs on the seed named with it and
loads its tables through the registers.

.. table:: Table 5. Top-level tests

   ========================  ===========================================================================
   Test                      Stimulus and check
   ========================  ===========================================================================
   random_full:101           Random sets filling every class to capacity, random packets
   structured_counter:102    4-byte counters in class 0, counters in classes 1 and 2, full capacity
   structured_ascii:103      ASCII decimal numbers in every class at full capacity
   structured_prefix:104     Strings sharing a long prefix in every class at full capacity
   lanes:105                 Signatures ending in every lane and spanning beats
   edges:106                 Matches at the first possible offset and at the packet's last byte
   suffix:107                A class-0 signature that is the suffix of a class-2 one
   near_miss:108             Payloads differing from a signature in one byte
   every_offset:109          A payload in which a signature matches at every offset (intake throttled)
   boundary:110              Back-to-back packets where a signature would span the boundary
   short_packets:111         Empty and one-byte packets, empty last beats
   framing:112               Framing errors on non-last and last beats, FRAMING counter
   oversize:113              Packets past 65,535 bytes
   count_saturation:130      A packet with more than 65,535 matches
   garbage_tables:131        Random pilots and entries that hold no built set, at random counts: one
                             end event per packet with its length and flags, order, latency, and every
                             match event naming an entry whose bytes end at its offset
   partial_sets:132          Sets below capacity in every class (counts such as 1, 3 and 2,047)
   idle_gaps:114             Idle cycles inside packets
   backpressure:115          Random event backpressure with long stalls
   disable_reload:116        Disable in mid-packet, reload of every table, enable
   busy_traffic:117          A full set loaded and read back before ENABLE, then every table, count and
                             seed access while enabled with traffic: SLVERR, BUSY, read data 0, traffic
                             undisturbed
   busy_idle:118             The same while enabled with no traffic
   readback:119              Readback of every table kind in every class
   register_errors:120       Every refusal of Section 10.2, strobes, W1C, unmapped addresses. An entry
                             write refused for its length is followed by a read of the same entry, which
                             must return the loaded word
   reset_traffic:121         Three resets in mid-traffic, reload, traffic. Two resets wait for an open
                             packet, and the test fails unless at least two fall inside a packet
   reset_first_cycle:122     An AXI access and a payload beat offered in the first cycle after reset
   random_init:123, 124      Random initial state, reset, load and traffic
   irq_counters:125          Interrupt edges, mask, PACKETS, MATCHES and FRAMING against the model
   stopped_rise:133          STATUS.STOPPED never read as set before the cycle after the edge on which
                             the last event is taken
   split_write:134           Writes with the address or the data held back while reads of the same
                             register are answered with the old value, and with the held channel
                             offered just after a read is taken, then the new value read
   framing_clear:135         A FRAMING end event and a clear of FRAMING scanned over each other's
                             cycle: the bit and irq_o stay set when both fall in one cycle, and follow
                             the later of the two otherwise
   tbl_cmd_unused:136        TBL_CMD with every unused bit set in pilot and entry reads, writes and
                             refusals of every class, against the outcome with the bits clear
   readback_hold:140         Readback registers against the built words after entry and pilot reads in
                             every class, after table writes over the entry and bucket read, during
                             traffic and after a stop
   readback_reset:141        Readback registers read 0 after resets in traffic and while stopped, after
                             table writes, and for each kind until its own first table read
   latency:126               Latency of every event that finds the port free (Section 5.4)
   throughput:127            Traffic within the bound of Section 5.5 at full capacity, ending with 20
                             runs whose events exceed their beats by exactly 16. The largest excess
                             must be 16, and no intake stall is allowed
   records:128               Three-beat packets with two matches in the first beat
   slack_burst:129           A burst beyond the slack: intake throttled, nothing lost, full rate after
   soak:201, 202, 203        Random sets of any size in every class, from empty to full, reloaded class
                             by class after stops inside packets, with every kind of traffic, backpressure
                             and register access at once (Section 3.1)
   soak_reset:211, 212       As soak, with resets at random times in traffic, table loads and stops
   ========================  ===========================================================================

Each finding of the design review has its tests (design review, Table 1).

3.1 Soak tests
--------------

The soak tests run rounds until a budget of 90,000 cycles is spent. Each
round gives some classes a new set of random size and kind, the same set
under a new seed, or no signature at all, and leaves the others as they are.
It loads only what changed, writing seeds and counts whole or byte by byte,
with refused accesses in between, and reads a sample of pilots, entries,
counts and seeds back. Traffic then runs under one of several backpressure
and idle-cycle profiles. Packets are 0 to 400 bytes long, rarely longer than
65,535 bytes, and carry signatures planted in chosen lanes, at the first
possible offset and at the last byte, near misses, signatures of retired sets
and framing errors on one or two beats.

Register accesses run alongside the traffic. They include refused table,
count and seed accesses, decode errors, staging and interrupt enable writes,
and reads of PACKETS, MATCHES, FRAMING and ERR_STATUS. Each such read must lie
between the values the model gives before and after it. ``irq_o`` is compared
with ERR_STATUS and IRQ_ENABLE in every cycle in which no register access is
open and the prediction has held for three cycles. A round ends with ENABLE
cleared inside a packet, sometimes set again before STOPPED rises, or with a
stop once every event is out, where the counters must equal the model's.

When a round stops with events of its traffic still to come, the event port
is held from before the write that clears ENABLE until 1 to 3 table, count
or seed accesses have been answered. The events cannot leave meanwhile, so
the matcher cannot stop, and each access must be refused with SLVERR and
BUSY, a refused read with data 0. BUSY is cleared ahead of these accesses
and ERR_STATUS is read after them. Every round stops with its traffic still
flowing until one such access has been made, and a soak test that ends
without one fails. Table 6 gives the figures that the soak tests printed in
their last run.

.. table:: Table 6. Soak results

   ===================  ======  ======  =============  =================  =================
   Test                 Rounds  Resets  Stops inside   Refused while      Refused while
                                        a packet       stopping (stops)   running
   ===================  ======  ======  =============  =================  =================
   soak:201             4       0       3              8 (3)              386
   soak:202             12      0       4              8 (4)              458
   soak:203             7       0       4              11 (4)             389
   soak_reset:211       28      17      6              8 (7)              535
   soak_reset:212       23      14      5              12 (7)             252
   ===================  ======  ======  =============  =================  =================

A stop with no packet open but events still outstanding also gets these
accesses, so a test can count more such stops than stops inside a packet.
On a copy of the register block that refused table, count and seed accesses
only while ENABLE was set, ``soak:201`` failed at the first of these accesses
(OKAY where SLVERR was expected).

``soak_reset`` cuts the rounds with a reset during traffic, during a table
load, while the matcher stops, or at a random cycle. After each reset every
register is read against its reset value (the readback registers read 0), an
access may be offered in the first cycle out of reset, and the matcher may be
enabled with every count still 0, when no packet may match. The classes whose
load the reset cut are then loaded again. Traffic is checked against a model
started from scratch, and the tables that the reset left are read back in
later rounds.

A count write with a bit set above bit 11 is refused, and both the soak and
the register predictor of the bench expect that from the whole written word.

4 Formal proofs
===============

``make formal`` proves the event flow of the front end and the events unit at
the formal size (2-byte beats, 32 records) by k-induction, with the hash,
index and verify units replaced by a delay line whose hits and IDs are free
inputs. The properties cover event order and fields, one end event per
packet, nothing lost or duplicated, the credit and record invariants, the
latency of 16 cycles and the progress of both ports. The same properties run
as concurrent SVA in every top-level test. ``dv/sig/formal/README.rst`` gives
the harness, the properties, the run times and the faults planted on copies
to show that each proof can fail.

The lookup path is proved unit by unit at the formal size (2-byte beats,
capacities 8, 16 and 8) against reference functions written from Sections
5.3 and 6 of the interface specification. Every lookup proof is complete. The
index proof, by k-induction, covers the lookup valid 5 cycles after the key
and its gate by the count, the index range, the broadcast pilot writes as
every lane reads them and the pilot readback. A second index proof, by
induction, covers the index formula for any pilot word. The verify proof, by
k-induction, covers the hit rule with its length check, the IDs, the latency
of 4 cycles, the broadcast entry writes and the entry readback. The hash is
proved in three parts: the CRC trees and the S-box module against the
reference for all inputs, the first S-box layer and MixColumns of every lane
and class, and the whole unit with every lane and class at once, with the
MixColumns words and the second S-box layer tied to their proved references.
The last two parts are proved by k-induction. The same properties run as
concurrent SVA when the lookup checkers are bound into a bench. "Signature
Matcher Formal Proofs of the Lookup Path" gives the harnesses, the
assumptions, the run times, the planted faults and the limits.

The register block is proved alone at the shipped capacities, through its
ports, against a reference model of the registers written from Sections 3.2,
8.1, 9 and 10.2 of the interface specification. The AXI4-Lite rules (nothing
taken in reset, one response per request, stable responses, the order of
service and a response bound) are proved complete. The refusals and read
data, the control outputs, the table command and readback, the sticky errors
with the interrupt, and the counters, their wrap at 2^32 included, are proved
complete by induction, with invariants that tie the block's registers to the
model. "Signature Matcher Formal Proofs of the Register Block" gives the
assumptions, the depths, the mutated netlists that the proofs caught, the
limits and the wording that the proofs propose where the specification is
open. The checker of these proofs, with its reference model, is bound into
the register block of the top-level bench, so its properties run as
concurrent SVA in every top-level test, and the assumptions of the proofs on
the master, the stopped state, the events and the table units are checked
there as assertions.

5 Mutants
=========

``make mutants`` also runs the block's own table of one-line faults,
``dv/sig/mutants/mutants.tsv``, drawn once with ``shuf`` across its units,
half in control logic and half in data logic. ``dv/mutants/README.rst`` gives
the draws and the outcome of every row.

6 Gate-level tests
==================

6.1 Layout size
---------------

The layout size of the matcher is the one that ``make synth TOP=sig
SIZE=layout`` synthesizes, given by ``LAYOUT_PARAMS_macl_sig_top`` in
``syn/config_sig.mk``. The benches read it from there, so a change of size
needs no change to them. ``tb_sig_gate`` runs one traffic test at this size
on three seeds, first against the RTL top and then against the netlist, with
the same seeds on both, so that a failure of the netlist alone can be told
from one of the RTL. ``tb_sig_reset_x`` starts the netlist from unknown
state. Table 7 lists the runs. ``make netlist`` runs all of them after the
classifier's own, and ``make netlist-sig`` runs them alone. A missing
netlist fails the target with a message.

.. table:: Table 7. Layout-size and gate-level runs

   ==============================  =========  ==========================  ===========
   Run                             Simulator  Design                      Target
   ==============================  =========  ==========================  ===========
   sig_layout:traffic:60, 61, 62   Verilator  RTL top at the layout size  make test
   sig_gate:traffic:60, 61, 62     Verilator  Netlist                     make netlist
   sig_reset_x                     Icarus     Netlist                     make netlist
   ==============================  =========  ==========================  ===========

In the Verilator netlist build the platform's flop models are replaced by
plain ones (``dv/netlist``), as in the classifier's gate bench, and the RAM
macros use the models of ``rtl/models``. The Icarus build takes the
platform's cell models as they are.

6.2 Traffic test
----------------

The gate bench uses the payload driver, event monitor, AXI master, register
predictor and scoreboard of the top-level bench, and includes the same
clock, design connection and reset task. Its packets fill the low
``BeatBytes`` lanes of each beat, and the C model is configured to the
layout size. The test builds a random signature set that fills every class
to its layout capacity, checks the reset values of the registers, loads the
pilots, entries, seeds and counts through AXI in the loading sequence of the
interface specification, and reads back the last pilot and entry of every
class and a random sample. It then sets ENABLE, and ``pay_ready_o`` must be
high in the cycle after the B response. Five phases follow, each ending with
every expected event out and a check of PACKETS, MATCHES, FRAMING and
ERR_STATUS.

1. Traffic. 400 packets of 0 to 160 bytes are sent back to back, with random
   bytes and signatures planted in them, the class and the end lane of each
   taken in turn. About one packet in 20 is empty, one in 30 has a keep bit
   cleared in a beat before its last, and some packets that fill their last
   beat get an empty last beat after it. The event port is always ready for
   the first half of the packets, ready in 60 % of the cycles with stall
   runs of up to 24 cycles for the next quarter, and ready in 10 % of the
   cycles for the last quarter, which stops intake.
2. Refused accesses. While 24 packets of up to 300 bytes pass an event port
   that is always ready, the staging registers are changed and every class
   gets a pilot write, an entry write and a table read command, a count
   write and a seed write with random strobes, and a count read and a seed
   read. A read of TBL_CMD and a TBL_CMD write without all four strobes
   follow. All 23 accesses must be refused with SLVERR, the reads with data
   0, ERR_STATUS must show BUSY and DECODE, and intake must not stall while
   the events stay within the slack of the throughput bound. The matcher is
   then stopped, and the counts, the seeds and the pilots and entries that
   the refused commands named must read as loaded.
3. Long packets. Packets of 65,535, 65,536 and 65,537 to 65,541 bytes are
   sent, each followed by a short one, with 24 signatures planted in each.
   The last planted signature ends at offset 65,534 in the first two and at
   65,535 in the third. Exactly the second and the third must end with
   oversize set.
4. Reset inside a packet. After 1,000 to 3,000 cycles of traffic on a port
   ready in 90 % of the cycles, with idle cycles inside and between packets,
   ``rst_ni`` is asserted for 1 to 6 cycles inside a packet. A packet is
   offered while the block is in reset, and a read of ID in the first cycle
   after reset ends, which must be taken at the second edge. The registers
   must read their reset values and no beat may be taken before ENABLE. The
   tables must read back as loaded, because reset keeps them, so only the
   seeds and counts are written again before ENABLE and more traffic.
5. Reset with an event waiting. As phase 4, with the event port ready in
   10 % of the cycles and stall runs, and reset asserted while an event
   waits at the port. A new set of 1 to a third of each class's capacity is
   then built, loaded whole and read back before ENABLE and more traffic.

The test fails on any of the following:

* an event that differs from the C model's in any field or in order, or an
  event missing or extra;
* an event that finds the port free and is presented at a latency other
  than 16 cycles, or a further event of a beat that is not presented in the
  next free cycle;
* a register response or read value other than the register predictor's
  from the interface specification, a readback other than the word written,
  or a CAPACITY value other than the layout size;
* a control output that is not low while the block is in reset or unknown
  out of reset, ``irq_o`` high, ``pay_ready_o`` high outside a packet while
  the matcher is stopped, or an access after reset taken at another edge
  than the second;
* fewer than 8 match events in some pair of class and end lane, fewer than
  200 latencies measured, no intake stall under backpressure, a count of
  refusals or oversize packets other than given above;
* the cycle watchdog (600,000 cycles) or 5,000 cycles with neither a beat
  nor an event while either is expected.

6.3 Reset from unknown state
----------------------------

Icarus starts every flop and every macro word of the netlist unknown.
``rst_ni`` falls after time 0 and is held for 8 cycles, during which every
control output must be known and low, as it must be at the synchronizer's
first edge after the release. A read of ID is offered in the first cycle
after reset ends. ``s_axi_arready_o`` must be low in that cycle and the
handshake must follow at the next edge. ID, CTRL, STATUS, ERR_STATUS, the
three capacities and the three counts must read their reset values. ENABLE
is then set, and ``pay_ready_o`` must be high in the cycle after the B
response and stay high. Every control output must be known in each of the
200 cycles after that, and no event or interrupt may appear.

6.4 Results
-----------

The netlist of the layout size has 100,369 standard cells, among them 14,962
flops, and 30 RAM macros (``fakeram7_2048x39``). Table 8 gives the figures
of the last run of each test on it and on the RTL top. Every run passed.
Every event that found the port free was presented exactly 16 cycles after
its beat, and the netlist gave the same figures as the RTL on each seed.
Stall cycles are those of the backpressure part of phase 1. The run time is
the simulator's CPU time.

.. table:: Table 8. Layout-size and gate-level results

   =====================  ======  =======  =======  ==========  =======  ======  =======  ========
   Run                    Events  Packets  Matches  Latencies   Beats    Stall   Cycles   Run time
                                                    of 16                cycles
   =====================  ======  =======  =======  ==========  =======  ======  =======  ========
   sig_layout:traffic:60  2,003   607      1,396    1,428       125,448  553     222,269  25 s
   sig_layout:traffic:61  2,100   609      1,491    1,490       126,110  1,036   219,727  23 s
   sig_layout:traffic:62  2,046   609      1,437    1,457       124,772  1,241   230,435  22 s
   sig_gate:traffic:60    2,003   607      1,396    1,428       125,448  553     222,269  61 s
   sig_gate:traffic:61    2,100   609      1,491    1,490       126,110  1,036   219,727  57 s
   sig_gate:traffic:62    2,046   609      1,437    1,457       124,772  1,241   230,435  50 s
   sig_reset_x            0       0        0        0           0        0       250      25 s
   =====================  ======  =======  =======  ==========  =======  ======  =======  ========

After the clock, design connection and reset of the two benches were moved
into one shared include, the three RTL runs were repeated and gave the same
figures. The netlist runs were not repeated.

Loading the full set takes about 74,000 cycles of each traffic run, and the
three long packets about 98,000. Every run refused 23 accesses with no
intake stall beside them, and reset the block twice inside a packet. The
Verilator build of the netlist bench took 6 to 11 minutes on a machine
shared with other builds, and the Icarus build under a minute.

The test was also run on copies of the RTL with one fault planted each, and
failed on every one: seed accesses accepted while the matcher runs (SLVERR
expected), the oversize flag from 65,537 bytes instead of 65,536 (end event
differs), a match allowed at offset 65,535 (extra match event), and the
front end's packet flag left out of reset (``pay_ready_o`` high while
stopped after the reset in phase 4, with seeds 61 and 62, where the
power-on reset from random state did not show it).

7 Coverage of the interface rules
=================================

Every rule of the interface specification that can be seen at the ports was
traced to the tests whose checks fail when the design breaks it. Table 9 lists
the rules by section with those tests. The latency of Section 5.4 is also
checked on every event of every test. The C model was read against Sections
4.2, 5.2 and 5.3 and follows them, so it serves as the expected value of the
match rule, the event order and the end event.

.. table:: Table 9. Interface rules and their tests

   ====================================================  =========  ==========================================
   Rule                                                  Section    Tests
   ====================================================  =========  ==========================================
   Outputs in reset, release, access in the first cycle  3.2        reset_traffic:121, reset_first_cycle:122
   Reset of registers, packet state, records, credits    3.2        reset_traffic:121, count_zero:152,
                                                                    exact_slack:153
   AXI transfers cut by a reset                          3.2        axi_reset:157
   Keep of every beat, empty packets, tag                4.1        short_packets:111, framing:112,
                                                                    keep_lanes:151
   Idle cycles inside packets                            4.1        idle_gaps:114
   Offsets, packet length and its saturation             4.2        oversize:113, count_saturation:130,
                                                                    long_packet:159
   Intake while enabled or inside a packet               4.3        disable_reload:116, counters_held:155
   Event fields at their bit positions                   5.1        event_layout:150
   Events of a packet and their order                    5.2        random_full:101, lanes:105, suffix:107
   Match rule, length check, keep of the matched byte    5.3        edges:106, near_miss:108, boundary:110,
                                                                    keep_lanes:151
   Latency of 16 cycles                                  5.4        latency:126, garbage_tables:131
   One beat per cycle up to a slack of exactly 16        5.5, 8.2   throughput:127, records:128,
                                                                    exact_slack:153
   Intake throttled beyond the slack, nothing lost       5.5        slack_burst:129, backpressure:115
   Hash values and index                                 6.2, 6.3   structured_counter:102,
                                                                    structured_ascii:103,
                                                                    structured_prefix:104, partial_sets:132,
                                                                    sig_model:selftest:1
   Count of 0 never matches                              6.3        count_zero:152, garbage_tables:131
   Entry bytes and the compare under the length          6.4        random_full:101, readback:119
   Broadcast table writes, readback of copy 0            7          lanes:105, readback:119
   STATUS.STOPPED and the accesses at its rise           8.1        stopped_rise:133, stopped_window:158
   Table, count and seed accesses only when stopped      8.1        busy_traffic:117, busy_idle:118,
                                                                    busy_stopping:154
   Byte strobes and unused bits                          9.1        register_errors:120, tbl_cmd_unused:136,
                                                                    counters_held:155
   One request at a time, write first, B after effect    9.1        split_write:134, reset_first_cycle:122,
                                                                    counters_held:155
   Register map and decode of every address              9.2        register_errors:120, decode_scan:156
   Reset values, readback registers 0 after reset        9.2        random_init:123, soak_reset:211,
                                                                    decode_scan:156
   Sticky bits, clear by writing 1, interrupt and mask   9.3        irq_counters:125, framing_clear:135
   Counters and sticky bits at the event handshake       9.3, 10.1  counters_held:155, soak:201
   Table command fields and readback                     9.4        readback:119, tbl_cmd_unused:136
   Framing and oversize outcome                          10.1       framing:112, oversize:113
   Order of the refusal checks                           10.2       register_errors:120, busy_stopping:154
   ====================================================  =========  ==========================================

One rule is not checked by any test. The 32-bit wrap of PACKETS, MATCHES and
FRAMING needs 2^32 events. A class with one bucket exists only at a capacity
of 4, which ``sig_small:traffic:142`` runs in the gate bench.

Tests 150 to 159 cover the rules that no earlier test would have failed on.
Table 10 gives their stimulus and check. Each loads small sets, simulates
fewer than 20,000 cycles and runs in under 12 seconds. The event monitor
decodes ``evt_o`` at the bit positions of Section 5.1 and the scoreboard takes
the expected fields from the model, so a wrong bit position in the package
type fails every test that compares events. ``event_layout`` also checks the
positions on the type itself.

.. table:: Table 10. Tests of the interface rules

   ====================  ==================================================================================
   Test                  Stimulus and check
   ====================  ==================================================================================
   event_layout:150      Each event field set alone in the type and compared with its bits in Section 5.1,
                         then events of both kinds on the pins, where the fields of the other kind are zero
   keep_lanes:151        Signatures ending in lanes of a last beat whose keep bit is clear, for every keep
                         and in empty last beats. Signatures with a prefix of zero or all-one bytes, sent
                         with part of the prefix cut at the packet start and after a packet that ends in
                         those bytes. No match against the model
   count_zero:152        One signature per class, so that every key indexes entry 0. Counts set to 0 and
                         back with the first beat already waiting at the port, and enable after a reset
                         with the tables intact. No match at count 0, and a match at count 1 from the
                         first beat, also with every seed 0
   exact_slack:153       Runs whose events exceed their beats by exactly 16, among them a beat of 17
                         events followed by beats of one event. No intake stall, also after a reset that
                         cut a backlog of records held at the event port
   busy_stopping:154     Table, count and seed accesses with ENABLE clear while events wait at the port
                         and while a packet is unfinished. SLVERR, BUSY, read data 0 and STOPPED 0, then
                         the addressed pilots, entries, counts and seeds read back unchanged. BUSY ahead
                         of every range and length check while running
   counters_held:155     PACKETS, MATCHES, FRAMING, ERR_STATUS and ``irq_o`` exact while events are held
                         at the port and after each single handover. ``pay_ready_o`` high in the cycle
                         after the B response of ENABLE, and a CTRL write without strobe 0 ignored
   decode_scan:156       Every word address read, every address that is not writable written, and every
                         register written at its three unaligned addresses. DECODE alone is set, nothing
                         else changes, and the readback registers read 0 from reset
   axi_reset:157         Reset with a write whose address or data alone was taken, and with a B response
                         or read data not yet taken. No response after the reset, and the next write
                         goes to its own address with its own data
   stopped_window:158    A COUNT0 read or a STATUS read started at each edge around the handover of the
                         last event of a stop. COUNT0 is accepted exactly where STATUS shows STOPPED,
                         never while the event waits, and once accepted stays accepted
   long_packet:159       A packet of 131,176 bytes with signatures ending before 65,535 and where a 16-bit
                         or 17-bit byte count wraps. Matches up to offset 65,534 only, and the end event
                         with length 65,535 and oversize
   ====================  ==================================================================================

Two of these tests were also run against faults planted in a copy of the
design package. With the record FIFO one entry shallower, ``exact_slack``
stalls intake while ``throughput`` and ``records`` pass. With two event fields
swapped, ``event_layout`` fails while ``framing`` passes.

Tests 160 to 166 were written from the interface specification and the top
level's ports alone, as probes of rules that the earlier tests check weakly.
Their checks are computed from the packet, the model or the register rules of
Section 9, never from the design's output. Table 11 gives their stimulus and
check.

.. table:: Table 11. Specification probes

   ====================  ==================================================================================  ================
   Test                  Stimulus and check                                                                  Sections
   ====================  ==================================================================================  ================
   framing_kinds:160     Non-last beats with keep 0, one keep bit clear or random keep, last beats with a    4.1, 4.2, 5.1,
                         gap or a run not starting at byte 0, two error beats, an error beat before an       5.3, 10.1
                         empty last beat. Tag, matches only before the first error beat and in delivered
                         bytes, order, and the end event's length, count and flags. Every signature
                         planted before the error is found
   framing_long:161      Last beats with keep 0x80, 0x40 and 0xC1 after 65,528 bytes, error beats at         4.2, 10.1
                         offset 66,000 and in the first beat, empty last beats after 65,536 and 65,528
                         bytes. Length from the highest keep bit, both flags together, matches up to
                         offset 65,534 only
   enable_pulse:162      ENABLE set and cleared in adjacent writes 0 to 5 cycles apart with packets waiting  4.3, 8.1
                         and events held. A packet started in the pulse is taken whole and none starts
                         after the B response of the clear. STATUS 0 and COUNT0 refused while events wait
   enable_race:163       A CTRL write and a read of CTRL, STATUS or COUNT0 offered on their own channels at  8.1, 9.1
                         12 offset patterns. Order of B and R as Section 9.1 gives it, read value and any
                         BUSY refusal on the side of the write it was served on
   axi_overlap:164       900 writes and 900 reads from independent AW, W and AR processes with gaps and B    9.1, 9.2, 10.2
                         and R stalls of up to 30 cycles, random strobes, read-only and unmapped addresses.
                         One response per request in order, decode outcome, read value held between AR and
                         R, every answer within 8 cycles
   count_strobes:165     Seeds, counts, class-0 pilots and entries written one byte lane at a time with      6.3, 9.1, 9.2
                         random data in the lanes not strobed. Count refusals by strobed high lanes only,
                         then lookups against the model
   record_hold:166       Event port held low from an empty pipeline, inside a packet with events in every    5.5, 8.2
                         beat, and in mid-traffic. Exactly 32 records held beside the event at the port,
                         and every event correct after holds of 100 to 5,000 cycles
   ====================  ==================================================================================  ================

Each probe was also run against copies of the RTL with one line changed.
These are deliberate test faults, applied to copies of the tree in a build
folder, and are not part of the product. Every copy was built as the ``sig``
bench with assertions on and run on the probe's own seed. Where a checker
bound into the bench stopped the run first, the run was repeated with the
Verilator error limit raised, so that the probe's own check could be seen.
Table 12 gives the faults and the first failure that each run reported.

.. table:: Table 12. Faults planted against the probes

   ====================  =================================================  ===========================================================
   Probe                 Fault (file and line)                              Result
   ====================  =================================================  ===========================================================
   framing_kinds:160     A last beat counts as contiguous whenever byte 0   Killed. ``EventInOrder_A`` fires first. The probe then reports
                         is kept, so a keep gap is not flagged              the end event of packet 4 with framing 0, expected 1
                         (``macl_sig_frontend.sv`` line 125)
   framing_long:161      Oversize from 65,535 bytes instead of 65,536       Killed by the probe: end event of packet 2 with length
                         (``macl_sig_frontend.sv`` line 160)                65,535 and oversize 1, expected oversize 0
   enable_pulse:162      ``enable_o`` held high while any B response is     Killed by the bench's closed-port check in the set-up writes,
                         presented (``macl_sig_csr.sv`` line 307)           before the pulses: ``pay_ready_o`` high at edge 10 while
                                                                            stopped
   axi_overlap:164       A read waits while either half of a write is       Killed. ``ReadFirst_A`` of the bound register checker fires
                         held, not only both (``macl_sig_csr_axi.sv``       first. The probe then reports read 3 taken between AW and W
                         line 135)                                          of write 3, but B ahead of R
   count_strobes:165     Count range checked on the low ``SIZE_W`` bits     Killed by the probe: write 040 data 42fe682a strb 4, resp 0,
                         of the merged word, so a nonzero strobed high      expected SLVERR
                         lane is accepted (``macl_sig_csr.sv`` line 259)
   record_hold:166       ``RECORD_DEPTH`` 33 instead of 32                  Survived while the bench took ``RECORD_DEPTH`` from the design
                         (``macl_sig_pkg.sv`` line 16)                      package. With the specified 32 as its own constant, killed:
                                                                            33 records held with the event port low, expected 32
   record_hold:166       One credit fewer than ``RecordDepth``              Killed. ``CreditsConserved_A`` of the bound flow checker fires
                         (``macl_sig_frontend.sv`` line 48)                 first. The probe then reports 31 records held with the event
                                                                            port low, expected 32
   ====================  =================================================  ===========================================================

Some earlier tests were run on the same copies. The count fault passes
``register_errors``, ``readback``, ``busy_idle``, ``decode_scan`` and
``partial_sets``, so ``count_strobes`` is the only test known to fail on it.
The read order fault fails ``enable_race`` and ``split_write`` and passes
``register_errors``, ``stopped_window`` and ``axi_reset``. The keep gap fault
fails ``framing`` and ``framing_clear`` and passes ``keep_lanes`` and
``short_packets``. The oversize fault fails ``oversize`` and passes
``long_packet`` and ``framing``. The credit fault fails ``exact_slack``,
``records``, ``slack_burst`` and ``throughput``. The ENABLE fault fails
``enable_race``, ``disable_reload``, ``busy_stopping``, ``stopped_rise`` and
``counters_held`` in the same way, so it shows the closed-port check rather
than the pulse check of ``enable_pulse``. The full suite was not run against
any copy.

An unchanged copy, built the same way, passed all seven probes.
``enable_race`` was given no fault of its own.
