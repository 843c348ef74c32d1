=============================
Motala-ACL Design Review
=============================

1 Method
========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it (operations
meeting on the same state, full queues, errors and resets in mid-operation),
recomputed its budgets and reported only faults they could show with a
failing case. A second reading of the fixed plan added three cases on the
update override and readback. The plan was fixed for every finding, and the
architecture and interface specifications describe the fixed design.

2 Findings
==========

Table 1 lists every finding with its severity, its fix and the test or run
that covers it. Test names are bench:test as registered in the Makefile.

.. table:: Table 1. Review findings

   ==  ==================================================  ========  ==================================================  ==============================================
   No  Failing case                                        Severity  Fix                                                 Covered by
   ==  ==================================================  ========  ==================================================  ==============================================
   1   Four Write rule doorbells under saturating keys:    High      Every rule command commits at its doorbell through  upd:burst4, engine:four_writes
       one engine and one override in order, so rule 2               its own override entry (four entries); write-back
       completed about 457 and rule 4 about 850 cycles               follows in order.
       after the doorbell, past the 300-cycle target.
   2   Read rule at the head of the queue under            High      Probes request forced slots like writes; readback   upd:read_v6_write; make formal
       saturating keys got no slot, or held the queue for            is outside the commit path, one outstanding, and    (progress_engine.sby: probe and release
       about 21,000 cycles with forced probes.                       shares slots with write-back.                       bounds; progress_intake.sby: slot supply)
   3   IPv6 catch-all override at index 0 matched every    High      An override entry applies only where the key's      upd:mixed_catchall, upd:override_race;
       IPv4 key too, because the one-rule match ran on               type equals its bank's mode, both sampled with the  override type assertions
       any lookup.                                                   lookup; asserted in the engine.
   4   A bubble that entered before an override was        High      A bubble carries an entry's write only if it        upd:random_gaps with the bound atomicity
       engaged carried the action write to A1 ahead of an            passes the sampling stage after the entry was       checker (AtomicResult_A); engine atomicity
       older lookup, which got the old match with the new            engaged; release after the last such bubble.        check; make formal: complete atomicity proofs
       action.                                                                                                           (macl_atomicity_lookup.sby,
                                                                                                                         atomicity_slice_action.sby) with cover points
                                                                                                                         bubble_before_engage and early_bubble reached
   5   A 32-credit pool let a key accepted after a         Medium    Credits and result buffer depth equal the credit    top:stall; make formal (order.sby: credits,
       100-cycle result stall wait behind the backlog for            round trip (17).                                    buffer never written while full, results
       31 cycles.                                                                                                        offered at edge 16)
   6   A queued Commit checkers copied the shadow set as   Medium    Commit checkers copies the shadow set at its        upd:commit_shadow
       it stood when it ran, mixing in later shadow                  doorbell.
       writes.
   7   A second Read rule overwrote the readback           Medium    One readback outstanding; registers held until      upd:read_twice
       registers while software read the first.                      released; a Read rule before that is refused.
   8   The platform's macro Verilog has other ports than   Medium    The wrappers use the project's own models, written  common:ram1r1w, common:collide, the top_macro
       the Liberty view and ORs new data into old, so a              to the Liberty pin lists with overwrite and mask    bench; make netlist on the synthesized netlist
       netlist test would not elaborate or return wrong              behaviour.                                          of the layout build: the reset test from X and
       actions.                                                                                                          upd:netlist (a rule rewritten with a new
                                                                                                                         action, then deleted, and lookups of both key
                                                                                                                         types) passed. Not run on a routed netlist.
   9   The formal build needed a second front end and      Medium    Every unit takes the rule count, stride counts,     make elab and make formal, both at the formal
       engine, and a write spanning 16 forced bubbles                bubble spacing and queue depth as parameters.       size (order.sby, progress_intake.sby,
       needed a proof depth near 255.                                                                                    progress_engine.sby and the atomicity proofs
                                                                                                                         complete by induction; the bounded
                                                                                                                         macl_atomicity.sby at depth 26)
   10  Delete rule 5 then Write action 5: the youngest     High      Matching is decided by the youngest Write rule or   upd:delete_action with AtomicResult_A,
       entry, a Write action, decided and masked nothing,            Delete rule entry of an index, the action by the    engine:del_wa, engine:wr_wa; make formal:
       so the deleted rule matched again until the delete            youngest Write rule or Write action entry.          complete atomicity proofs with cover points
       was written back. Write rule 5 then Write action 5                                                                delete_then_action_result and
       lost the new rule while its columns were written.                                                                 delete_then_action_racing reached
   11  Read rule 5 then Write rule 5 and three more under  High      A younger entry for the same bank and row reaching  upd:read_supersede, engine:read_supersede,
       saturating IPv6 keys: write-back held for 21,000              the head of the queue ends the readback as          engine_med:probe_share; make formal
       cycles behind the probes and every doorbell was               superseded. While write-back waits, probes get one  (progress_engine.sby: release and probe
       refused meanwhile.                                            slot per entry written back.                        bounds)
   12  Read rule {0,1,5}, Set bank mode to IPv6, Write     High      A Set bank mode counts as an entry for every index  upd:read_mode_write, engine:read_mode_write.
       rule {0,0,5}: neither later command names the                 of its bank in both readback ordering rules, and    No proof: the atomicity proof issues no Read
       index read, so the new rule overwrote columns                 probes use the bank mode of the Read doorbell.      rule.
       still being probed and the readback mixed two
       rules.
   ==  ==================================================  ========  ==================================================  ==============================================

3 Checked and found to hold
===========================

The budget review recomputed the 16-cycle latency (buffer write at edge 15,
handshake at edge 16), 15 keys in 16 cycles with one forced bubble in 16
cycles, about 260 to 270 cycles to write back one rule under saturating keys
(the interface specification now states the worst-case bound, Section 8.3),
the macro counts (2,688 register files and 2 action memories), the probe
counts (545 and 1,313) and the stage delays against 1.876 ns, and found them
to hold.

4 Layout constraints
====================

The move to a layout of each unit alone, with one set of port budgets for
every unit (architecture specification, Section 9), was reviewed in the same
way by a reviewer who had no part in it. The reviewer synthesized every unit
in Yosys, traced the combinational paths between ports, and ran OpenSTA with
the constraints on the unit netlists and on small two-corner designs. Table 2
lists the findings.

.. table:: Table 2. Layout constraint findings

   ==  ==================================================  ========  ==================================================  ==============================================
   No  Failing case                                        Severity  Fix                                                 Covered by
   ==  ==================================================  ========  ==================================================  ==============================================
   13  Bus ports such as sport_i[9] and src_hit_o[14]      High      Ports match the budget table by the name without    make pnr (every unit's sign-off report lists
       fell through to the default budget, so the range              the bit index.                                      the delays of every port)
       bank's through path had -384.9 ps of slack.
   14  The virtual clock latency took -min as the hold     High      Port delays move onto the core clock at a register  make pnr (check_pnr.py fails a port whose
       value, but OpenSTA reads -min and -max as early               near the latency midpoint (-reference_pin), so      delays were not moved onto the built clock)
       and late, so setup at WC used the BC latency:                 each corner uses its own latency.
       -91.25 ps at the stride bank's read data.
   15  Macro read data were budgeted as register outputs,  Medium    tbl_rdata_t1 gets 0.35 of the period.               make pnr (macl_stride_bank, macl_match_reduce)
       leaving 9.8 ps after the macro clock-to-output.
   16  res_valid_o kept the block output minimum delay     Medium    res_valid keeps the inter-unit minimum delays.      make pnr (macl_resolver, macl_key_frontend)
       (+94 ps) while the front end assumed 20 ps.
   17  At three IPv4 strides the front end's checker hit   Medium    The front end is laid out at the shipped stride     make pnr (macl_key_frontend)
       inputs have no load, so their capture is untimed.             counts.
   18  Budgets of each inter-unit net summed to exactly    Medium    The receiver assumes 50 ps more than the driver's   make pnr
       one period, with nothing left for top-level wires             budget. The reset net is left to the integrating
       and clock skew.                                               design, as stated.
   19  make netlist still named the routed netlist of the  Medium    The netlist tests take the synthesized top          make netlist
       whole block, which no longer exists.                          netlist of the layout size.
   20  The latency step could be skipped without notice    Low       The sign-off report counts ports whose delays were  make pnr (check_pnr.py)
       (SKIP_CTS_REPAIR_TIMING).                                     not moved onto the built clock.
   21  Through budgets of intake_en_i and init_done_i to   Low       Listed in Table 8 of the architecture               Architecture specification, Section 9.2
       key_ready_o and of bounds_shadow_i were not                   specification.
       stated.
   ==  ==================================================  ========  ==================================================  ==============================================
