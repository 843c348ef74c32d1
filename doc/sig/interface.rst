==========================================
Signature Matcher Interface Specification
==========================================

1. Overview
===========

The signature matcher scans the payload of packets for a set of byte-string
signatures and reports every occurrence as an event. A signature is a string
of 4 to 32 bytes with a 16-bit ID chosen by software. The shipped build takes
8 payload bytes per cycle at 533 MHz (34.1 Gb/s) and holds 4,096 signatures
in three length classes.

At every payload byte and for every class, the matcher takes the key bytes
that end at that byte, looks them up in the class's minimal perfect hash,
reads the one candidate entry the hash names, and compares the whole
candidate against the payload bytes that end there. A match is reported at
the offset of its last byte. Events leave in a fixed order, a fixed number of
cycles after the beat that holds the match's last byte, and each packet ends
with an end event that carries its length, match count and error flags.

Tables are loaded over AXI4-Lite while the matcher is stopped. Software builds
the hash tables from the signature list. Section 6 gives the hash exactly, so
that a table builder can be written from this document alone.

2. Parameters and builds
========================

The top level is ``macl_sig_top``. Its parameters are listed below.

============== ======= ======= ======================================================
Parameter      Shipped Formal  Meaning
============== ======= ======= ======================================================
BeatBytes      8       2       Payload bytes per beat, a power of two
Class0Capacity 1,024   4       Signatures of class 0, a power of two, 4 to 2,048
Class1Capacity 2,048   4       Signatures of class 1, same range
Class2Capacity 1,024   4       Signatures of class 2, same range
RecordDepth    32      32      Record FIFO entries (Section 8.2)
============== ======= ======= ======================================================

Each class has ``capacity / 4`` buckets. The shipped build is the only one
delivered. The formal build and a reduced layout build use the same RTL.

3. Ports
========

3.1 Port list
-------------

One clock and one reset serve the whole block. The ports are listed below.
The payload and event streams and the AXI4-Lite slave use valid/ready
handshakes: a transfer happens at a rising edge of ``clk_i`` where valid and
ready are both high, and a source holds valid and its payload stable until
the transfer.

================== ===== ============== =============================================
Port               Dir   Width          Description
================== ===== ============== =============================================
clk_i              in    1              Clock, 533 MHz
rst_ni             in    1              Asynchronous reset, active low
pay_valid_i        in    1              Payload beat valid
pay_ready_o        out   1              Payload beat accepted
pay_data_i         in    8 x BeatBytes  Beat bytes, byte 0 (bits 7:0) first in stream order
pay_keep_i         in    BeatBytes      Byte valid, bit i for byte i
pay_last_i         in    1              Last beat of the packet
pay_tag_i          in    16             Packet tag, taken from the first beat
evt_valid_o        out   1              Event valid
evt_ready_i        in    1              Event accepted
evt_o              out   86             Event (Section 5.1)
s_axi_aw*          ...   12-bit address AXI4-Lite write address (awvalid, awready, awaddr, awprot)
s_axi_w*           ...   32-bit data    AXI4-Lite write data (wvalid, wready, wdata, wstrb)
s_axi_b*           ...                  AXI4-Lite write response (bvalid, bready, bresp)
s_axi_ar*          ...   12-bit address AXI4-Lite read address (arvalid, arready, araddr, arprot)
s_axi_r*           ...   32-bit data    AXI4-Lite read data (rvalid, rready, rdata, rresp)
irq_o              out   1              Interrupt, active high level
================== ===== ============== =============================================

The AXI4-Lite signals carry the usual suffixes (``s_axi_awvalid_i``,
``s_axi_awready_o`` and so on). AWPROT and ARPROT are ignored. BRESP and RRESP
are OKAY (0) or SLVERR (2).

3.2 Reset
---------

``rst_ni`` is asserted asynchronously and released through a two-flop
synchronizer, so the block leaves reset at the second rising edge of ``clk_i``
after ``rst_ni`` rises. A reset pulse needs no clock edge inside it. While the
block is in reset, ``pay_ready_o``, ``evt_valid_o``, ``irq_o`` and every AXI
valid and ready output are low, so no port takes a transfer. A master may offer
an AXI request in the first cycle after reset ends. The AXI ready outputs come
from registers, so they rise one cycle later, and the handshake follows then. A
reset ends every AXI transfer in progress. A write of which only the address or
only the data has been taken is dropped, and a B response or read data not yet
taken is not presented after reset.

Reset clears every register of Section 9 to its reset value, clears the
packet state, the record FIFO and every credit, and leaves the matcher
stopped with ENABLE clear. Every class count is 0, so no class matches until
software loads it. The table contents are not reset. The block has one clock
domain, so this reset is the only one.

4. Payload stream
=================

4.1 Beats and packets
---------------------

A packet is a run of beats ending with a beat that has ``pay_last_i`` high.
The first beat after reset, or after a last beat, starts a packet, and its
``pay_tag_i`` is the packet's tag. The tag of later beats is ignored.

Every beat but the last must have all keep bits set. The last beat must have
a contiguous run of keep bits from byte 0 (keep values 0, 1, 3, 7 and so on),
or no keep bit at all (an empty last beat). A packet of one empty last beat is
an empty packet and yields one end event with length 0. A beat that breaks
these rules is a framing error (Section 10).

Cycles without a beat (``pay_valid_i`` low) may occur anywhere, also inside a
packet. They change nothing.

4.2 Offsets and packet length
-----------------------------

The packet offset of a byte is its position in the packet, starting at 0.
Byte i of a beat has offset ``8 b + i`` in the shipped build, where b is the
number of beats of the packet before it (``BeatBytes x b + i`` in general).

The packet length is the number of beats before the last times BeatBytes,
plus the position of the highest set keep bit of the last beat plus one (0
when the last beat has no keep bit set). For a packet without framing error
this is its number of bytes. The length saturates at 65,535.

Matching covers bytes at offsets 0 to 65,534. A packet whose length before
saturation exceeds 65,535 has the oversize flag in its end event.

4.3 Intake
----------

``pay_ready_o`` is high while the matcher is enabled or inside a packet, and
a record credit is free (Section 8.2). When software clears ENABLE inside a
packet, the rest of that packet is still accepted, and ``pay_ready_o`` falls
after its last beat. No packet is ever cut.

5. Events
=========

5.1 Event format
----------------

``evt_o`` is a packed struct (``macl_sig_event_t``). Its fields are listed
below, from bit 85 down to bit 0. A field that does not apply to an event
kind is zero.

=========== ====== ======= ===========================================================
Field       Bits   Width   Meaning
=========== ====== ======= ===========================================================
tag         85:70  16      Packet tag
is_match    69     1       Match event
is_end      68     1       End event
cls         67:66  2       Match: class of the signature
id          65:50  16      Match: signature ID
offset      49:34  16      Match: packet offset of the match's last byte
length      33:18  16      End: packet length (Section 4.2)
count       17:2   16      End: match events of the packet, saturating at 65,535
framing_err 1      1       End: the packet had a framing error
oversize    0      1       End: the packet was longer than 65,535 bytes
=========== ====== ======= ===========================================================

Exactly one of ``is_match`` and ``is_end`` is set in every event.

5.2 Events of a packet
----------------------

Every match is one match event. After the packet's match events comes
exactly one end event, so a packet with k matches yields k + 1 events and a
packet without a match yields one end event.

Events leave in packet order. Within a packet, match events are ordered by
offset, and at one offset by class, class 0 first. At most one signature per
class can end at one offset, because keys are unique within a class.

5.3 Match rule
--------------

A loaded signature s of class c, with length ``len`` and bytes
``s[0] .. s[len-1]`` in stream order, matches at offset e of a packet when all
of the following hold:

* e is at most 65,534;
* ``len <= e + 1``, and the packet bytes at offsets ``e - len + 1`` to e
  equal ``s[0]`` to ``s[len-1]``;
* no beat of the packet up to and including the beat that holds offset e had
  a framing error;
* byte e was delivered with its keep bit set.

The hardware finds exactly these matches when the tables were built as in
Section 6 from a signature list with unique keys within each class, and every
entry below each class count was written. A direct search over the signature
list gives the same events. Matches never span packets.

5.4 Latency
-----------

A beat is accepted in cycle t when ``pay_valid_i`` and ``pay_ready_o`` are
both high at the rising edge that ends cycle t. The first event that the beat
yields is presented (``evt_valid_o`` high) in cycle t + 16, when no earlier
event is still waiting at the port in that cycle. When one is, the first
event of the beat follows in the next cycle that the port is free. Each
further event of the same beat follows in the next cycle that the port is
free. The figure is 16 cycles for every signature set and every count, and
backpressure on the event port never changes it for a beat whose events find
the port free.

5.5 Throughput
--------------

With ``evt_ready_i`` held high, the payload port accepts one beat per cycle
whenever, over every run of consecutive accepted beats, the events that those
beats yield exceed the number of beats by at most 16 (the record FIFO slack).
Beats are counted in acceptance order, whatever the idle cycles between them.
Beyond that bound, or under backpressure on the event port, intake slows to the
rate at which events leave. No event is ever lost or duplicated.

6. Hash and tables
==================

6.1 Length classes and keys
---------------------------

Signatures fall into three classes by length. The key of a signature is its
last L bytes, where L is the class's key length.

===== ========== ================= ================= ===============
Class Key length Signature lengths Shipped capacity  Shipped buckets
===== ========== ================= ================= ===============
0     4          4 to 7            1,024             256
1     8          8 to 15           2,048             512
2     16         16 to 32          1,024             256
===== ========== ================= ================= ===============

Within one class no two signatures may share their key. A signature set that
breaks this rule cannot be loaded. The same key may appear in two classes.

6.2 Hash values
---------------

Let ``k[0] .. k[L-1]`` be the key bytes in stream order, so that ``k[L-1]`` is
the byte at the match offset. Two 32-bit CRCs are computed over these L
bytes, ``k[0]`` first:

* crcA is CRC-32 of IEEE 802.3 (polynomial 0x04C11DB7, reflected form
  0xEDB88320),
* crcB is CRC-32C (Castagnoli, polynomial 0x1EDC6F41, reflected form
  0x82F63B78).

Both use the usual reflected convention: each byte enters least significant
bit first, the register starts at 0xFFFFFFFF and the result is XORed with
0xFFFFFFFF. Over the ASCII string ``123456789``, crcA is 0xCBF43926 and crcB is
0xE3069283.

Each class has a 64-bit seed (Section 9). The mixed inputs are
``a = crcA ^ seed[31:0]`` and ``b = crcB ^ seed[63:32]``.

The mixing function M maps a 32-bit word x to a 32-bit word. Let
``x0 = x[7:0]``, ``x1 = x[15:8]``, ``x2 = x[23:16]`` and ``x3 = x[31:24]``.

1. ``s_i = S(x_i)`` for i = 0 to 3, where S is the AES S-box (FIPS 197,
   Section 5.1.1).
2. ``(t0, t1, t2, t3)`` is the AES MixColumns of the column
   ``(s0, s1, s2, s3)`` (FIPS 197, Section 5.1.3), with products in GF(2^8)
   modulo 0x11B:
   ``t0 = 2 s0 ^ 3 s1 ^ s2 ^ s3``,
   ``t1 = s0 ^ 2 s1 ^ 3 s2 ^ s3``,
   ``t2 = s0 ^ s1 ^ 2 s2 ^ 3 s3``,
   ``t3 = 3 s0 ^ s1 ^ s2 ^ 2 s3``.
3. ``h_i = S(t_i)``, and ``M(x) = {h3, h2, h1, h0}``.

The hash values are ``hA = M(a)`` and ``hB = M(b)``.

The following vectors were computed with an independent implementation of
this section.

==================== ================== ========== ========== ========== ==========
Key                  Seed               crcA       crcB       hA         hB
==================== ================== ========== ========== ========== ==========
``abcd``             0                  0xED82CD11 0x92C80A31 0xEE8EEC97 0x1AF44D14
``abcd``             0x0123456789ABCDEF 0xED82CD11 0x92C80A31 0x90297431 0x6FEC58B9
``GET /cgi``         0                  0xAA85C52B 0xAB9BABDE 0xDA5DC2C3 0x2AA11787
``0123456789abcdef`` 0xFEDCBA9876543210 0x68C4F033 0x42D3119E 0x1FFCAEC7 0xA82F207F
==================== ================== ========== ========== ========== ==========

6.3 Index
---------

Let C be the class capacity, ``nb = C / 4`` its bucket count, and n its
loaded count (COUNT register, 0 to C).

1. The bucket is the top ``log2(nb)`` bits of hA: ``bucket = hA >> (32 -
   log2(nb))``. With one bucket it is 0.
2. ``f1 = hA[15:0]`` and ``f2 = hB[15:0] | 1``.
3. The pilot word p of the bucket is read from the class's pilot table.
   ``d0 = p[7:0]`` and ``d1 = p[15:8]``.
4. ``v = (f1 + d0 x f2 + 256 x d1) mod 65,536``.
5. ``index = (v x n) >> 16``, which is below n for every v.

The entry at ``index`` of the class's entry table is the only candidate for
the key. A class with n = 0 never matches. For the key ``abcd`` with seed 0
in a class of 256 buckets and n = 1,000, the bucket is 238; with pilot
0x0102 (d0 = 2, d1 = 1), v is 0x87C1 and the index is 530.

Because f2 is odd, the 65,536 pilot values of a bucket reach every value of v
for each key, so every entry can be reached from every bucket. A table
builder places the buckets largest first, searches each bucket's pilot so that
its keys land on distinct free entries, and retries with another seed when a
bucket finds none.

6.4 Entries
-----------

An entry holds a signature's bytes, its length and its ID. Software writes and
reads an entry through the byte registers of Section 9.4, where byte
``B[i]`` is the i-th byte from the end of the signature: ``B[0] = s[len-1]``,
``B[1] = s[len-2]``, and so on up to ``B[len-1] = s[0]``. The entry stores
``B[0]`` to ``B[max-1]``, where max is the class's longest signature length
(7, 15 or 32), exactly as written. The compare uses only ``B[0]`` to
``B[len-1]``.

Each entry at an index below n must hold a signature of the class, and the
entry that the index of a signature's key names must hold that signature.

7. Tables
=========

The pilot tables hold one 16-bit word per bucket. The entry tables hold one
entry per signature. Each byte lane has its own copy of every table, because
all lookups of a beat happen in one cycle. A table write from software goes
to every copy at once, and a table read returns copy 0. The copies are
identical whenever software wrote them only through the table command.

8. Flow control
===============

8.1 Stopped state
-----------------

The matcher is stopped when ENABLE is clear, no packet is in progress at the
payload port, no beat is in the pipeline, the record FIFO is empty and no event
waits at the event port. STATUS.STOPPED shows this state. It is high from the
cycle after the edge on which the last event of the last packet is taken, or
from the cycle after the edge at which ENABLE clears, whichever is later, and
falls in the cycle after software sets ENABLE. An access is checked against the
stopped state of the cycle in which it is decided, so a table, count or seed
access is accepted exactly when a STATUS read issued in its place would return
STOPPED set. An access that meets the rise of STOPPED is either refused for
BUSY or carried out.

Table reads and writes, class counts and class seeds are accessible only in
the stopped state, because every table copy's one port belongs to the lookups
while the matcher runs. Any such access at another time is refused with
SLVERR and changes nothing, whether or not traffic is flowing.

8.2 Records and credits
-----------------------

A beat that yields at least one event writes one record into the record FIFO,
and the event serializer turns each record into its events, one per cycle. A
beat that yields no event writes no record. A beat is accepted only while a
credit shows room in the FIFO for it and for every beat already in flight, so
event backpressure stops intake and never stretches the latency of
Section 5.4. The FIFO holds 32 records, 16 more than the beats that can be in
flight, which gives the slack of Section 5.5. A record leaves the FIFO when
the last of its events is presented on the event port. With the port held
low, the FIFO can therefore hold 32 records beside the event that waits at
the port.

9. Registers
============

9.1 Access rules
----------------

Registers are 32 bits wide at word addresses. Byte strobes apply to every
writable register, and the bytes not strobed keep their value. A write to
TBL_CMD must strobe all four bytes. Reads of unused bits return 0.

The block serves one AXI request at a time, and answers each within 8 cycles of
taking it, not counting cycles in which a response waits for the master. When a
read and a write are both waiting, the write is served first. A write is
waiting once both its address and its data have been taken, and a read that
arrives while only one of them has been taken is served first. A write whose
address and data are both taken after the AR handshake of a read, but before
that read's R response, may be served before or after the read. The B response
of a write comes only after its effect is complete, so a read or a command
issued after the B response sees it. In particular, after the B response of a
TBL_CMD read the readback registers hold the new data, and after the B response
of a TBL_CMD write every copy holds the new word. A write takes effect at the
clock edge that presents its B response. A read returns the value that the
register held in one cycle between its address handshake and its R response.

A refused access returns SLVERR, writes nothing, returns 0 as read data, and
sets one bit of ERR_STATUS. The checks are made in the order of the table in
Section 10.2, and only the first failing one sets its bit.

9.2 Register map
----------------

The registers are listed below. RW registers reset to 0 unless the table
says otherwise.

======= ============ ====== ================================================================
Offset  Name         Access Description
======= ============ ====== ================================================================
0x000   ID           RO     0x4D530100 (block 0x4D53, version 1.0)
0x004   CTRL         RW     Bit 0 ENABLE
0x008   STATUS       RO     Bit 0 STOPPED
0x00C   ERR_STATUS   RW1C   Sticky error bits (Section 9.3)
0x010   IRQ_ENABLE   RW     Interrupt enable, one bit per ERR_STATUS bit
0x020   PACKETS      RO     End events handed over, 32-bit, wrapping
0x024   MATCHES      RO     Match events handed over, 32-bit, wrapping
0x028   FRAMING      RO     End events with framing_err handed over, 32-bit, wrapping
0x030   CAPACITY0    RO     Class 0 capacity
0x034   CAPACITY1    RO     Class 1 capacity
0x038   CAPACITY2    RO     Class 2 capacity
0x040   COUNT0       RW*    Class 0 loaded count n, bits 11:0
0x044   COUNT1       RW*    Class 1 loaded count
0x048   COUNT2       RW*    Class 2 loaded count
0x050   SEED0_LO     RW*    Class 0 seed bits 31:0
0x054   SEED0_HI     RW*    Class 0 seed bits 63:32
0x058   SEED1_LO     RW*    Class 1 seed bits 31:0
0x05C   SEED1_HI     RW*    Class 1 seed bits 63:32
0x060   SEED2_LO     RW*    Class 2 seed bits 31:0
0x064   SEED2_HI     RW*    Class 2 seed bits 63:32
0x080   TBL_CMD      WO*    Table command (Section 9.4)
0x0A0   STAGE_BYTES0 RW     Entry bytes B[3:0], B[0] in bits 7:0
...     ...          RW     STAGE_BYTESk at 0x0A0 + 4k holds B[4k+3:4k]
0x0BC   STAGE_BYTES7 RW     Entry bytes B[31:28]
0x0C0   STAGE_META   RW     Bits 15:0 ID, bits 21:16 LENGTH
0x0C4   STAGE_PILOT  RW     Bits 15:0 pilot word
0x0E0   RB_BYTES0    RO     Readback entry bytes B[3:0]
...     ...          RO     RB_BYTESk at 0x0E0 + 4k
0x0FC   RB_BYTES7    RO     Readback entry bytes B[31:28]
0x100   RB_META      RO     Readback bits 15:0 ID, bits 21:16 LENGTH
0x104   RB_PILOT     RO     Readback pilot word, bits 15:0
======= ============ ====== ================================================================

Registers marked * are accessible only in the stopped state (Section 8.1).
Every other address is unmapped, and so is every address with bits 1:0 not
zero. COUNTn holds bits 11:0, and its range check uses the whole 32-bit word
after the strobes, so a write with any higher bit set is refused. The
readback registers read 0 after reset until the first table read.

9.3 Error and interrupt bits
----------------------------

ERR_STATUS bits stay set until software writes 1 to them. An error in the
cycle of a write that clears its bit leaves the bit set. ``irq_o`` is high
in the cycle after any bit is set in both ERR_STATUS and IRQ_ENABLE, and low
in the cycle after none is. The bits are listed below, and IRQ_ENABLE uses
the same positions.

=== ============ ==============================================================
Bit Name         Set when
=== ============ ==============================================================
0   FRAMING      An end event with framing_err is handed over
1   OVERSIZE     An end event with oversize is handed over
2   BUSY         A table, count or seed access is refused outside the stopped state
3   ENTRY_LENGTH An entry write is refused for its LENGTH
4   COUNT_RANGE  A count write is refused for its value
5   INDEX_RANGE  A table command is refused for its class or index
6   DECODE       An access is refused for its address or strobes
=== ============ ==============================================================

9.4 Table command
-----------------

A write to TBL_CMD starts one table operation. Its fields are listed below.

====== ======= ==================================================================
Bits   Field   Meaning
====== ======= ==================================================================
10:0   INDEX   Bucket (pilot) or entry index
13:12  CLASS   Class 0 to 2
16     TABLE   0 pilot table, 1 entry table
24     READ    1 reads copy 0 into the readback registers, 0 writes the staged word
====== ======= ==================================================================

Bits of TBL_CMD outside these fields are ignored.

A pilot write stores STAGE_PILOT in every copy of the class's pilot table at
the bucket INDEX. An entry write stores STAGE_BYTES0 to STAGE_BYTES7 (bytes
``B[0]`` to ``B[max-1]``), LENGTH and ID in every copy of the class's entry
table at INDEX. A pilot read fills RB_PILOT and leaves the other readback
registers as they were. An entry read fills RB_BYTES0 to RB_BYTES7 with the
stored bytes (bytes at and above the class's max read 0), and RB_META with
the stored LENGTH and ID, and leaves RB_PILOT as it was. The staging
registers can be written at any time and keep their value after a command.

10. Errors
==========

10.1 Payload errors
-------------------

The payload errors are listed below. Neither stops the matcher.

========================================= ===================================================
Case                                      Outcome
========================================= ===================================================
A beat other than the last with a keep    Framing error: no match is reported at any offset of
bit clear, or a last beat whose keep is   that beat or of later beats of the packet. The end
not a contiguous run from byte 0          event has framing_err set. FRAMING counter and sticky
                                          bit at the end event's handshake
A packet longer than 65,535 bytes         Matching covers offsets 0 to 65,534. The end event
                                          has length 65,535 and oversize set. Sticky bit
========================================= ===================================================

10.2 Refused register accesses
------------------------------

The checks below are made in this order. Each refusal returns SLVERR and
changes nothing but its ERR_STATUS bit.

====================================================================== ============
Case                                                                   Bit
====================================================================== ============
Unmapped address, a write to a read-only register, a read of TBL_CMD,  DECODE
a write to TBL_CMD without all four strobes
A TBL_CMD, COUNTn or SEEDn access, read or write, outside the stopped   BUSY
state
A TBL_CMD with CLASS 3, or INDEX at or above the class's buckets        INDEX_RANGE
(pilot) or capacity (entry)
A COUNTn write whose value, after the strobes, exceeds the capacity    COUNT_RANGE
A TBL_CMD entry write whose STAGE_META LENGTH lies outside the class's ENTRY_LENGTH
signature lengths
====================================================================== ============

A class count above the entries software wrote, or entries that do not hold
the built signature set, give undefined matches for that class. Software must
write every entry below the count and the pilot of every bucket before it
sets ENABLE.

11. Loading sequence
====================

To load or replace the signature set, software clears ENABLE, waits for
STATUS.STOPPED, writes the seeds, the pilot of every bucket and every entry
below the new counts, writes the counts, and sets ENABLE. Packets that arrive
meanwhile wait at the payload port, which is not ready while the matcher is
stopped.
