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

   =========  ======  ==================================================================
   Unit       Stages  Work
   =========  ======  ==================================================================
   Front end  I0, I1  Beat registered at the handshake. Window of 39 bytes, valid length
                      and key valid per lane, framing check, offsets and context
   Hash       H1-H3   CRC XOR trees and seed, first S-box layer and MixColumns, second
                      S-box layer
   Index      P0-P2,  Bucket address, pilot read, pilot data register, v = f1 + d0 f2 +
              M1, M2  256 d1, index = (v n) >> 16
   Verify     E0, E1, Entry address, entry read, byte compare under the length mask,
              C1, C2  length check and hit
   Events     R, O    Record written (or credit returned), first event presented
   =========  ======  ==================================================================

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
each. The layout build keeps 8-byte beats and reduces the capacities, so
that each unit can be placed and routed alone.
