=================================
Motala-ACL Architecture
=================================

1 Design
========

Motala-ACL implements the StrideBV search of "A Scalable and Modular
Architecture for High-Performance Packet Classification" (Section 3) with the
explicit range search of its Section 4, in the parallel low-latency
arrangement of its Fig. 5. Every 4-bit stride of the stride vector
(interface specification, Section 5) addresses its own stride table. A table
word is a vector with one bit per rule, and the vectors read for one key are
ANDed, so a surviving bit marks a rule that matches every stride. Degree-4
pipelined priority encoders pick the lowest matching rule of every module of
R rules, and a global resolver picks the lowest module hit and fetches the
32-bit action word.

Every stride is looked up in the same cycle, so latency does not depend on key
width, and the pipeline has no data-dependent stall. A key is accepted per
cycle and its result is offered exactly 16 cycles later.

2 Units
=======

Table 1 lists the units and their modules.

.. table:: Table 1. Units

   ===========================  ======================  ==========================================
   Unit                         Module                  Function
   ===========================  ======================  ==========================================
   Key front end                macl_key_frontend       Intake, credits, forced bubbles, stride
                                                        vectors, table addresses, context delay
   Range checker bank           macl_range_bank         2 x 16 checkers, shadow and active bounds
   Stride table array           macl_stride_bank        84 tables of 17 x R bits per bank
   Match-vector reduction       macl_match_reduce       Group AND, module vectors, overrides,
                                                        readback tap, two priority encoders
   Global resolver              macl_resolver           Lowest hit, action memory, result buffer
   Rule update engine           macl_update_engine      Commit, override entries, write-back,
                                                        readback, initialization
   Control and status           macl_csr                AXI4-Lite registers, doorbell, interrupt
   ===========================  ======================  ==========================================

Shared blocks are the package ``macl_pkg``, the assertion macros
``macl_assert.svh``, the RAM wrappers ``macl_ram_1r1w`` and ``macl_ram_1rw``,
the FIFO ``macl_fifo``, the delay line ``macl_delay`` and the reset
synchronizer ``macl_reset_sync``.

3 Pipeline
==========

Table 2 gives the stage map. Edge numbers count clock edges after the edge
that completes the key handshake. A signal "at stage S" is held in a register
loaded on edge S, or is derived from such registers, and belongs to the
lookup or bubble that occupies stage S. A unit that consumes a signal at stage
S combines it with its own stage-S data and registers the result on edge S+1.

.. table:: Table 2. Pipeline stages

   ====  =====  ======================================================================
   Edge  Stage  Work
   ====  =====  ======================================================================
   0     In     Key, type, flag and tag captured on the handshake edge
   1     K1     Key copied to K1; checker compares on the K1 ports
   2     K2     Checker hits registered; stride vectors formed from K2 registers
   3     K3     Table addresses and read enables, bank modes, override snapshot,
                slot operation of the update engine
   4     T0     Addresses replicated near the tables, probe addressing muxed in
   5     T1     Tables sample the read address, or the write of a slot
   6     R1     AND of the tables of each group (0 to V4-1, V4 to 2V4-1, 2V4 to V6-1)
                with valid table V6 folded into the first group
   7     R2     Module vectors by mode, search enable, bank flush, override row masks;
                readback tap before the masks
   8-11  P1-P4  Degree-4 priority encoders, R to 1, at most two levels per stage
   12    G      Lowest hit over the four module results and the override candidate
   13    A1     Action memory samples the index, or the action access of a slot
   14    A2     Action word registered; override action or default action applied
   15    O      Result written into the result buffer
   16    Out    Earliest result handshake
   ====  =====  ======================================================================

Configuration is sampled once per lookup and then travels with it: checker
bounds in the K1 to K2 compare, bank modes and the override snapshot at K3,
the default action at A2. Commands commit one per cycle at most, and the
checker and override sampling points are one edge apart, so every lookup sees
a prefix of the command sequence.

4 Unit boundaries
=================

Table 3 lists the signals that cross unit boundaries with their stage. The
port names are those of ``macl_top``.

.. table:: Table 3. Internal interfaces

   ======================  ================  ========  =================================================
   Signal                  From -> to        Stage     Meaning
   ======================  ================  ========  =================================================
   sport_k1, dport_k1      front -> range    K1        Ports of the K1 key
   src_hit_k1, dst_hit_k1  range -> front    K1        Combinational hits against the active bounds
   k2_valid, k2_type,      front -> engine   K2        K2 lookup present, its type and stride vector
   k2_strides                                          (IPv4 in the low bits, upper bits 0)
   slot_req                engine -> front   -         Engine needs slots; front end forces bubbles
   bank_mode               engine -> front   -         Mode of each bank after all commits
   ctx_k3                  front -> top      K3        Lookup context, read by the top's assertions
   tbl_addr_k3, tbl_ren    front -> table    K3        Read word (0 to 15) and enable of every table
   tbl_wr_k3               engine -> table   K3        Table write of a slot, one per bank
   probe_k3                engine -> table   K3        Probe of a slot: probed table reads ``word``,
                                                       every other table of the bank reads word 16
   tbl_rdata_t1            table -> reduce   T1        Read data of every table
   ctx_r1.search/mode      front -> reduce   R1        Bank searched by this lookup, bank mode
   ovr_mask_r1, flush_r1   engine -> reduce  R1        Rows to mask, bank flush
   probe_r1                engine -> reduce  R1        Probe of the slot at R1 (bank, mode, module, row)
   tap_valid/bit_r2        reduce -> engine  R2        Probed bit, before masks and flush
   mod_hit/row_p4          reduce -> resolv  P4        Lowest hit of each module
   ctx_p4                  front -> resolv   P4        Lookup context
   ovr_cand_p4             engine -> resolv  P4        Best override candidate index
   act_op_g                engine -> resolv  G         Action write or read of a slot
   ovr_act_a1              engine -> resolv  A1        Override actions, at most one per index
   act_rvalid/rdata_a2     resolv -> engine  A2        Action read by a slot
   cmd, cmd_resp           csr <-> engine    -         Doorbell command and its response; the command
                                                       commits on the edge of its handshake
   bounds_wr               csr -> range      -         Shadow bound write
   chk_commit              engine -> range   -         Copy shadow bounds to active, high in the
                                                       handshake cycle of Commit checkers
   ======================  ================  ========  =================================================

A slot is a pipeline position with no lookup. The engine sees one entering K3
when ``k2_valid`` is low and attaches at most one operation to it: a table
write for each bank, or a probe, and an action access. The operation is
registered at K3 with the context of the slot, and the engine delays its own
copies to R1, G and A1 as Table 3 requires.

5 Update override
=================

The engine holds QueueDepth entries in commit order. An entry is created at
the doorbell of Write rule, Delete rule, Write action or Set bank mode and is
released when its write-back is done. Write rule is compiled at commit into a
ternary pattern over the stride vector (value and mask) for the mode of its
bank. At K3 the engine forms a snapshot for the lookup entering K3.

* An entry applies to the lookup when the lookup's type equals the entry's
  mode and no younger Set bank mode of the entry's bank has committed.
* Masking: a row is masked when an applying Write rule or Delete rule entry
  names it. Masks are sent to R2 as the entry indices.
* Candidate: for each index, the youngest applying Write rule or Delete rule
  entry decides. If it is a Write rule whose pattern matches the lookup's
  strides, the index is a candidate. The lowest candidate goes to G.
* Action: for each index, the youngest applying Write rule or Write action
  entry supplies the action. These go to A2 with their indices, and the
  resolver uses one when its index wins.
* Flush: a bank is flushed from the commit of a Set bank mode until its
  write-back slot has passed K3. A flushed bank contributes no module hit.

Deciding matching and actions separately keeps a Delete rule or a new rule in
force when a Write action of the same index follows it.

6 Write-back and slots
======================

Write-back takes the oldest entry and uses slots as they pass K3. Because the
slot passes K3 after the entry was created, every lookup ahead of it has seen
the entry, and every lookup behind it reads the written tables.

* Write rule, 16 slots. Slot w writes word w of every stride table of the
  module with the column of the rule set to the compiled bit of that table
  (one-hot column mask). Slot 0 also clears the valid bit and carries the
  action write to A1, and slot 15 sets the valid bit.
* Delete rule, one slot: valid bit cleared.
* Write action, one slot: action write.
* Set bank mode, one slot: word 0 of both valid tables of the bank cleared
  with all columns written. The flush ends with this slot.

The entry is released on the edge that its last slot passes K3. Snapshots and
override data travel with each lookup, so an entry's storage can be reused at
once.

After reset the engine uses two slots on both banks: word 16 of every table
written to all ones, then word 0 of both valid tables written to zeros.
``init_done`` then rises and keys are accepted.

The engine raises ``slot_req`` while it has work. The front end then drops
``key_ready_o`` for one cycle, whether or not a key is offered, at most once in
BubbleSpacing cycles. Idle cycles serve the engine as well.

7 Readback
==========

A probe reads one bit of the rule's column. The probed table reads the stride
word and every other table of the bank reads its all-ones word 16, so the
module vector bit of the row equals the probed bit. The tap at R2 takes that
bit before masks and flush, using the mode recorded at the Read doorbell. A
readback probes every word of every stride table of the module and word 0 of
its valid table, and reads the action with an action access, then decodes the
columns into the staging layout (interface specification, Section 10).

For one stride with column c (bit w of c for word w), mask bit i is 1 when
some w has ``c[w] != c[w xor 2^i]``, and the value is the lowest w with
``c[w] = 1``, with bits under a 0 mask cleared. The checker group of a port
names checker k when its mask has bit k set.

The action read rides on the first probe slot. Probes wait while an older
entry of the same bank and row or an older Set bank mode of the bank is
queued. A younger such entry at the head of the queue ends
the readback as superseded. While write-back has work, probes get one slot
after each entry written back.

8 Memories
==========

Table 4 lists the memories and the ASAP7 macros behind the wrappers.

.. table:: Table 4. Memories

   ========================  ===========================  ====================  ================================
   Memory                    Size                         Wrapper               ASAP7 mapping
   ========================  ===========================  ====================  ================================
   Stride and valid tables   2 x 84 x 17 words x 1,024    macl_ram_1r1w         16 fakeregfile_64x64 per table
   Action memory             4,096 x 32                   macl_ram_1rw          2 fakeram7_2048x39
   ========================  ===========================  ====================  ================================

Each table has 16 words for the stride values and a seventeenth word that
holds all ones, which the probes of a readback read (Section 7).

A wrapper uses a behavioral array in simulation, and the macros when
``SYNTHESIS`` or ``MACL_MACRO_MODELS`` is defined and the array exceeds 4,096
bits. The macro simulation models in ``rtl/models`` are written to the
Liberty pin lists: writes overwrite under a bit mask, a read of the word
being written returns X, and reads are registered. The result buffer, queue,
bounds and readback registers are flip-flops.

9 Layout
========

The shipped build has about 219,000 standard cells and 2,690 macros after
synthesis (``make synth``), past the 40,000 cells up to which the flow lays
out a block whole. ``make pnr`` therefore lays out each unit alone at a
reduced size, from the one
``syn/config.mk`` and the one ``syn/constraint.sdc``, with ``DESIGN_NAME``
selecting the unit. ``make synth`` still synthesizes and times the whole top
at full size, which covers the paths between units before placement.

9.1 Layout size
---------------

Table 5 gives the parameters of the layout size. Each unit takes the values
of the parameters it has.

.. table:: Table 5. Layout size parameters

   ==============  =======  =======  ================================================
   Parameter       Shipped  Layout   Reason
   ==============  =======  =======  ================================================
   RulesPerModule  1,024    256      Smallest count whose tables still exceed 4,096
                                     bits, so they map to fakeregfile_64x64 macros
   V4Strides       34       3        Smallest stride count the design accepts
   V6Strides       82       6        Twice V4Strides, as the design requires
   ==============  =======  =======  ================================================

Table 6 lists the unit runs. One stride bank and one match-vector reduction
are laid out, because both banks are built from the same modules. The key
front end keeps the shipped stride counts, because at three IPv4 strides the
checker hits that it receives have no load and their capture would go
untimed. The top
level itself keeps only the reset synchronizer (two flip-flops), whose output
is a port of every unit run.

.. table:: Table 6. Unit runs of make pnr

   ==================  =========================================  ===================
   Unit                Contents                                   Macros
   ==================  =========================================  ===================
   macl_key_frontend   Intake, credits, strides, context delays   none
   macl_range_bank     2 x 16 checkers, shadow and active bounds  none
   macl_stride_bank    One bank of 8 tables                       32 fakeregfile_64x64
   macl_match_reduce   One bank's AND, masks, two encoders        none
   macl_resolver       Lowest hit, action memory, result buffer   1 fakeram7_2048x39
   macl_update_engine  Commit, override, write-back, readback     none
   macl_csr            AXI4-Lite registers, doorbell, interrupt   none
   ==================  =========================================  ===================

A unit passes when every net is routed, the router reports no DRC violation,
and neither setup at WC nor hold at BC has negative slack at 533 MHz.
``syn/check_pnr.py`` reads the reports of every unit and fails on a missing
unit, report or section and on an unparsed line.

9.2 Port budgets
----------------

Every unit is timed with the same 533 MHz clock (1,876 ps) and 40 ps of
uncertainty. A port budget is the time after the launching clock edge by
which a net is valid at the unit boundary. An input port takes the budget of
its net as its maximum input delay, and an output port takes the period
minus that budget as its maximum output delay, so the driving and the
receiving unit of a net share one period. Between units the receiver
assumes 50 ps more than the driver's budget, which leaves that much of every
period for the wires and clock skew of the top level. A net that passes
through a unit without a register gets the difference of its input and
output budgets as its through budget. Table 7 gives the budgets. A net not listed there is
driven from a register, or from a few gates after one, and has the default.

.. table:: Table 7. Port budgets (fraction of the period, ps)

   ===========================  ===================  ============  ===============
   Net                          From -> to           Budget        Receiver keeps
   ===========================  ===================  ============  ===============
   Default (register outputs)   any                  0.25 (469)    1,357 ps
   sport_k1, dport_k1           front -> range       0.20 (375)    1,451 ps
   src_hit_k1, dst_hit_k1       range -> front       0.75 (1,407)  419 ps
   cmd_valid, cmd               csr -> engine        0.20 (375)    1,451 ps
   cmd_resp                     engine -> csr        0.70 (1,313)  513 ps
   chk_commit                   engine -> range      0.70 (1,313)  513 ps
   slot_req                     engine -> front      0.40 (750)    1,076 ps
   rb_release                   csr -> engine        0.70 (1,313)  513 ps
   tbl_rdata_t1                 table -> reduce      0.35 (657)    1,169 ps
   Block inputs                 pins -> unit         0.30 (563)    1,313 ps
   Block outputs                unit -> pins         0.70 (1,313)  563 ps
   ===========================  ===================  ============  ===============

``res_valid_o`` of the resolver is both a block output and an input of the
front end, so it keeps the default budget and the minimum delays of an
inter-unit net. The table read data leave
the macros about 220 ps after their clock pins, which lag the registers of
the bank by up to about 90 ps, so that net gets 0.35 of the period, and the
reduction needs only four gates to its R1 register.

The budgets were derived from the combinational paths between the ports of
each unit, which Yosys lists when the cone of every output is traced back to
inputs through gates only. Table 8 gives every such path with its through
budget. A chain of them across units still fits in one period, because every
budget counts from the same launching edge (for example engine registers to
``slot_req`` by 750 ps, then through the front end to ``key_ready_o`` by
1,313 ps). The through budgets of Table 8 include the 50 ps wire allowance
at their inputs from other units.

.. table:: Table 8. Paths through a unit without a register

   ==================  ===================================  ==========================  ========
   Unit                From                                 To                          Budget
   ==================  ===================================  ==========================  ========
   macl_range_bank     sport_i, dport_i                     src_hit_o, dst_hit_o        982 ps
   macl_update_engine  cmd_valid_i, cmd_i                   cmd_resp_o, chk_commit_o    888 ps
   macl_csr            AXI AW and W inputs                  rb_release_o                750 ps
   macl_key_frontend   slot_req_i                           key_ready_o,                513 ps
                                                            forced_bubble_o
   macl_key_frontend   intake_en_i, init_done_i             key_ready_o,                794 ps
                                                            forced_bubble_o
   ==================  ===================================  ==========================  ========

The minimum delays hold the other side of each boundary. A driving unit must
keep an inter-unit output stable for 20 ps after its clock (minimum output
delay of -20 ps), and a receiving unit may rely on exactly that (minimum
input delay of 20 ps). Block ports keep 5 % of the period (94 ps) on both
sides. There is no false path, multicycle path or other timing exception.
The reset net from the synchronizer to the units is left to the integrating
design, and each unit receives it within the default budget.

The budgets count from the register clock. Before clock tree synthesis the
port delays refer to an ideal virtual clock. Once the tree is built,
``syn/cts_io.tcl`` moves every port delay onto the core clock at the register
whose WC clock latency is nearest the midpoint of the shortest and longest
in the unit (``-reference_pin``), before the flow repairs timing. Each corner
then uses that register's own latency, and the later stages keep the
reference in the constraints they write, which the sign-off check verifies
for every port. The integrating design balances its
clock tree so that the reference registers of all units are clocked
together, and the reset synchronizer drives every unit's reset port within
the default budget.

9.3 Timing repair
-----------------

The flow repairs hold after clock tree synthesis and again after global
routing. The parasitics of detailed routing later take up to about 10 ps
from short paths at BC, so hold is repaired with 20 ps to spare, and with
50 ps in the resolver, whose action memory address pins lost up to 32 ps,
and in the stride bank, whose macro write-mask pins lost up to 27 ps.
With that margin on every inter-unit port, the update engine needs more
hold buffers than the repair's default cap of 20 % of the instances, so the
repair after clock tree synthesis may add up to 50 %.

9.4 Macro clock tree
--------------------

The macros have a hold time of 50 ps on every input, and most of their write
inputs come straight from a register, so the macro clock pins must not lag
the register clock. The flow builds a separate clock tree for the macro
clock pins. With its default clusters of four macros up to 333 um apart, the
leaf wires of the earlier whole-top layout made the macro clock about 500 ps
later than the register clock at BC, and the hold buffers then needed at the
macro inputs could not be placed beside the tables. Every layout therefore
clusters at most two macros within 60 um, and it allows the hold buffer
cells HB1xp67 to HB4xp67, which the platform otherwise excludes with every
fractional-drive cell.

9.5 Stride bank floorplan
-------------------------

The stride bank is laid out on a fixed die of 193 x 174 um, and
``syn/stride_bank_macros.tcl`` places its 32 macros as a regular array in
the middle of the core. Each slice of 64 rules takes a pair of macro columns
that face each other across a 22 um channel, the left column mirrored so
that the pins of both columns are on the channel side. Table t sits in row
t mod 4, in the left column for tables 0 to 3 and in the right column for
tables 4 to 7. The address register of a table therefore drives one row of
the array, and the write-mask registers of a slice drive one pair. The
channel holds those registers, the leaf buffers of the macro clock tree and
the hold buffers of the macro inputs. Neighbouring pairs abut back to back,
because those edges carry no pins, and 18 um of rows on each side and 30 um
above and below the array are left for the other registers and the port
buffers.

Table 9 gives the clock tree settings of the stride bank, which differ from
those of Section 9.4.

.. table:: Table 9. Stride bank clock tree settings

   ===================================  =======  ==========================================
   Setting                              Value    Reason
   ===================================  =======  ==========================================
   -macro_clustering_size               4        The clock pins of two facing macros
   -macro_clustering_max_diameter       30 um    One leaf buffer per macro pair, inside
                                                 its channel
   -no_insertion_delay                  set      The macro tree is not delayed to the
                                                 mean register latency
   ===================================  =======  ==========================================

The macro clock may lead the register clock. Every macro input comes from a
register of the bank, so an early macro clock adds hold margin at the
macros, and every read data bit goes straight to a port whose budget counts
from the register clock, so it also adds setup margin there. The write and
address paths into the macros have most of a period to spare.

In the layout run of ``make pnr`` the macro clock pins were reached 304 to
537 ps after the clock port at WC and the registers 304 to 695 ps. Hold
repair added 823 buffers after clock tree synthesis and 98 after global
routing.
