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

Table 3 gives the figures of the last run. It took the data of every test of
the block except sig:stopped_rise, which failed at the time and wrote no data
file, so ``make coverage`` failed on that file alone.

.. table:: Table 3. Coverage results

   ============  ==============  ======  ==============  ======
   Unit          Lines           %       Branches        %
   ============  ==============  ======  ==============  ======
   sig/csr       214 of 214      100.0   104 of 104      100.0
   sig/events    86 of 86        100.0   18 of 18        100.0
   sig/frontend  72 of 72        100.0   36 of 36        100.0
   sig/hash      38 of 38        100.0   12 of 12        100.0
   sig/index     70 of 70        100.0   16 of 16        100.0
   sig/verify    61 of 61        100.0   12 of 12        100.0
   Total         541 of 541      100.0   198 of 198      100.0
   ============  ==============  ======  ==============  ======

2.2 Exclusions
--------------

Exclusions share ``dv/coverage/exclusions.txt`` with the classifier, with the
same rules. The signature matcher has one kind. The constant functions of
the hash (``shift_bit``, ``crc_matrix`` and ``crc_offset`` in
``macl_sig_crc``, ``sbox_table`` in ``macl_sig_sbox``) are called only to
set localparams. Verilator evaluates them at elaboration, so the counters of
their 38 lines never run. The XOR trees and the S-box table built from them
are covered and checked by the hash vectors and ``TableCorners_A``. No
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
