=======================================
Signature Matcher Architecture
=======================================

1 Design
========

The signature matcher finds every occurrence of up to 4,096 byte-string
signatures in packet payload at 8 bytes per cycle. At each payload byte and
for each of three length classes, it hashes the key bytes that end there into
the class's minimal perfect hash, reads the single candidate entry, and
compares the whole candidate against the payload. A lookup therefore costs one
pilot read, one entry read and one exact compare for any signature set, and
the matcher is a fixed pipeline with no search, retry or data-dependent stall.

A match is found at its last byte, so the matcher needs only the bytes already
received: 31 bytes of packet history and the current beat. Its events leave a
fixed 16 cycles after the beat that holds the match's last byte.

The hash is the hash-and-displace construction of Belazzougui, Botelho and
Dietzfelbinger ("Hash, displace, and compress", 2009, Section 3), with a 16-bit
pilot per bucket of four keys and a multiply-shift range reduction in place of
the modulo. The interface specification gives every step of it (Section 6).

The hash unit holds 384 AES S-boxes (8 lanes, 3 classes, 2 hashes, 4 bytes
and 2 layers), so each is built as logic instead of a 256-entry table. The
byte is mapped into the tower field GF(((2^2)^2)^2), with a normal basis at
every level, and inverted there with the shared-factor multipliers of
Canright ("A Very Compact S-Box for AES", CHES 2005). One matrix then maps
the inverse back and applies the affine transform. The AES generator x is the
tower element 0x9A. The hash unit synthesizes to 131,299 cells against
255,440 with tables. With the whole first S-box layer in H2, the path through
the class-2 CRC, the seed and the S-box kept only 91 ps of slack at WC before
placement, so the H2 register now holds the tower-field inverse of the first
layer, and its output map, which is linear, is done in H3 ahead of
MixColumns. In the synthesis of the whole shipped block that stage keeps
+59.7 ps, its path starting at a window register with 1,560 endpoints, and
the block has 426,314 cells against 560,803 with tables.

2 Units
=======

Table 1 lists the units. They share the package ``macl_sig_pkg`` and the
common wrappers (FIFO, one-port RAM, delay line, reset synchronizer) with the
classifier, and nothing else.

.. table:: Table 1. Units

   ==================  ==================  ===================================================
   Unit                Module              Function
   ==================  ==================  ===================================================
   Stream front end    macl_sig_frontend   Intake, credits, enable and drain gate, framing
                                           check, packet offsets, 31-byte history, key
                                           windows and valid lengths, packet context
   Hash                macl_sig_hash       CRC pair, seed, S-box and MixColumns mixing for
                                           every lane and class
   Index               macl_sig_index      Pilot tables, displacement multiply-add, range
                                           reduction by the loaded count
   Verify              macl_sig_verify     Entry tables, masked byte compare, length check,
                                           hit bits and IDs
   Events              macl_sig_events     Match records, record FIFO, credit return, event
                                           serializer, per-packet count and end event
   Control and status  macl_sig_csr        AXI4-Lite registers, table load and readback,
                                           enable and stopped state, counters, interrupt
   ==================  ==================  ===================================================

3 Pipeline
==========

The stage map is fixed in the package, and every unit has exactly its number
of registers between its inputs and its outputs. Table 2 gives the stages.
The top level delays the window bytes and valid lengths by the hash and index
stages, and the beat context by the hash, index and verify stages, so every
unit sees its inputs of one beat in the same cycle.

.. table:: Table 2. Stage map

   =========  =======  ==================================================================
   Unit       Stages   Work
   =========  =======  ==================================================================
   Front end  I0, I1   Beat registered at the handshake. Window of 39 bytes, valid length
                       and key valid per lane, framing check, offsets and context
   Hash       H1-H3    Window bytes and seeds registered, CRC XOR trees, seed and
                       tower-field inverse, then the output map, MixColumns and the
                       second S-box layer
   Index      P0, P1,  Bucket address, pilot read, product d0 f2, then v = f1 + d0 f2 +
              M0-M2    256 d1 and index = (v n) >> 16
   Verify     E0, E1,  Entry address, entry read, byte compare under the length mask,
              C1, C2   length check and hit
   Events     R, O     Record written (or credit returned), first event presented
   =========  =======  ==================================================================

The 16 registers put the first event of a beat accepted in cycle t on the
event port in cycle t + 16. A beat with several events presents them in the
following cycles, one per cycle.

4 Flow control
==============

The front end holds a credit counter of RecordDepth (32) credits. Each
accepted beat takes one. A beat that yields no event returns its credit in
its C2 cycle, so the counter has it back at edge R. A beat that yields events
returns it when the serializer loads its last event into the output register,
which frees the record's place. A beat without events holds its credit for 15
cycles and a beat with one event for 16, so at one beat per cycle at most 16
credits are in flight. The other 16 are the slack that lets events exceed
beats over a run. Every beat in the pipeline holds a credit, so it always
finds room for its record, and event backpressure stops intake without ever
stretching the latency of an accepted beat.

The record FIFO is a head register at stage R backed by a store of 31
entries. A record that finds the store empty and the head free goes straight
to the head, and its first event reaches the output register one cycle later.
The store is cut into four banks of at most 3,565 bits, below the largest
memory that synthesis accepts.

A beat without events writes no record. An empty record would cost the
serializer a cycle, which both breaks one beat per cycle for traffic with
events in most beats and delays later events past the fixed latency.

5 Tables
========

All lookups of a beat happen in the same cycle, so every lane has its own
copy of each class's entry table, and of the pilot tables that need a RAM. A
pilot table of at most 4,096 bits stays in flip-flops as one array with a read
port per lane. Table writes from software go to every copy at once, and reads
come from copy 0. Because every copy's one port belongs to the lookups while
the matcher runs, every table, count and seed access is refused unless the
matcher is stopped.

An entry stores the signature's bytes from its last byte backwards up to the
class's longest length, the length minus the key length, and the ID, which
gives entries of 74, 139 and 277 bits. The RAM wrapper places arrays above
4,096 bits on ``fakeram7_2048x39`` macros and tiles a wider word across
macros side by side.

6 Parameters and builds
=======================

Every unit takes the beat width and the class capacities as parameters. The
shipped build has 8-byte beats and capacities of 1,024, 2,048 and 1,024. The
formal-size build has 2-byte beats and 4 signatures per class, one bucket
each. The layout build (Section 7) narrows the beats and reduces two of the
capacities, so that each unit can be placed and routed alone.

7 Layout
========

The shipped build has 426,314 standard cells and 120 macros after
synthesis, far past the 40,000 cells up to which the flow lays out a block
whole. ``make pnr TOP=sig`` therefore lays out each unit alone, from the same
``syn/config.mk`` and ``syn/constraint.sdc`` as the classifier, with the
matcher's own settings in ``syn/config_sig.mk`` and
``syn/port_budgets_sig.tcl``. A unit passes when every net is routed, the
router reports no DRC violation, and neither setup at WC nor hold at BC has
negative slack at 533 MHz.

7.1 Layout size
---------------

Table 3 gives the parameters of the layout size (``SIZE=layout``). Each unit
takes the values of the parameters it has.

.. table:: Table 3. Layout size parameters

   ==============  =======  ======  ===============================================
   Parameter       Shipped  Layout  Reason
   ==============  =======  ======  ===============================================
   BeatBytes       8        2       Narrowest beat the design accepts. The hash,
                                    index and verify hold one copy of their logic
                                    and tables per lane.
   Class0Capacity  1,024    256     Pilot table of 64 x 16 bits in flip-flops
   Class1Capacity  2,048    2,048   Pilot table of 512 x 16 bits still exceeds
                                    4,096 bits, so it maps to macros as shipped
   Class2Capacity  1,024    256     As class 0
   RecordDepth     32       32      Credit slack and latency as shipped
   ==============  =======  ======  ===============================================

An entry table of up to 2,048 words fits one row of macros, so the verify
unit has 14 macros per lane at either size. Table 4 lists the unit runs. The
front end and the register block are laid out at the shipped size, because
they are small there. The top level holds only the reset synchronizer, the
stopped gate and the window and context delay lines, which are not laid out.

.. table:: Table 4. Unit runs of make pnr TOP=sig

   =================  =======  =========================================  ====================
   Unit               Size     Contents                                   Macros
   =================  =======  =========================================  ====================
   macl_sig_frontend  shipped  Intake, credits, framing, history, keys    none
   macl_sig_csr       shipped  AXI4-Lite registers, table command,        none
                               counters, interrupt
   macl_sig_index     layout   Pilot tables, displacement, range          2 fakeram7_2048x39
                               reduction
   macl_sig_verify    layout   Entry tables, compare, hits                28 fakeram7_2048x39
   macl_sig_events    layout   Record store, serializer, credit return    none
   macl_sig_hash      layout   CRC pair, seed and S-box mixing            none
   =================  =======  =========================================  ====================

7.2 Floorplans
--------------

The front end and the register block are placed at 40 % core utilization,
and the hash and the events unit, which are mostly XOR trees and the
multiplexers of the record store, at 30 %. The index and
verify units get a fixed die around a regular macro array, which
``syn/sig_macros.tcl`` places before the macro placer runs. The pins of a
``fakeram7_2048x39`` sit on one 167 um edge, so the macros stand in pairs of
columns that face a 22 um channel, the left column mirrored. The columns of
one table word take neighbouring pairs, classes left to right. In the
verify unit each lane takes one row, so a channel holds the address and
write-data registers of its columns and the compare logic of both lanes.
Neighbouring pairs abut back to back, because those edges carry no pins.
Table 5 gives the two floorplans.

.. table:: Table 5. Macro unit floorplans

   ===============  ============  ==================  ================================
   Unit             Die (um)      Macro array         Rows around the array
   ===============  ============  ==================  ================================
   macl_sig_verify  482 x 396     7 pairs, 2 rows     20 um left and right, 30 um
                                                      above and below
   macl_sig_index   125 x 209     1 pair, 1 row       30 um left and right, 20 um
                                                      above and below
   ===============  ============  ==================  ================================

The clock tree uses the classifier's settings (clusters of at most two macros
within 60 um), which give each facing pair its own leaf buffer. Hold is
repaired with 50 ps to spare in the two macro units, as in the classifier's
macro units, and with 20 ps in the others.

7.3 Port budgets
----------------

The port budgets follow the scheme of the classifier ("Motala-ACL
Architecture", Section 9.2). A budget is the time after the launching clock
edge by which a net is valid at the unit boundary, the receiver assumes 50 ps
more for the wires and clock skew of the top level, and block ports have 30 %
of the period on the outside. Table 6 gives the budgets. A net not listed is
driven from a register, or from a few gates after one, and has the default.

.. table:: Table 6. Port budgets (fraction of the period, ps)

   ==========================  =====================  ============  ===============
   Net                         From -> to             Budget        Receiver keeps
   ==========================  =====================  ============  ===============
   Default (register outputs)  any                    0.25 (469)    1,357 ps
   credit_ret                  events -> front end    0.60 (1,126)  700 ps
   stat                        events -> csr          0.42 (788)    1,038 ps
   idle                        front end, events ->   0.40 (750)    top level
                               stopped gate
   stopped                     stopped gate -> csr    0.45 (844)    982 ps
   Block inputs                pins -> unit           0.30 (563)    1,313 ps
   Block outputs               unit -> pins           0.70 (1,313)  563 ps
   ==========================  =====================  ============  ===============

The register block adds the event statistics into its 32-bit counters, so
``stat`` leaves the events unit early and the counters keep most of the
period. The credit return needs about 300 ps of logic after ``evt_ready_i``
and the credit counter about 270 ps after it, so that net is split near the
middle. Table 7 gives the paths through a unit without a register, with
their through budgets, which include the 50 ps wire allowance at an input
from another unit.

.. table:: Table 7. Paths through a unit without a register

   =================  ============================  =============  ========
   Unit               From                          To             Budget
   =================  ============================  =============  ========
   macl_sig_events    evt_ready_i                   credit_ret_o   563 ps
   macl_sig_events    evt_ready_i                   stat_o         225 ps
   macl_sig_events    beat_valid_i, ctx_i, hit_i    credit_ret_o   607 ps
   macl_sig_frontend  enable_i                      pay_ready_o    794 ps
   =================  ============================  =============  ========

The minimum delays, the move of every port delay onto the built clock tree
and the sign-off check are the classifier's. There is no false path,
multicycle path or other timing exception.
