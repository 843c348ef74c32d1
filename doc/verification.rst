=================================
Motala-ACL Verification Plan
=================================

1 Environment
=============

Every unit is verified at the top level, in two testbenches that drive
``macl_top`` through its own ports. Keys come from a parser model on the key
stream and rules are loaded through the simulation backdoor (interface
specification, Section 13) or through the AXI4-Lite registers. Every result is
compared with a C reference model over DPI, a linear first-match search over
the rule list written from the interface specification. The model also keeps
the committed command sequence, so a lookup that races an update is checked
against every prefix that its acceptance edge allows (Section 8.2 of the
interface specification). The update engine and the match-vector reduction
also have unit testbenches with their own reference models, and the shared
wrappers have one bench on the macro models and one on flip-flops.

Every test runs on a fixed seed from random initial state
(``--x-assign unique --x-initial unique``, ``+verilator+rand+reset+2``) with
the assertions of every module enabled. A test passes when it prints
``TEST PASSED``, exits with status 0 and has logged no error or failed
assertion. The benches are listed in Table 1.

.. table:: Table 1. Testbenches

   ============  =================  ===============================  ==============================================
   Bench         Top                Size                             Checks
   ============  =================  ===============================  ==============================================
   top           tb_top             Shipped                          Lookups against the reference model, latency,
                                                                     throughput, stalls, reset
   upd           tb_update          Shipped                          Commands, registers, readback, interrupts and
                                                                     updates under traffic against the model
   top_small     tb_top             128 rules per module             As top, for mutant runs
   upd_small     tb_update          128 rules per module             As upd, for mutant runs
   top_macro     tb_top             256 rules per module             As top, RAM wrappers on the macro models,
                                                                     rules loaded through the registers only
   engine        tb_update_engine   2 rules, 3 and 6 strides         Engine against its own model, atomicity check
   engine_med    tb_update_engine   64 rules, 34 and 82 strides      As engine, full stride counts
   reduce        tb_match_reduce    64 rules, reduced strides        Reduction and encoders against a reference
   reduce_full   tb_match_reduce    Shipped                          As reduce, encoders outside
   common        tb_common          Macro-sized arrays               RAM wrappers on the macro models, FIFO, delay
                                                                     line, reset synchronizer
   common_flops  tb_common          Macro-sized arrays               RAM wrappers on flip-flops
   ============  =================  ===============================  ==============================================

Outside CI, ``make netlist`` runs two tests on the netlist of the layout
build (architecture specification, Section 9) with the ASAP7 cell models and
the project's macro models: a reset from X in Icarus, which checks that every
control output is known during and after reset, and the test ``netlist`` of
the update bench in Verilator, built with ``MACL_NETLIST`` so that the bench
reaches the block through its ports only.

2 Coverage
==========

2.1 Metrics
-----------

``make test`` builds every bench with Verilator line, branch and user
coverage, and every test writes its own data file. ``make coverage`` then
merges the files of the test list with ``verilator_coverage`` and checks the
figures of Table 2. It needs no build or run of its own. It fails when a data
file of the test list is missing, when a line of a data file cannot be
parsed, when an exclusion no longer matches its line, when a cover bin is
empty, or when a figure is below its target.

.. table:: Table 2. Coverage targets

   ==========  ========================================================  ======
   Metric      Counted                                                   Target
   ==========  ========================================================  ======
   Lines       Source lines of ``rtl/`` reached by any test of any        90 %
               bench, per unit (folder under ``rtl/``) and in total
   Branches    Verilator branch points (both arms of every ``if`` and     90 %
               conditional operator), per unit and in total
   Cover bins  Every bin of every covergroup and every cover property     Every
               named in Table 3, and the cover properties of the RTL      bin
   ==========  ========================================================  ======

The macro simulation models (``rtl/models``) and every file under ``dv/`` are
outside the line and branch count. A line reached at any size counts, so a
unit bench at a reduced size covers the same lines as the shipped build.
Items of a ``case`` statement are Verilator line points and count as lines.
Code under ```ifdef SYNTHESIS`` is not compiled in simulation and is not
counted.

2.2 Exclusions
--------------

Every exclusion sits in ``dv/coverage/exclusions.txt`` with the file and line,
the text that must stand on that line, and the reason. An exclusion takes the
line, branch and cover points of its line out of the count. A hole is closed
with a test, never with an exclusion. Exclusions are limited to code that no
legal stimulus can reach and to points whose counters Verilator drops.

2.3 Cover points
----------------

The cover points are covergroups and cover properties in
``dv/coverage/macl_cover.sv``, bound into ``macl_top`` in both top-level
benches. They observe the ports and, where a port does not show the case,
internal signals by hierarchical reference. A covergroup bin is named
``group.point.bin`` and a cross bin joins its bins with ``_x_``. Verilator
returns 0 from ``get_coverage()``, so the bins are counted from the merged
data.

3 Features, rules and tests
===========================

Table 3 maps every feature and every rule of the interface specification to
the tests that exercise it and to the cover points that show it was reached.
Test names are bench:test as registered in ``dv/*.mk`` and ``dv/*/*.mk``.
Sections refer to the interface specification.

.. table:: Table 3. Test plan

   ===  ========================================  ========  ========================================  ============================================
   No   Feature or rule                           Section   Tests                                     Cover points
   ===  ========================================  ========  ========================================  ============================================
   1    First match over a full IPv4 table        6.1, 6.2  top:random_full, top:latency,             winner_v4_cg.module_id
                                                            reduce:random, reduce_full:random
   2    First match over IPv6 banks               6.2       top:frontdoor_v6, top:prefix,             winner_v6_cg.module_id
                                                            top_macro:frontdoor_v6
   3    Each key type against each bank mode      6.2       top:key_types, top:mixed,                 key_mode_cg.type_x_modes
                                                            top:bank_switch, upd:bank_switch,
                                                            upd:mixed_catchall
   4    A hit in each module of each bank         6.2       top:index_edges, top:mixed,               winner_v4_cg.module_id,
                                                            top:key_types                             winner_v6_cg.module_id
   5    Lower index wins, module and bank edges   6.2       top:index_edges, reduce:prio_single,      winner_v4_cg.module_id
                                                            reduce:prio_random
   6    Miss returns hit 0, index 0 and the       6.2, 9.5  top:empty                                 ResultMiss_C
        default action
   7    /0, /32 and /128 prefixes                 6.1       top:prefix, top:frontdoor_v4,             rule_cg.mode_x_src_prefix,
                                                            top:frontdoor_v6                          rule_cg.dst_prefix
   8    Range of 0 to 65,535 against a checker    6.1, 6.3  top:full_range                            FullRangeSrcHit_C, FullRangeDstHit_C,
        left as don't-care                                                                            rule_cg.sport_x_dport
   9    A key hitting several checkers            6.3       top:multi_checker                         checker_cg.src_hits, checker_cg.dst_hits
   10   Empty checker, bounds after reset         6.3       top:full_range                            checker_cg.src_hits, checker_cg.dst_hits
   11   Every rule matching                       6.1       top:all_match                             AllMatchBank0_C, AllMatchBank1_C
   12   Rule compile against the field semantics  6.1       top:selfcheck, top:frontdoor_v4           rule_cg.sport_x_dport
   13   Commit checkers takes the whole shadow    6.3, 8.1  upd:commit_shadow, top:frontdoor_v4       CommitAfterShadow_C, ShadowAfterCommit_C
        set
   14   Credits, intake stops when they run out   7.1       top:stall                                 KeyHeldByCredits_C, CreditsExhausted_C
   15   Forced bubbles, at most one in 16 cycles  7.1       top:throughput, upd:saturate,             BubbleWithKeyOffered_C, ForcedBubble_C
                                                            upd:bubbles
   16   Throughput of 15 keys in 16 cycles        7.1       top:throughput, upd:saturate              measured by the tests
   17   Latency of exactly 16 cycles              7.2       top:latency, top:stall, upd:saturate      measured by the tests
   18   Result backpressure, fields held          7.2       top:random_full, top:stall                ResultBackpressure_C
   19   Every command of Table 5                  8.1       upd:random_gaps, upd:saturate,            command_cg.opcode, writeback_cg.entry
                                                            upd:delete_action, top:frontdoor_v4
   20   Commit at the doorbell, visibility        8.2       upd:random_gaps, upd:saturate,            override_cg.outcome, OverrideAction_C
        window                                              engine:random
   21   Override candidate beating and losing to  8.2       upd:saturate, upd:mixed_catchall,         override_cg.outcome
        a table hit                                         upd:random_gaps, upd:override_race
   22   Doorbell to commit within 300 cycles      8.2       upd:burst4                                DoorbellDuringWriteback_C
   23   Queue of four, QUEUE_LEVEL, write-back    8.3       upd:burst4, engine:queue_full,            QueueFull_C, writeback_cg.entry
        in order                                            engine:four_writes
   24   Every doorbell error code and the check   8.4       upd:errors, engine:queue_full             command_cg.outcome, command_cg.opcode,
        order                                                                                         DoorbellError_C
   25   Access outcomes of Table 7                9.1       upd:regmap, upd:errors                    axi_write_cg.target, axi_read_cg.target,
                                                                                                      WriteSlverr_C, ReadSlverr_C
   26   AW and W in either order                  9.1       upd:errors                                AwBeforeW_C, WBeforeAw_C, AwWTogether_C
   27   Responses held by the master              9.1       upd:regmap, upd:errors                    BresponseHeld_C, RresponseHeld_C
   28   Register map, reset values, reserved      9.2       upd:regmap                                axi_read_cg.target
        bits
   29   Staging registers and checker selects     9.3       upd:readback_fields, top:frontdoor_v4     rule_cg.sport_x_dport
   30   Interrupt status, enable and irq_o        9.4       upd:irq                                   IrqRbDone_C, IrqCmdError_C, IrqQueueEmpty_C,
                                                                                                      IrqRaised_C
   31   Status set in the cycle of its W1C clear  9.4       upd:irq                                   StatusSetDuringClear_C
   32   Default action, and its change under      9.5       top:empty, upd:default_action             ResultMiss_C, DefaultActionUnderTraffic_C
        traffic
   33   Readback done, fields in the staging      10        upd:readback_fields, upd:read_twice       readback_cg.outcome, readback_cg.mode,
        layout                                                                                        ReleaseAfterDone_C
   34   Readback superseded                       10        upd:read_supersede, upd:read_mode_write   readback_cg.outcome, ReadThenSameRow_C,
                                                                                                      ReadThenSetMode_C
   35   Read rule refused while busy              8.4, 10   upd:read_twice, upd:errors                command_cg.outcome
   36   RELEASE ignored while BUSY                10        upd:read_twice                            ReleaseWhileBusy_C
   37   Probes sharing slots with write-back      10        upd:read_v6_write,                        ProbeBetweenLookups_C
                                                            engine_med:probe_share
   38   Doorbell and a staging write              11        upd:random_gaps, upd:commit_shadow,       DoorbellAfterStaging_C,
                                                            upd:staging_race                          StagingAfterDoorbell_C
   39   Shadow-bound write and Commit checkers    11        upd:commit_shadow,                        ShadowAfterCommit_C, CommitAfterShadow_C
                                                            upd:shadow_after_b, top:shadow_after_b
   40   Read rule and a later command on its      11        upd:read_supersede,                       ReadThenSameRow_C
        index                                               engine:read_supersede
   41   Two commands on one index                 11        upd:delete_action, engine:del_wa,         WriteAfterWrite_C, DeleteAfterWrite_C,
                                                            engine:wr_wa, engine:random               WriteAfterDelete_C, ActionAfterWrite_C,
                                                                                                      ActionAfterDelete_C, WriteAfterAction_C
   42   Set bank mode over queued commands of     11        upd:errors, upd:read_mode_write,          SetModeOverQueued_C, ReadThenSetMode_C
        its bank                                            upd:mode_queued
   43   One bank switched from IPv4 to IPv6       11        top:bank_switch, upd:bank_switch          bank_switch_cg.bank_x_direction,
        while the other keeps serving                                                                 FlushedBankSearched_C
   44   AXI read and write of one register in     11        upd:regmap                                ReadWriteSameRegister_C
        one cycle
   45   Doorbell while a command is written back  11        upd:burst4, upd:saturate                  DoorbellDuringWriteback_C
   46   Key and update slot                       11        upd:saturate, top:throughput              WriteBetweenLookups_C, ProbeBetweenLookups_C
   47   Reset in mid-traffic, key and AXI access  12        top:reset, upd:reset_mid,                 ResetMidTraffic_C, AxiFirstCycle_C,
        in the first cycle after it                         upd:reset_ready                           KeyFirstReadyCycle_C
   48   Reset in mid-update and mid-readback      12        upd:reset_mid, engine:reset_wb,           ResetMidUpdate_C, ResetMidReadback_C
                                                            engine:reset_rb, engine:random_reset
   49   AXI access before initialization ends     12        upd:reset_ready, top:reset                AxiFirstCycle_C
   50   Initialization of the valid bits,         12        upd:reset_ready, engine:init              KeyFirstReadyCycle_C
        INIT_DONE
   51   RAM wrappers with read during write,      13        common:ram1r1w, common:collide,           lines and branches only
        FIFO, delay line, reset synchronizer                common:ram1rw, common:fifo, common:misc,
                                                            common_flops:ram1r1w
   52   Top level on the macro models             13        top_macro:frontdoor_v4,                   as for the top bench
                                                            top_macro:prefix, top_macro:key_types
   53   ERROR_CODE kept over accepted doorbells,  8.4, 9.3  upd:error_code                            checked by the test
        ERROR writes and other SLVERR accesses,
        staging kept after every doorbell kind
   54   STATUS.BUSY, RB_STATE and the readback    9.2, 10   upd:readback_states                       checked by the test
        registers in IDLE, BUSY, DONE and
        SUPERSEDED, RELEASE in IDLE
   55   Reset with B, R and results waiting,      11, 12    upd:reset_regs                            checked by the test
        with AW or W alone, reset values
   56   Second write or read offered before the   9.1, 11   upd:axi_order                             checked by the test
        response of the first
   57   CTRL write on key_ready_o, IRQ_ENABLE     7.1,      upd:write_timing                          checked by the test
        and IRQ_STATUS writes on irq_o, reads     9.1, 9.4
        racing writes
   58   BAD_INDEX for an index of 4R or more      8.4       upd_small:index_range                     checked by the test
   59   key_ready_o equal to a free credit and    7.1, 7.2  top:credits, top:v6_full,                 checked by the tests
        INTAKE_EN in every cycle, res_valid_o               top:mixed_reverse, top:field_bits
        exactly when the oldest result is due
   60   key_ready_o independent of key_valid_i    7.1       top:credits, top:withdraw                 checked by the tests
        and res_ready_i within a cycle
   61   Latency 16 under short stalls, ready on   7.2       top:credits                               measured by the test
        alternate cycles and long stalls
   62   Forced bubble spacing checked in every    7.1       top:switch_back, top:override_mix,        checked by the tests
        cycle under updates and backpressure                top:withdraw, top:soak,
                                                            top:checker_edges
   63   A key withdrawn while key_ready_o is low  7.1       top:withdraw, top:soak                    checked by the tests
        gives no result
   64   Checkers at 0, 65,535, equal, empty and   6.3       top:checker_edges                         checked by the test
        byte bounds, both directions and modes
   65   Commit checkers under saturating keys,    6.3, 8.2  top:checker_edges, top:soak               checked by the tests
        both directions taken in one step
   66   Both banks full in IPv6 mode, IPv4 keys   6.2       top:v6_full, top:all_match_v6             checked by the tests
        miss
   67   Bank 0 in IPv6 mode ahead of bank 1 in    6.2       top:mixed_reverse                         checked by the test
        IPv4 mode, full tables
   68   Every rule matching in two IPv6 banks,    6.1, 6.2  top:all_match_v6                          checked by the test
        rows of bank 0 deleted under traffic
   69   A bank switched both ways while the       11        top:switch_back, top:switch_v6            checked by the tests
        other serves, in either mode
   70   Every key bit of every field, by value    5, 6.1    top:field_bits                            checked by the test
        and by wildcard, in both modes
   71   Unused key bits and upper IPv4 address    4         top:ignored_bits, top:field_bits          checked by the tests
        bits ignored, results compared in pairs
   72   Commands on module and bank edge indices  8.2, 8.3  top:override_mix, top:soak                checked by the tests
        racing lookups with a full queue          and 11
   73   State after reset: bounds 0 hit port 0,   6.3, 12   top:reset_state, top:credits              checked by the tests
        banks IPv4, 17 credits, outputs low two
        edges past release, reset at full credit
   74   15 keys in 16 cycles and latency 16       7.1, 10   top:readback_load                         measured by the test
        while readback probes take slots
   75   Commit checkers and a Write rule naming   6.3, 8.2  top:commit_then_write                     checked by the test
        a moved checker, doorbells back to back
   76   Every offset of the register space,       8.4, 9.1  upd:regsweep                              checked by the test
        reserved bits, DOORBELL reserved bits,    9.2
        an index of 4R or more
   77   Reads meeting writes of every writable    9.1, 11   upd:axi_pace                              checked by the test
        register, a second write offered while
        a response waits, long response stalls
   78   Reset with an AXI transfer half done      12        upd:reset_axi                             checked by the test
   79   Every command kind, open readbacks and    8.2, 9.5  upd:soak                                  checked by the test
        DEFAULT_ACTION writes at full key rate    10
        with paced AXI handshakes
   80   Readback through younger commands on      10        upd:read_other_row                        checked by the test
        other rows and on the other bank
   81   Set bank mode to the mode the bank has    8.1, 11   upd:mode_same                             checked by the test
   82   Doorbell meeting the release of the last  8.3, 11   upd:queue_edge                            checked by the test
        queue entry
   83   Write action on an index never written    8.1       upd:action_unwritten                      checked by the test
        or flushed by Set bank mode
   84   Read rule behind queued commands on its   10        upd:read_queued                           checked by the test
        bank and row
   85   RB_DONE set in the cycle of its W1C       9.4       upd:irq_rb_race                           checked by the test
        clear
   86   Keys accepted on edges w-2, w-1, w, b-1   8.2       upd:window_edges, upd:saturate,           KeyAtWMinus2_C, KeyAtWMinus1_C, KeyAtW_C,
        and b of a doorbell, BREADY held low                upd:random_gaps, upd:soak                 KeyAtBMinus1_C, KeyAtB_C
   87   Write-back time and QUEUE_FULL refusal    8.3       upd:queue_drain                           checked by the test against the bounds
        under saturating keys with a full queue
        and a readback sharing slots
   88   Forced bubble in the cycle in which the   7.1, 12   top:bubble_reset,                         checked by the test
        B response of the first doorbell after a            top_macro:bubble_reset
        reset is offered, the next 16 cycles
        later, bubbles before the reset ignored
   ===  ========================================  ========  ========================================  ============================================

The window cover properties KeyAtWMinus2_C, KeyAtWMinus1_C, KeyAtW_C,
KeyAtBMinus1_C and KeyAtB_C count a key accepted on that edge, where w and b
are the edges of the W and B handshakes of a DOORBELL write (interface
specification, Section 8.2). Apart from the reset they observe the key and
AXI ports only. A doorbell counts when it is answered OKAY and its opcode is
Write rule, Delete rule, Write action, Commit checkers or Set bank mode. A
Read rule or a refused doorbell changes nothing that a lookup sees, and a
DEFAULT_ACTION write has the window of Section 9.5, so neither counts.

Test upd:window_edges rings 64 such doorbells under a saturating key stream,
with keys aimed at the rule or checker being changed. In some of them BREADY
stays low for up to 39 cycles after the later of the AW and W handshakes,
and in some res_ready_i is low at random. The result of every
key accepted from edge w-4 to b+2 is compared with the model states before
and after the doorbell: the state before up to edge w-2, the state after from
edge b, either in between, and never the state before once an earlier key has
seen the state after. The test fails when fewer than 16 keys on any of the
five edges have an outcome that depends on the doorbell, and when the number
of results checked by the update scoreboard or the lookup scoreboard differs
from the number taken at the result port.

The cover properties ForcedBubble_C, CreditsExhausted_C, AwBeforeW_C,
WBeforeAw_C, AwWTogether_C and DoorbellError_C sit in the RTL of the front end
and the register block, and BothModulesHit_C and TapBitSet_C in the reduction.
They are counted with the others.

Two rules cannot be reached at ``macl_top`` in this design, as found by
reading the RTL, so no cover point is kept for them. A doorbell never
waits for initialization (Section 12), because initialization ends on the
same edge as the earliest doorbell that can execute after a reset
(DoorbellStall_C). A shadow-bound write never meets Commit checkers in one
cycle, because the register block takes no new write until the doorbell has
its B response (WriteWithCommit_C).

4 Formal proofs
===============

``make formal`` runs SymbiYosys on ``macl_top`` at the formal size
(RulesPerModule 2, V4Strides 3, V6Strides 6, BubbleSpacing 4, QueueDepth 4,
eight rules), read with ``read_slang`` so that every memory is the flip-flop
array of its wrapper. Each harness states its properties as immediate
assertions over auxiliary state. The order and progress harnesses share one
wrapper around ``macl_top`` (``macl_top_fv``). The same properties are
written as concurrent SVA in checker modules bound into every ``macl_top`` of
the top-level benches, so ``make test`` runs them in Verilator. The progress
bounds are declared once, in ``macl_fv_pkg``, for the proof and the bound
checker alike. A proof passes only when ``sby`` exits 0, so a failed,
undecided, crashed or timed-out proof fails the target. Table 4 lists the
proofs.

.. table:: Table 4. Proofs

   ===========================================  ==========================================  ==================  ============================
   Proof                                        Properties                                  Method              Bound checker
   ===========================================  ==========================================  ==================  ============================
   ``order.sby``                                Results in acceptance order with tag,       k-induction, k=18,  ``macl_order_sva``
                                                type and inner flag, buffer written         complete
                                                exactly 15 edges after acceptance, never
                                                while full, results offered at edge 16
   ``progress_intake.sby``                      Intake open whenever enabled, initialized   k-induction, k=18,  ``macl_order_sva``
                                                and a credit is free, except one forced     complete
                                                bubble in BubbleSpacing cycles
   ``progress_engine.sby``                      A Write rule at the queue head released     k-induction, k=18,  ``macl_order_sva``
                                                within 17 slots, other entries within 2,    complete
                                                readback probes within 64 and 16 slots,
                                                readback ends 6 cycles after its last
                                                probe
   ``atomicity/macl_atomicity_doorbell.sby``    A doorbell's command commits after its W    k-induction, k=6,   none
                                                and before its B handshake, with the        complete
                                                staged rule, OKAY exactly when accepted
   ``atomicity/macl_atomicity_state.sby``       The committed rule set against the queue,   k-induction, k=2,   ``macl_atomicity_state_sva``
                                                the stride and valid tables and the         complete            (queue invariants only)
                                                action memory
   ``atomicity/macl_atomicity_lookup.sby``      Every lookup returns the lowest committed   k-induction, k=15,  ``macl_atomicity_sva``
                                                rule matching its key at K2, with its       complete
                                                action
   ``atomicity/macl_atomicity.sby``             Update atomicity: every result equals the   Bounded, depth 26   ``macl_atomicity_sva``
                                                first match over the rule set before or
                                                after each racing command, against an
                                                abstract rule set kept from the ports
   ``atomicity/atomicity_slice_*.sby``          One rule at a time: its match bit and       k-induction,        ``macl_atomicity_slice_sva``
                                                action at K3 against a shadow kept at the   k=4 to 16,          (index 0)
                                                commit edge, carried unchanged to R2 and    complete
                                                A1, and the result the lowest carried
                                                match with its action
   ===========================================  ==========================================  ==================  ============================

The progress bounds give a readback at most 881 slots in IPv4 mode and 1,697
in IPv6 mode at the formal size. This sum is derived from the proved bounds
and is not itself proved. Each proof leaves some internal signals free (cut
points), so it holds for any behaviour of their drivers. The properties,
cut points, induction invariants and the faults planted to check each proof
are given in ``dv/formal/README.rst``.

Update atomicity is proved complete in three parts that meet at the edge on
which the engine takes a doorbell's command. The doorbell proof places that
edge after the W and before the B handshake of the doorbell, the state proof
ties the rule set committed on that edge to the queue, the tables and the
action memory, and the lookup proof shows that every lookup returns the
lowest committed rule matching its key at stage K2. The admissible window
of the interface specification (Section 8.2) follows from the three by a
short derivation that is written out but not checked by a tool. The proofs
take Read rule, DEFAULT_ACTION writes, AW and W apart, BREADY held low and
resets after the first. At three IPv4 strides the checker hits are outside
the key, so the atomic take-over of a bound set is checked in simulation
only. The bounded proof of the same window against the port-level model
(``macl_atomicity.sby``, depth 26) is kept as a direct check at the ports.
A second complete proof reaches the same property one rule at a time
(``atomicity_slice_*.sby``), with its own shadow of the watched rule kept at
the commit edge and checked against the ports. The harnesses, invariants,
runs and cover points of both are given in
``dv/formal/atomicity/README.rst``.

5 Results
=========

The figures of Table 5 come from the final ``.ci/run``, in which all 162
tests of the classifier on the CI test list passed at the shipped size. The
figures are after the five exclusions of ``dv/coverage/exclusions.txt``.

.. table:: Table 5. Line and branch coverage by unit

   ==========  ===========  ==========
   Unit        Lines        Branches
   ==========  ===========  ==========
   common      47 of 47     34 of 34
   csr         228 of 228   64 of 64
   frontend    95 of 95     26 of 26
   range       9 of 9       6 of 6
   reduce      84 of 84     14 of 14
   resolver    63 of 63     16 of 16
   table       40 of 40     18 of 18
   update      332 of 332   102 of 102
   Total       898 of 898   280 of 280
   ==========  ===========  ==========

All 160 cover bins were hit. In the same run all 14 proof files of the
classifier passed, and the 41 mutant rows ended with 36 killed, 3 proved
equivalent and 2 waived.

6 Requirements trace
====================

Table 6 traces each requirement of the block to the section that states it
and to the test, proof or target that checks it. Interface and Architecture
name the two specifications, Verification this plan, and Mutants the notes in
``dv/mutants``. Where a check is missing or short of its target, the row says
so. The outcome of each run is given in Section 5 and in the README.

.. table:: Table 6. Requirements trace

   ==================================  ====================  ======================================================
   Requirement                         Specification         Check
   ==================================  ====================  ======================================================
   4,096 IPv4, 2,048 IPv6 or 2,048     Interface 2, 6.2      top:random_full (4,096 IPv4), top:v6_full (2,048
   plus 1,024 mixed rules in two                             IPv6), top:mixed (2,048 plus 1,024)
   banks
   StrideBV with 4-bit strides,        Architecture 1, 3     reduce:random, reduce_full:random, top:random_full
   modules of 1,024 rules, degree-4
   encoders, parallel arrangement
   Key of 136 or 328 bits in 34 or 82  Interface 4, 5        top:selfcheck (stride compiler against the model),
   strides                                                   top:prefix, top:frontdoor_v6
   16 range checkers per port field,   Interface 6.1, 6.3    top:full_range, top:multi_checker, top:frontdoor_v4
   a port matched by value and mask
   or by one checker
   Double-buffered bounds taking       Interface 6.3, 8.2    upd:commit_shadow, upd:random_gaps against the prefix
   effect atomically                                         rule. Not in a proof, because the formal build
                                                             searches no checker hit.
   Lower index wins, 32-bit action,    Interface 6.2, 9.5    top:index_edges, reduce:prio_random, top:empty,
   default action on a miss                                  upd:default_action
   Bank mode set at run time, one      Interface 8.1, 11     top:bank_switch, upd:bank_switch, upd:mode_queued
   bank switched while the other
   serves
   Key stream with type, flag and      Interface 3, 7        Scoreboard of every top-level test, order.sby
   tag, results in order with the tag
   Intake only while the result        Interface 7.1, 7.2    top:stall, order.sby
   buffer has room, stalls never
   stretch latency
   Latency of exactly 16 cycles with   Interface 7.2         Every result taken with res_ready_i high since
   a full table and saturating                               acceptance, in every top-level test. top:latency,
   updates                                                   top:throughput and upd:saturate require it of every
                                                             key.
   At least 15 keys in 16 cycles       Interface 7.1         top:throughput, upd:saturate, upd:bubbles,
   under that update load                                    progress_intake.sby
   Rule commits within 300 cycles of   Interface 8.2, 8.3    upd:burst4. Every update-bench test also requires the
   its doorbell                                              B response within 8 cycles of W.
   A lookup racing an update sees the  Interface 8.2         Prefix check of the update bench in every test,
   whole old or the whole new rule                           upd:burst4, upd:override_race, upd:window_edges.
                                                             Complete proofs in atomicity/ by k-induction (whole
                                                             rule set and one rule at a time), bounded
                                                             macl_atomicity.sby at depth 26 at the ports
   Update engine: column writes,       Architecture 6        engine:random, engine:four_writes, upd:random_gaps,
   valid bit cleared first and set                           progress_engine.sby
   last, reserved and idle slots
   Registers, command queue and        Interface 8, 9, 10    upd:regmap, upd:errors, upd:burst4,
   readback of any rule over                                 upd:readback_fields, upd:read_supersede, upd:irq
   AXI4-Lite
   Outcome or freedom of order         Interface 11          The rows of Table 3 for Section 11, with upd:reset_axi
   wherever requests meet                                    and upd:reset_regs for a reset against an open AXI
                                                             handshake or a waiting result
   /0 and /128 prefixes                Interface 6.1         top:prefix
   Range of 0 to 65,535 against a      Interface 6.1, 6.3    top:full_range
   don't-care checker
   A key hitting several checkers      Interface 6.3         top:multi_checker
   Every rule matching                 Interface 6.1         top:all_match
   Reset alone, in mid-traffic, and    Interface 12          top:reset, upd:reset_mid, upd:reset_ready
   an access in the first cycle after
   it
   No port accepts a transfer in       Interface 12          Result monitor of every top-level test while rst_ni is
   reset                                                     low, upd:reset_mid for AXI until two edges after it
                                                             rises
   Proofs of ordering and atomicity    Verification 4        make formal. Order, progress and atomicity complete
   with two banks, three strides and                         by k-induction. The atomic take-over of a checker
   eight rules                                               bound set is checked in simulation only.
   Coverage of 90 % of lines and       Verification 2, 5     make coverage. It failed on two cover bins in the last
   branches, cover points of the test                        full run (Section 5).
   plan
   30 mutants, each killed,            Mutants 1             make mutants
   equivalent or waived
   Lint and elaboration of every       README                make lint, make elab
   shipped build
   533 MHz on ASAP7, synthesis and     Architecture 8, 9     make synth met setup at WC before placement. make pnr
   layout                                                    has not passed (known issues of the README).
   Netlist test and reset from X       Verification 1        make netlist on the synthesized netlist of the layout
                                                             build, not on a routed one
   Review of the plan with failing     Design review 2       Each finding names its test or run
   cases
   ==================================  ====================  ======================================================
