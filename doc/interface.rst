=====================================
Motala-ACL Interface Specification
=====================================

1 Overview
==========

Motala-ACL classifies five-tuple keys against up to 4,096 IPv4 rules or 2,048
IPv6 rules. Keys enter on a valid/ready stream and every accepted key produces
one result, in order, on a second valid/ready stream. Rules, range checkers and
bank modes are managed over an AXI4-Lite slave. All ports are synchronous to
``clk_i`` (533 MHz nominal). The block has one reset, ``rst_ni``.

The matching method is the StrideBV bit-vector search with explicit range
checkers of "A Scalable and Modular Architecture for High-Performance Packet
Classification" (Sections 3 and 4).

2 Parameters
============

The shipped build uses the defaults below. Reduced builds exist for formal
proofs and layout experiments and change only these parameters.

.. table:: Table 1. Top-level parameters

   ================  =======  ==========================================
   Parameter         Default  Meaning
   ================  =======  ==========================================
   RulesPerModule    1024     Rules per module (R), a power of two >= 2
   V4Strides         34       Strides of an IPv4 key
   V6Strides         82       Strides of an IPv6 key, at least 2 x V4Strides
   BubbleSpacing     16       Minimum distance between two forced bubbles
   QueueDepth        4        Command queue and override entries
   ================  =======  ==========================================

A bank holds two modules in IPv4 mode or one module in IPv6 mode. There are
two banks, so the rule index space has 4 x R entries.

3 Ports
=======

The port list is given in Table 2. Widths are for every build.

.. table:: Table 2. Ports of ``macl_top``

   ==================  ===  =====  =================================================
   Port                Dir  Width  Description
   ==================  ===  =====  =================================================
   clk_i               in   1      Clock
   rst_ni              in   1      Asynchronous reset, active low
   key_valid_i         in   1      Key offered
   key_ready_o         out  1      Key accepted when high with key_valid_i
   key_data_i          in   320    Key (Section 4)
   key_type_i          in   1      0 IPv4, 1 IPv6
   key_inner_i         in   1      Inner/outer flag, returned with the result
   key_tag_i           in   16     Tag, returned with the result
   res_valid_o         out  1      Result offered
   res_ready_i         in   1      Result taken when high with res_valid_o
   res_tag_o           out  16     Tag of the key
   res_type_o          out  1      Type of the key
   res_inner_o         out  1      Inner/outer flag of the key
   res_hit_o           out  1      A rule matched
   res_index_o         out  12     Winning rule index, 0 on a miss
   res_action_o        out  32     Action word of the winner, or the default action
   s_axi_awvalid_i     in   1      Write address offered
   s_axi_awready_o     out  1      Write address accepted
   s_axi_awaddr_i      in   12     Write byte address
   s_axi_awprot_i      in   3      Ignored
   s_axi_wvalid_i      in   1      Write data offered
   s_axi_wready_o      out  1      Write data accepted
   s_axi_wdata_i       in   32     Write data
   s_axi_wstrb_i       in   4      Write byte strobes
   s_axi_bvalid_o      out  1      Write response offered
   s_axi_bready_i      in   1      Write response taken
   s_axi_bresp_o       out  2      OKAY (0) or SLVERR (2)
   s_axi_arvalid_i     in   1      Read address offered
   s_axi_arready_o     out  1      Read address accepted
   s_axi_araddr_i      in   12     Read byte address
   s_axi_arprot_i      in   3      Ignored
   s_axi_rvalid_o      out  1      Read data offered
   s_axi_rready_i      in   1      Read data taken
   s_axi_rdata_o       out  32     Read data
   s_axi_rresp_o       out  2      OKAY (0) or SLVERR (2)
   irq_o               out  1      Level interrupt
   ==================  ===  =====  =================================================

4 Key layout
============

The 320-bit key carries the fields of Table 3. IPv4 addresses occupy the low
32 bits of the address fields and the upper 96 bits are ignored. Unused key
bits are ignored.

.. table:: Table 3. Key fields

   ====================  =========
   Field                 Bits
   ====================  =========
   Source address        127:0
   Destination address   255:128
   Source port           271:256
   Destination port      287:272
   Protocol              295:288
   Unused                319:296
   ====================  =========

5 Stride vector
===============

The block compares a stride vector, not the raw key. It is the concatenation
of the key fields and of the 32 range-checker hits (Section 6.3), with the
source address in the least significant bits. Stride s covers vector bits
4s+3 down to 4s, so inside each field the least significant nibble comes
first. Table 4 gives the layout.

.. table:: Table 4. Stride vector layout

   ===============================  ================  ============  ================  ============
   Field                            IPv4 strides      IPv4 bits     IPv6 strides      IPv6 bits
   ===============================  ================  ============  ================  ============
   Source address                   0 to 7            31:0          0 to 31           127:0
   Destination address              8 to 15           63:32         32 to 63          255:128
   Source port                      16 to 19          79:64         64 to 67          271:256
   Destination port                 20 to 23          95:80         68 to 71          287:272
   Protocol                         24 and 25         103:96        72 and 73         295:288
   Source-port checker hits         26 to 29          119:104       74 to 77          311:296
   Destination-port checker hits    30 to 33          135:120       78 to 81          327:312
   ===============================  ================  ============  ================  ============

Checker hit bit k of a port field sits at bit k of its 16-bit group. A reduced
build uses only the first V4Strides or V6Strides strides of these layouts.

6 Matching
==========

6.1 Rules
---------

A rule is a ternary pattern over the stride vector: a value and a mask of the
same width. A key matches a rule when every stride-vector bit whose mask bit is
1 equals the value bit. The software view of a rule (Section 9.3) is compiled
into this pattern as follows.

* Addresses, ports and protocol are copied as value and mask into their bits.
* A port that names checker k instead of a value has mask 0 over its port bits
  and requires hit bit k of its checker group to be 1. All other hit bits of
  the group are don't-care.
* A port that does not name a checker has every hit bit of its group don't-care.
* In an IPv4 rule the upper 96 bits of each address are not used.

A prefix of length p is a mask with the p most significant bits of the field
set. A /0 prefix matches every address and a /32 or /128 prefix matches one.

6.2 Banks, modules and index
----------------------------

The rule index is ``bank * 2R + module * R + row``, which is
``{bank, module, row[9:0]}`` in the shipped build. A lower index has higher
priority. Each bank is in IPv4 mode (modules 0 and 1) or IPv6 mode (module 0
only). Both banks are in IPv4 mode after reset.

An IPv4 key is searched in every IPv4 bank and an IPv6 key in every IPv6
bank. A bank of the other mode returns no hit for that key. The result is the
lowest-indexed valid rule that matches. On a miss the result has hit 0, index 0
and the default action.

6.3 Range checkers
------------------

There are 16 source-port checkers and 16 destination-port checkers. Checker k
hits when ``lower_k <= port <= upper_k`` (unsigned, both ends inclusive). A
checker whose lower bound exceeds its upper bound never hits. Lookups use the
active set of bounds. Software writes a shadow set and copies it into the
active set in one step with the Commit checkers command. Shadow and active
bounds are 0 after reset, so each checker then hits port 0 only.

7 Key and result streams
========================

7.1 Key handshake
-----------------

A key is accepted on a rising edge where ``key_valid_i`` and ``key_ready_o``
are both high. ``key_ready_o`` depends only on internal state, never
combinationally on ``key_valid_i`` or ``res_ready_i``. It is high when all of
the following hold:

* the block is out of reset and initialization has finished (Section 12),
* CTRL.INTAKE_EN is 1,
* a result credit is free,
* no forced bubble is being inserted in this cycle.

A CTRL write takes effect on ``key_ready_o`` in the cycle in which its B
response is first offered, so no key is accepted from that cycle on after a
write that clears INTAKE_EN.

The credit pool holds 17 credits, equal to the depth of the result buffer. A
credit is taken when a key is accepted and returned on the edge where its
result is taken at the result port.

The update engine needs empty pipeline slots to write the tables and to probe
them. A cycle without an accepted key is such a slot, so idle cycles serve the
engine. While the engine has work, the key port also drops ``key_ready_o`` for
one cycle (a forced bubble) in every cycle in which the other conditions above
hold and no forced bubble fell in the BubbleSpacing - 1 (15) cycles before it
since the last reset. ``key_ready_o`` drops for a forced bubble whether or not
a key is offered. Two forced bubbles are therefore at least BubbleSpacing (16)
cycles apart, and a forced bubble before a reset never delays one after it.
Forced bubbles occur only while the engine has work.

Throughput is therefore at least 15 keys in every 16 cycles while keys are
offered continuously and results are taken at once, whatever the update load.

A doorbell that takes a queue entry while the queue is empty and no readback
is BUSY gives the engine work from the cycle in which its B response is first
offered until the edge on which that entry is released (Section 8.3).

7.2 Result handshake and latency
--------------------------------

Results leave in acceptance order. A result is taken on a rising edge where
``res_valid_o`` and ``res_ready_i`` are both high, and the result fields are
stable while ``res_valid_o`` is high and ``res_ready_i`` low.

The result of a key accepted on edge n is due in the cycle after edge n+15.
``res_valid_o`` is high in every cycle from the one in which the oldest result
not yet taken is due until that result is taken. When ``res_ready_i`` is held
high, each result is offered when due and taken on edge n+16: the latency is
exactly 16 cycles, for every rule set and update load.
When ``res_ready_i`` is low, results wait in the result buffer and intake stops
once the credits run out. The latency never grows beyond 16 cycles for a key
accepted while ``res_ready_i`` is high, if ``res_ready_i`` stays high until its
result is taken, because the buffered backlog always drains ahead of it.

8 Commands and visibility
=========================

8.1 Commands
------------

Software stages a rule in the staging registers and writes the DOORBELL
register with an opcode and an index. Table 5 lists the commands.

.. table:: Table 5. Commands

   ======  ==================  ================================================  ===========
   Opcode  Command             Effect at commit                                  Queue entry
   ======  ==================  ================================================  ===========
   1       Write rule          Rule at INDEX becomes the staged rule, valid,     yes
                               with the staged action
   2       Delete rule         Rule at INDEX becomes invalid                     yes
   3       Write action        Action of INDEX becomes the staged ACTION         yes
   4       Commit checkers     Active bounds become the shadow bounds            no
   5       Set bank mode       BANK takes MODE; every rule of BANK invalid       yes
   6       Read rule           Readback of INDEX starts (Section 10)             no
   ======  ==================  ================================================  ===========

Every other opcode is unknown. Only Set bank mode uses the BANK and MODE
fields of DOORBELL. A Write rule is compiled for the mode that its bank has
after all earlier commands. Write action changes only the action of an index
and leaves its match pattern and valid bit alone. After a Set bank mode, every
rule of the bank is invalid and the actions of its indices keep their values.
This holds also when MODE equals the mode the bank already has.

8.2 Commit and visibility
-------------------------

A command commits when its doorbell is taken, in doorbell order. Its effect
is visible to lookups at once through the update override, while the tables
and the action memory are written in the background. Every lookup sees the
rules, actions, modes and checkers as they stand after some prefix of the
committed command sequence, never a mixture. The prefix grows monotonically
in key acceptance order.

Let w be the edge of the doorbell's W handshake and b the edge of its B
handshake. A key accepted on or before edge w-2 never sees the command. A key
accepted on or after edge b always sees it. A key accepted between them may see
it or not, subject to the prefix rule. The doorbell's B response follows the later
of its AW and W handshakes within 8 cycles once the block is initialized and
``s_axi_bready_i`` is high, so every command commits well within the 300-cycle
update target.

8.3 Queue and write-back
------------------------

Write rule, Delete rule, Write action and Set bank mode each hold one of the
QueueDepth (4) queue entries from commit until their write-back has finished.
Write-back runs in commit order. A Write rule needs 16 slots and the other
queued commands need one slot. While a readback is BUSY, its probes also take
one slot after each entry written back (Section 10). STATUS.QUEUE_LEVEL gives
the number of occupied entries. A doorbell that needs an entry when all are
occupied is refused.

The write-back time of an entry is counted from the edge on which it reaches
the head of the queue to the edge on which it is released. QUEUE_LEVEL falls
on that edge unless another doorbell takes an entry on the same edge. An
entry reaches the head when the entry ahead of it is released, or at its
commit if the queue is empty. Under a saturating key stream every slot
is a forced bubble (Section 7.1), and a forced bubble reaches the update
engine three edges after the key port. The first slot of an entry is forced
at most BubbleSpacing cycles after the entry reaches the head, and each
further slot BubbleSpacing cycles after the one before. An entry that needs S
slots, plus one probe slot, is therefore released within T_wb cycles of
reaching the head:

::

   T_wb = 3 + (S + 1) x BubbleSpacing

   Write rule              3 + (16 + 1) x 16  =  275 cycles
   Other queue commands    3 + (1 + 1) x 16   =   35 cycles

The figures are for the shipped build. S follows from the 16 words of a
stride table, so BubbleSpacing is the only parameter in the bound. A queue
that holds QueueDepth Write rules is empty within QueueDepth x 275 = 1,100
cycles of its last commit.

A queue command refused with QUEUE_FULL waits only for the entry at the head
to be released, so QueueDepth does not enter into the wait. Software that
retries at once, offering the next doorbell as soon as the refused one has its
B response, is accepted at the first retry after that release. Counted from
the W handshake of the first refused doorbell to that of the accepted one,
the refusal lasts at most T_wb of the head entry plus one retry interval (from
one W handshake to the next). Under a saturating key stream that is 275 cycles
plus one retry interval with a Write rule at the head, and 35 cycles plus one
retry interval with any other command at the head.

8.4 Errors
----------

A refused or invalid doorbell is answered with SLVERR, changes nothing, sets
its bit in ERROR and records its code in ERROR_CODE. The codes are listed in
Table 6.

.. table:: Table 6. Doorbell error codes

   ====  ==================  ========================================================
   Code  Name                Cause
   ====  ==================  ========================================================
   1     QUEUE_FULL          Queue command while QUEUE_LEVEL equals QueueDepth
   2     READBACK_BUSY       Read rule while RB_STATUS.STATE is not IDLE
   3     BAD_INDEX           Write rule, Delete rule, Write action or Read rule
                             naming module 1 of a bank in IPv6 mode (after all
                             earlier commands), or an index of 4R or more
   4     BAD_OPCODE          Unknown opcode
   ====  ==================  ========================================================

Checks are made in the order BAD_OPCODE, BAD_INDEX, then QUEUE_FULL or
READBACK_BUSY. Set bank mode and Commit checkers ignore INDEX. ERROR_CODE
changes only at a refusal, so an accepted doorbell, a write to ERROR and an
access answered with SLVERR for another reason leave it alone. QUEUE_LEVEL
rises only at an accepted queue command, so a queue command that follows a
read of QUEUE_LEVEL below QueueDepth, with no other doorbell between them, is
never refused with QUEUE_FULL.

9 Registers
===========

9.1 Access rules
----------------

Registers are 32 bits wide at word-aligned offsets of a 4 KB space. One write
and one read may be in progress at a time. The AW or W handshake of a second
write never comes before the B handshake of the first, and the AR handshake
of a second read never before the R handshake of the first. The slave accepts
AW and W in either order. Writes take effect in the order of their W
handshakes. Table 7 gives the responses.

.. table:: Table 7. Access outcomes

   ==========================================  ==========  ======================================
   Access                                      Response    Effect
   ==========================================  ==========  ======================================
   Read of a mapped register                   OKAY        Current value
   Read of a write-only register               OKAY        Reads 0
   Read of an unmapped or unaligned address    SLVERR      Reads 0
   Write of a RW or W1C register               OKAY        Bytes with WSTRB set are written
   Write of DOORBELL or RB_CTRL                see 8.4     WSTRB ignored, the whole word acts
   Write of a read-only register               SLVERR      None
   Write of an unmapped or unaligned address   SLVERR      None
   ==========================================  ==========  ======================================

The R response is offered in the cycle after the AR handshake. The B response
of a write other than DOORBELL is offered in the first or second cycle after
the later of its AW and W handshakes. The B response of a doorbell follows
within the bound of Section 8.2.

A write takes effect no earlier than its W handshake and no later than its B
handshake. A read of the same register whose AR handshake is on or before that
W handshake returns the value before the write, one whose AR handshake is
after the B handshake returns the value after it, and one in between may
return either.

9.2 Register map
----------------

The registers are listed in Table 8.

.. table:: Table 8. Register map

   ======  ==================  ======  ==========  ===============================================
   Offset  Name                Access  Reset       Content
   ======  ==================  ======  ==========  ===============================================
   0x000   ID                  RO      0x4D41434C  Block identifier
   0x004   CONFIG              RO      build       [3:0] log2 R, [11:4] V4Strides,
                                                   [19:12] V6Strides, [23:20] QueueDepth,
                                                   [31:24] BubbleSpacing
   0x008   CTRL                RW      0x1         [0] INTAKE_EN
   0x00C   STATUS              RO      -           [2:0] QUEUE_LEVEL, [3] BUSY, [4] INIT_DONE,
                                                   [6:5] RB_STATE, [8] BANK0_MODE, [9] BANK1_MODE
   0x010   ERROR               W1C     0           [0] QUEUE_FULL, [1] READBACK_BUSY,
                                                   [2] BAD_INDEX, [3] BAD_OPCODE
   0x014   ERROR_CODE          RO      0           [2:0] code of the last refused doorbell
   0x018   IRQ_STATUS          W1C     0           [0] RB_DONE, [1] CMD_ERROR, [2] QUEUE_EMPTY
   0x01C   IRQ_ENABLE          RW      0           Same bits as IRQ_STATUS
   0x020   DEFAULT_ACTION      RW      0           Action of a miss
   0x024   DOORBELL            WO      -           [11:0] INDEX, [16] BANK, [20] MODE,
                                                   [27:24] OPCODE
   0x028   RB_CTRL             WO      -           [0] RELEASE
   0x02C   RB_STATUS           RO      0           [1:0] STATE, [2] RULE_VALID, [3] MODE,
                                                   [27:16] INDEX
   0x100   SRC_VALUE0..3       RW      0           Source address value, word k holds bits 32k+31:32k
   0x110   SRC_MASK0..3        RW      0           Source address mask
   0x120   DST_VALUE0..3       RW      0           Destination address value
   0x130   DST_MASK0..3        RW      0           Destination address mask
   0x140   PORT_VALUE          RW      0           [15:0] source port, [31:16] destination port
   0x144   PORT_MASK           RW      0           [15:0] source port mask, [31:16] destination
   0x148   PROTO               RW      0           [7:0] value, [15:8] mask
   0x14C   CHECKER_SEL         RW      0           [3:0] SPORT_CHECKER, [7] SPORT_USE,
                                                   [11:8] DPORT_CHECKER, [15] DPORT_USE
   0x150   ACTION              RW      0           Action word
   0x180   RB_SRC_VALUE0..3    RO      -           Readback, same layout as 0x100 to 0x150
   ...     ...                 RO      -           (offset + 0x80 for every staging register)
   0x1D0   RB_ACTION           RO      -           Readback action
   0x200   SRC_SHADOW0..15     RW      0           Source checker k at 0x200 + 4k:
                                                   [15:0] lower, [31:16] upper
   0x240   DST_SHADOW0..15     RW      0           Destination checkers, same layout
   0x280   SRC_ACTIVE0..15     RO      0           Active source checkers
   0x2C0   DST_ACTIVE0..15     RO      0           Active destination checkers
   ======  ==================  ======  ==========  ===============================================

Every offset not listed is unmapped, and register bits not listed read 0 and
ignore writes. STATUS.BUSY is 1 while the queue holds an entry or RB_STATE is
BUSY. BANKn_MODE is the mode after all committed commands. MODE fields use 0
for IPv4 and 1 for IPv6.

A write of a SRC_SHADOW or DST_SHADOW register has reached the shadow set
when its B response is offered. A read of that register and a Commit checkers
doorbell issued after the B handshake, even in the next cycle, see the new
bounds.

9.3 Staging registers
---------------------

The staging registers hold the software view of one rule. Address, port and
protocol values are compared only where their mask bit is 1. When SPORT_USE is
1 the source port is matched by checker SPORT_CHECKER and PORT_VALUE and
PORT_MASK for the source port are ignored. DPORT_USE works the same way for
the destination port. Write rule copies the staging registers as they stand
when its doorbell is taken, so a later staging write never reaches a committed
rule. Write action uses ACTION only. Staging registers keep their values after
a doorbell.

9.4 Interrupts
--------------

IRQ_STATUS.RB_DONE is set when a readback ends (STATE becomes DONE or
SUPERSEDED). CMD_ERROR is set whenever a doorbell is answered with SLVERR.
QUEUE_EMPTY is set when QUEUE_LEVEL falls to 0, but not by a reset. A bit of
IRQ_STATUS or ERROR that the block sets in the same cycle as a write of 1 to it
stays set. ``irq_o`` is high while any bit is set in both IRQ_STATUS and
IRQ_ENABLE. It is driven from a register, so it follows a status change by one
cycle.

9.5 Default action
------------------

DEFAULT_ACTION is applied to a miss near the end of the pipeline. A key
accepted 16 or more cycles before the W handshake of a DEFAULT_ACTION write
returns the old value, and a key accepted after its B handshake returns the
new one. A key accepted in between may return either, and once a miss has
returned the new value every later miss does.

10 Readback
===========

Read rule returns a rule as it was committed at its Read doorbell. At most one
readback exists at a time. RB_STATUS.STATE and STATUS.RB_STATE encode the
readback states as IDLE 0, BUSY 1, DONE 2 and SUPERSEDED 3. RB_STATUS.STATE moves from IDLE to BUSY at the
doorbell and to DONE when the rule has been read. Software then reads the
readback registers, which keep their content until it writes RB_CTRL.RELEASE,
and STATE returns to IDLE. RELEASE returns STATE to IDLE from DONE or
SUPERSEDED and has no effect in IDLE or BUSY. A Read rule doorbell while STATE
is not IDLE is refused with READBACK_BUSY. The readback registers (RB_SRC_VALUE0
to RB_ACTION) and RB_STATUS.RULE_VALID hold the rule only in state DONE. In the
other states they read with OKAY and undefined content. RB_STATUS.STATE, MODE
and INDEX are defined in every state.

A readback first waits until every older queued command for the same bank and
row, and every older Set bank mode of the bank, has been written back. If,
while it is BUSY, a younger command for the same bank and row, or a younger Set
bank mode of the bank, becomes due for write-back, the readback ends with STATE
SUPERSEDED, so that it never holds up rule updates. Software then reads no
fields, writes RELEASE and may retry. Commands on other rows, and Set bank mode
of the other bank, never end a readback. Only the bank and the row are
compared, so index ``{b, 1, r}`` in IPv4 mode supersedes a readback of
``{b, 0, r}``.

The readback registers present the rule in the staging layout, with every value
bit under a 0 mask bit read as 0. A port that was matched by a checker reads
SPORT_USE or DPORT_USE 1, its checker number, and value and mask 0. A port that
no checker matches reads its USE bit 0 and its checker number 0. An IPv4 rule
reads 0 in the upper address words. In a reduced build, every field bit beyond
the strides that the build uses (Section 5) reads 0. RB_STATUS.RULE_VALID is
the valid bit of the rule. A deleted rule reads back with RULE_VALID 0 and the
fields and action it had before the delete. After a Set bank mode of its bank,
or for a rule never written since reset, RULE_VALID is 0 and the other fields
are undefined. RB_STATUS.MODE and INDEX give the mode of the bank at the last
accepted Read doorbell and the index it named. They keep these values until
the next accepted Read doorbell, and read 0 after reset.

A readback takes one slot per table word and one for the valid bit (545 slots
in IPv4 mode, 1,313 in IPv6 mode). While queued commands wait for write-back,
probes get one slot for each command written back. Readback has no time
target.

11 Requests that meet
=====================

Table 9 gives the outcome, or the freedom of order, wherever two requests
meet on one address or resource.

.. table:: Table 9. Meeting requests

   ==================================================  ============================================================
   Case                                                Outcome
   ==================================================  ============================================================
   Doorbell and a staging write                        Writes are taken one at a time in W-handshake order. The
                                                       doorbell uses the staging values of every write taken before
                                                       it and none taken after it.
   Shadow-bound write and Commit checkers              Likewise by order. A shadow write after the commit reaches
                                                       the active set only at the next commit.
   AXI read and write of one register                  Value before the write up to its W handshake, after it from
                                                       its B handshake, either in between (Section 9.1).
   Two writes, or two reads                            The second is not accepted before the response of the first
                                                       (Section 9.1).
   Key and a command on a rule it could match          The key sees the whole rule before or after the command, as
                                                       the window of Section 8.2 allows, never a mixture.
   Key and Commit checkers                             The key uses either every old bound or every new bound of
                                                       both checker sets (Section 8.2).
   Miss and a DEFAULT_ACTION write                     Old or new value within the window of Section 9.5, never the
                                                       old value after a miss has returned the new one.
   Two commands on one index                           Applied in doorbell order. The youngest Write rule or Delete
                                                       rule decides matching. The youngest Write rule or Write
                                                       action decides the action.
   Queue command while every entry is occupied         Refused with QUEUE_FULL and no effect until the head entry
                                                       is released (Section 8.3). Read rule and Commit checkers
                                                       need no entry, so a full queue never refuses them.
   Doorbell while a command is being written back      Commits at once if an entry is free.
   Set bank mode and queued commands of that bank      Older commands of the bank cease to match at the switch. The
                                                       bank reads as empty until rewritten. Younger commands are
                                                       checked and compiled for the new mode.
   Set bank mode and lookups in flight                 Lookups accepted before the switch finish on the old mode,
                                                       later ones use the new mode. The other bank keeps serving
                                                       throughout.
   Read rule and a later command on the same bank and  The readback returns the rule as committed at the Read
   row, or a later Set bank mode of the bank           doorbell, or ends SUPERSEDED (Section 10).
   Read rule and an older queued command on the same   The readback waits for its write-back and returns the rule
   bank and row                                        with the command applied.
   Read rule while a readback exists                   Refused with READBACK_BUSY in BUSY, DONE and SUPERSEDED.
   RELEASE and a readback in BUSY or IDLE              No effect.
   Status bit set by the block and a write of 1 to it  The bit stays set (Section 9.4).
   in one cycle
   Key and update slot                                 A table write or probe only uses a cycle with no key.
   Reset and a key offered or in flight                No key is accepted in reset. Keys accepted before it produce
                                                       no result.
   Reset and a result waiting with res_ready_i low     res_valid_o falls with the reset and the result is never
                                                       offered again.
   Reset and an AXI transfer in progress               The transfer is abandoned with no response. It leaves no
                                                       visible effect, because reset clears every register and
                                                       every rule is invalid after it.
   Doorbell before initialization ends                 Taken, with its B response after initialization (Section
                                                       12).
   ==================================================  ============================================================

12 Reset and initialization
===========================

``rst_ni`` is asserted asynchronously and released synchronously inside the
block after two clock edges. A reset pulse needs no clock edge inside it. While
the block is in reset, ``key_ready_o``, ``res_valid_o``, ``irq_o`` and every
AXI ready and valid output are low, so no port accepts a transfer.

Reset empties the pipeline, the result buffer and the command queue, ends any
readback (STATE IDLE), returns both banks to IPv4 mode and clears every
register to its reset value. Keys in flight produce no result. The rule tables
and the action memory are not reset. After reset the block writes every valid
bit to 0, and ``key_ready_o`` stays low until that is done (STATUS.INIT_DONE).
``key_ready_o`` first rises in the cycle after the fourth rising edge of
``clk_i`` after ``rst_ni`` rises, two edges for the reset synchronizer and two
initialization slots, in every build. A master may offer a key or an AXI
transfer in the first cycle after ``rst_ni`` rises. The AXI handshake follows
once the internal reset has ended, and the key handshake once initialization
has ended. No AXI handshake falls before the fourth edge, on which
initialization ends, so a doorbell's B response is first offered in the cycle
after the fifth edge at the earliest. After reset every rule reads as invalid
and every action is undefined until written.

13 Simulation backdoor
======================

For simulation only, a testbench may preload rules with no key in flight and
an empty queue, after INIT_DONE. Table t of bank b is the array
``g_bank[b].u_stride_bank.g_table[t].u_ram.mem_q`` below ``macl_top``, with 17
words of R bits. Bit r of word w of stride table t is 1 when stride value w
satisfies the rule of row r at that stride. The tables are laid out as follows.

* IPv6 mode: table t serves stride t (0 to V6Strides-1), valid table
  V6Strides.
* IPv4 mode: module m uses table m x V4Strides + s for stride s and valid table
  V6Strides + m.
* Word 0 of a valid table holds the valid bits. Word 16 of every table must
  hold all ones.

The action memory is ``u_resolver.u_action_ram.mem_q``, 4R words of 32 bits
indexed by rule index.
