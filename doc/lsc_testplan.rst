================================================
ubiety-spectra: lockstep comparator test plan
================================================

:Scope: ``lsc_top`` and its units, ``lsc_usp_pair``; written from the lockstep comparator
        specification, never from the RTL
:Run: ``make lsc-tests`` (part of ``make test``; rules in ``tb/lsc/lsc.mk`` and
      ``tb/lsc/pair/pair.mk``), ``make coverage-lsc`` (part of ``make coverage``),
      ``make formal-lsc`` (part of ``make formal``), the ``LC`` and ``LD`` rows of
      ``make mutants``

.. contents::
   :depth: 2

1. Environment
==============

Every bench is SystemVerilog for Verilator 5.052, built with the Makefile's test flags
(assertions on, ``--x-assign unique --x-initial unique``, ``+verilator+rand+reset+2``), has a
cycle watchdog (``+max_cycles``) and prints ``TEST PASSED`` only after its own checks.

========================  ===================================================================
component                 role
========================  ===================================================================
reference model           ``tb/lsc/common/lsc_ref_units.sv``: one behavioural model per unit
                          with the interfaces of the specification, section 9 (synchronizer,
                          delay line, both trees and the cross-check, error rails and fault
                          checks, self-test, register bank); ``lsc_ref_top.sv`` wires them
                          as section 2 does. Written from sections 5 to 9 only.
APB4 master               ``tb/lsc/common/lsc_tb_apb.sv``: random idle cycles or back-to-back
                          transfers, random PPROT, a PREADY time-out.
vector source             in ``tb_lsc_top``: a random main vector per sample (hold or new), the
                          shadow the same vector ``DELAY`` samples later, and masks XORed into
                          one sample of either side for injected mismatches.
model comparison          ``tb_lsc_top`` compares every pin (PRDATA, PREADY, PSLVERR, the pair,
                          fatal, irq) with the model in every cycle. CYCLE reads are checked to
                          within one sample (section 11).
bound checkers            ``tb/checkers/lsc_apb_chk.sv`` (PREADY 1, PRDATA and PSLVERR 0
                          outside the access phase and in reset, PRDATA 0 on writes, the
                          master's handshake) and ``tb/checkers/lsc_err_chk.sv`` (pair a code
                          word on a fault-free comparator, reset values, fatal holds, fatal
                          rises only with a mismatch or a fault pulse, every error shows with
                          fatal), bound into ``lsc_top`` by ``tb/lsc/top/tb_lsc_top_sva.sv``.
cover points              ``tb/lsc/top/tb_lsc_top_cover.sv`` (module ``lsc_top_cover``), section 8.
engine environment        the engine's own top-level bench (``tb/top/``): its AXI memory,
                          sensor, tick generator, scoreboard and interval monitor, and the
                          reference model's case files (``model/usp_cases.py``).
========================  ===================================================================

2. Unit tests
=============

``make unit-lsc_<unit>`` (``tb/lsc/unit/<unit>/``, the Makefile's unit-test recipe, seeds 1
and 2). Each compares every output of the unit with its model in every cycle, across resets.

=================  ===========================================================================
unit               stimulus
=================  ===========================================================================
``lsc_rst_sync``   reset pulses of random length and phase; assert at once, release at the
                   second edge, counted by the bench as well
``lsc_delay``      instances of DELAY 0 to 4 on one random vector; each output also against
                   the bench's own history; 0 after reset
``lsc_tree_xor``   random operands with sparse differences and flips; the pair's configuration
                   and a 32-group one (a 256-bit group, 1- and 2-bit groups); reset value 0
``lsc_tree_eq``    the same for tree B; reset value 1
``lsc_cmp``        both trees, independent flips, the cross-check
``lsc_err``        tree results mostly a valid code, sometimes disagreeing; enable and mask
                   copies mostly complementary, sometimes not; compare enable and evaluation
                   flags; the register bank's W1C pulses; the internal mismatch pulse with its
                   groups and count, the sticky mismatch, GSTICKY and the first mismatch
                   exactly, the counter to within one sample and its saturation from a
                   deposited value near 2^32 - 1
``lsc_selftest``   start pulses never while busy (the bank's guarantee), in-range offsets,
                   random tree results and ``err_dis_any`` disagreeing now and then, two
                   configurations
``lsc_regs``       6,000 random legal and illegal transfers (any address, misaligned,
                   read-only, busy and out-of-range ST_BIT writes, random strobes, W1C, back
                   to back, PENABLE and the other signals moving while PSEL is low) against
                   the sticky state of ``lsc_err`` (emulated from random mismatch pulses and
                   the bank's own W1C pulses), fault pulses, and a self-test side that follows
                   the start pulse as ``lsc_selftest`` does; the W1C pulses compared too
=================  ===========================================================================

3. Top-level tests of ``lsc_top``
=================================

``make lsc-top-tests``; list ``tb/lsc/top/tests.txt``; configurations d0 to d4 (W 181, G 7,
DELAY 0 to 4, the pair's group map), f2 (d2 with the fault injection) and wide (W 302, G 32 with a 256-bit group, DELAY 1). All
of them with the model comparison and the bound checkers.

===============  ==============================================================================
scenario         what it shows
===============  ==============================================================================
random           ID and PARAM, every register read, random vectors with comparison on, off
                 and restarted (``lsc_cmp_en``): no error, STATUS 0, CYCLE counting
single           one isolated mismatch per group, then 60 in random groups, on the main and
                 on the shadow side, each with its measured detection edge (section 4);
                 GSTICKY and FIRST_GRP; none shows with CTRL.EN 0, with ``lsc_cmp_en`` 0 or
                 in a masked group; after a reset fatal is clear and set again
multi            40 isolated multi-group mismatches with their edges; bursts of mismatching
                 samples; FIRST_GRP and FIRST_CYC across W1C clears; a mismatch arriving with
                 the write that clears MISMATCH
selftest         30 self-tests with random ST_BIT values (all eight ST_BIT registers, fields
                 beyond G): every group passes, ST_DONE, no error, lsc_irq; back to back: an
                 ST_BIT write refused while busy, a second START ignored; out-of-range fields
                 refused
selftest_mis     the same with a real mismatch in a random group somewhere in the sequence's
                 samples: reported (STATUS.MISMATCH, fatal), never as FAULT
reset            resets in the middle of a self-test, of a transfer, after fatal; outputs at
                 their reset values in every reset cycle
apb              1,500 random transfers, legal and illegal, with rare mismatches and compare
                 enable changes
st_busy_edge     ST_BIT writes 0 to 6 cycles after a START: refused (PSLVERR) with no state
                 change when ST_CTRL.BUSY is 1 in the setup cycle, also when the self-test
                 ends before the access cycle; written otherwise
faults           the comparator-internal fault injection of section 5
===============  ==============================================================================

4. Detection latency
====================

``inject_and_measure`` in ``tb_lsc_top``: the configuration is stable, the pair shows (0, 1)
for ``DELAY`` + 4 samples before; a mask on one sample of one side; the bench waits for the pair
(1, 0) and checks the edge: shadow sample edge *s* + ``LSC_DET_LAT`` (= *s* + 1), i.e. 1 edge
after a shadow-side sample and ``DELAY`` + 1 after a main-side one; fatal rises at the same
edge when it was low; the pair is (0, 1) again at the next edge. Counted as "latency
measurements" in each run's pass line. In the pair's campaign (section 7) the same edge is
checked for every detected flip from the engines' outputs: 2 edges after the shadow's first
differing output, ``DELAY`` + 2 after the main's.

5. Comparator-internal faults
=============================

``lsc-top-run/faults_f2`` (the d2 configuration in a build of its own): the lines of the fault table of the specification,
section 6, injected from the bench (force and release on nets, a deposit on flops;
``tb/lsc/top/tb_lsc_faults.svh``), one fault per run from reset, every bit or group of every
line. Evidence of a fault: the pair not a code word, a mismatch while the bench injects none,
STATUS.FAULT, an unexpected STATUS bit, self-test FAIL or no ST_DONE. Procedures:

* stuck at 0 and at 1: 24 quiet samples; a real mismatch on the line's bit with its group
  masked, then with CTRL.EN 0 (neither may show); STATUS read; a real mismatch on the bit; a
  self-test with ST_BIT on the bit;
* one-cycle flip in a quiet sample, where the line carries the "no error" value;
* one-cycle flip in the cycle in which the line carries a real mismatch of its bit (stage:
  tree inputs in the cycle ending at the sample edge *s*, group flops, enables and rails in the
  cycle after *s*, the output flops and the mismatch pulse one cycle later).

=========================================  =====  ==========================================
line (path below ``lsc_top``)              width  injections that must show
=========================================  =====  ==========================================
``lsc_main``, ``lsc_shadow`` (pins)        W      stuck 0/1, quiet flip (as a mismatch)
``dly_main`` (delay flop outputs)          W      stuck 0/1, quiet flip (as a mismatch)
``st_flip_a``, ``st_flip_b``               W      stuck 0/1, both flips
``u_cmp.u_tree_xor.txor_diff``             W      stuck 0/1, both flips
``u_cmp.u_tree_eq.teq_same``               W      stuck 0/1, both flips
``txor_mis``, ``teq_eq`` (tree roots)      G      stuck 0/1, both flips
``txor_mis_q``, ``teq_eq_q`` (flops)       G      stuck 0/1, both flips
``cmp_dis``                                G      stuck 0/1, both flips
``u_err.err_en_a``, ``err_en_b``           G      stuck 0/1, flip with a mismatch
``u_err.err_hit_a``, ``err_ok_b``          G      stuck 0/1, both flips
``u_regs.regs_gmask``, ``regs_gmask_n``    G      stuck 0/1, both flips
``err_any_a``, ``err_all_ok_b``            1      stuck 0/1, both flips
``err_act_q``, ``err_act_b_q``             1      stuck 0/1, flip with a mismatch
``err_p_q``, ``err_n_q``                   1      stuck 0/1, both flips
``regs_en``, ``regs_en_n``                 1      stuck 0/1, both flips
``err_dis_any``                            1      stuck 0/1, both flips
``err_mis_q`` (mismatch pulse)             1      stuck 0/1, both flips
``u_selftest.st_seq_q``                    4      stuck 0/1, quiet flip
``u_selftest.st_sel`` (chosen bits)        W      stuck 0 (stuck 1 flips a second bit of the
                                                  group: harmless, not detected, section 6)
=========================================  =====  ==========================================

A flip of an enable or active flag in a quiet sample changes no result and is not required to
show; a flip of an operand line together with a real difference on the same bit cancels it and
is indistinguishable from a fault-free sample. Not injected (not self-checked by the design,
section 6): ``lsc_fatal``'s flop, the diagnostic registers, the fault-check gates after
``err_dis_any`` stuck at "no fault".

6. ``lsc_usp_pair``
===================

``make lsc-pair-tests``: every test of the engine's ``tb/top/tests.txt`` (DCT and FIR, bus
errors, early and missing ticks, reset in operation, enable changes, bad images, stray beats,
late drains) through the pair: ``tb/top/tb_top.sv`` with its DUT instance swapped for
``lsc_tb_pair_dut`` (``tb/lsc/pair/``), which has usp_top's pins, instantiates the pair, enables
comparison over APB after every reset and polls STATUS (must be 0) and CYCLE (must grow). A run
passes with the engine test's own ``TEST PASSED``, no error output of the comparator at any
time, and the wrapper's own full-width comparison of the two engines (main delayed by DELAY
against shadow, every cycle once in step) without a difference over a nonzero number of samples.
The engine's own bound checkers are not compiled here (their hierarchical settings address the
engine as the bench's DUT).

7. Fault campaign
=================

``make lsc-campaign``: ``tb/lsc/pair/tb_lsc_campaign.sv`` on ``lsc_usp_pair`` (DELAY 2), one
Verilator build, the batches of ``tb/lsc/pair/campaign.txt`` (four processes, 560 flips, half DCT,
half FIR). Each flip runs from reset: comparison on, enable, load, four frames, stop; the flip is
a deposit of one inverted bit into a state register of the main or the shadow engine at a cycle
drawn from a fixed seed, half in the load and half in the frames before the last one. Targets
(``tb/lsc/pair/lsc_flip_targets.svh``), drawn by class first: register file; accumulators,
products, MAC control and pointers; sequencer PCs, instruction register and loop state;
controller state, bases, counters and status flags; bus masters (read and write channels, their
queues, the loader). The bus is ``lsc_tb_mem``, a memory slave that answers any burst, so that a
corrupted main engine cannot stop the run. The bench compares every output of the two engines at
full width itself and classifies:

* detected: the comparator's fatal or error pair reacts, and exactly at the specification's edge
  after the first differing sample (else LATE, a failure);
* masked: no output of the two engines ever differed during the run (those that leave a reset
  register different at the end are counted apart as latent);
* undetected (a failure): an output differed and the comparator stayed quiet; spurious (a
  failure): the comparator reacted without any difference.

A golden run (no flip) first must show no difference and no error. The target passes with no
undetected, spurious or late flip, at least 500 flips, and prints the counts per class and side
and the latency distribution.

8. Cover points
===============

``make coverage-lsc`` checks each of these in the merged coverage data (module
``lsc_top_cover``), besides 90 % of the lines and branches of ``rtl/lsc/*.v``.

==============================  ===============================================================
cover point                     what
==============================  ===============================================================
``c_mismatch``                  a mismatch pulse
``c_mismatch_multi_group``      a mismatch in more than one group at once
``c_mismatch_back_to_back``     mismatching samples in successive cycles
``c_mismatch_in_eval``          a mismatch right after a self-test evaluation cycle
``c_fault``                     a comparator fault pulse (injected faults)
``c_code_violation``            the pair not a code word (injected faults)
``c_fatal``                     fatal rising
``c_irq``                       lsc_irq rising
``c_selftest_pass``             a self-test with every group passing
``c_selftest_fail``             a self-test with a failing group
``c_start_while_busy``          an APB access phase while the self-test runs
``c_compare_restart``           comparison becoming active again
``c_counter_saturated``         the counter at 2^32 - 1 (deposited in the unit test only: not
                                reached at the top level)
``c_slverr``                    a refused transfer
==============================  ===============================================================

9. Formal
=========

``make formal-lsc`` (part of ``make formal``). SymbiYosys proofs by k-induction over the
comparator's units below the register bank, wired as the specification's section 2 (W 6, G 3,
DELAY 2, ``formal/lsc_core.svh``), with the register bank's outputs free under its guarantees
(complement copies, one-cycle start pulses never while busy, offsets inside their groups):

=====================  ======================================================================
proof                  property
=====================  ======================================================================
``lsc_latency``        an active sample differing from the delayed main one in a group enabled
                       in the cycle after it sets fatal and the pair (1, 0) at *s* + 1, whatever
                       the self-test does; fatal holds; lemma: the delay line is the bench's
``lsc_tworail``        the pair is always a code word, no comparator fault is ever reported, a
                       pair showing a mismatch comes with fatal, the mismatch pulse equals the
                       pair's true rail (fault-free comparator, any inputs)
``lsc_selftest``       with the shadow equal to the delayed main, self-tests at any time never
                       raise fatal or move the pair off (0, 1), and every group passes
``lsc_top``            the three above on ``lsc_top`` itself, register bank included, with a
                       free APB4 master (any legal transfer: settings, masks, offsets, starts,
                       W1C) instead of the assumed bank outputs; lemmas: the delay lines agree,
                       the complement copies, the accepted offsets, the one-hot self-test step
=====================  ======================================================================

Each has a concurrent-SVA twin (``tb/checkers/lsc_formal_sva.sv``) run in Verilator on the same
wiring with random stimulus inside the assumptions (``make unit-lsc_formal_sva_<proof>``; for
``lsc_top``, random legal APB traffic and every third reset period without real mismatches). A
planted fault in a scratch copy (the pair's true rail cleared while active; the tree-B
evaluation flag held at 0; CTRL.EN's complement copy written uncomplemented) fails the proofs.

10. Mutants
===========

Rows ``LC01`` .. ``LC05`` and ``LD01`` .. ``LD05`` of ``tests/mutants/mutants.tsv``, drawn from
``tests/mutants/candidates_lsc.txt`` (``list_candidates.py --block lsc``) with
``shuf -n 5 --random-source=<(yes 1)`` per class, each killed by the named target.

11. Not covered, open points
============================

* The live counter is compared with the model only to within one sample (``err_cnt_q`` in the
  ``lsc_err`` bench, CYCLE reads at the top). Its update edge (specification, section 5) is
  checked through the count it gives a mismatch: ``err_cyc_q`` and FIRST_CYC are compared
  exactly. The ``lsc_regs`` bench checks exactly that a CYCLE read returns the counter of its
  setup cycle.
* The engine's own bound checkers are not run through the pair (section 6).

12. Figures of this revision
============================

As run on this revision of the RTL (Verilator 5.052, SymbiYosys with yices).

=================================  ============================================================
target                             result
=================================  ============================================================
``make lsc-unit-tests``            8 units, seeds 1 and 2; ``unit-lsc_regs`` fails (known
                                   failure: an ST_BIT write refused with PSLVERR still written)
``make lsc-top-tests``             29 tests on seven builds; ``st_busy_edge_d2`` fails (the same
                                   defect); the others pass; 665 isolated mismatches measured,
                                   every one at the specification's edge
``lsc-top-run/faults_f2``          5,050 comparator-internal faults injected, 5,050 detected,
                                   none silent (the same on DELAY 0 before the fault injection
                                   got a build of its own)
``make lsc-pair-tests``            the 25 tests of ``tb/top/tests.txt`` through the pair, each
                                   passing its own checks with no mismatch (351,106
                                   samples compared by the bench in all)
``make lsc-campaign``              560 flips (280 DCT, 280 FIR; 272 main, 288 shadow): 190
                                   detected, 370 masked (49 of them leave a reset register
                                   different at the end of the run, all outputs equal), 0
                                   undetected, 0 spurious; detected 190 of 190 non-masked
                                   flips; latency from the flipped engine's first differing
                                   output: 2 edges for all 105 shadow flips, 4 (DELAY + 2) for
                                   all 85 main flips; by class (flips / detected): register
                                   file 105 / 29, accumulators 129 / 25, sequencer 119 / 7,
                                   controller 99 / 70, bus masters 108 / 59
``make coverage-lsc``              100 % of the line points (17) and branch points (52) of
                                   ``rtl/lsc/*.v``, no exclusion; ``lsc_cmp.v`` and
                                   ``lsc_top.v`` hold continuous assignments only, which
                                   Verilator's line coverage does not count (as most of the
                                   trees and rails); the 14 cover points hit
``make formal-lsc``                ``lsc_latency``, ``lsc_tworail``, ``lsc_selftest``,
                                   ``lsc_top``: PASS by k-induction (depth 8 to 14, a few
                                   seconds each); the four twins pass, seeds 1 and 2
``run_mutants.sh LC01 .. LD05``    10 of 10 killed by their named targets (the benches' own
                                   checks: model comparison, unit checks, the pair wrapper's
                                   error stop)
=================================  ============================================================

