=================================================
ubiety-spectra: lockstep comparator specification
=================================================

:Block: ``lsc_top``, generic lockstep comparator: delay line, two cross-checked comparison
        trees per group, two-rail error pair, fatal latch, self-test, APB4 register bank;
        ``lsc_usp_pair``, two engines in lockstep with ``lsc_top`` comparing their outputs
:Clock: one clock ``clk``, 80 MHz (12.5 ns), IHP SG13G2, slow corner 1.08 V / 125 C
:Language: Verilog-2005 RTL; SystemVerilog testbenches and bound checkers

.. contents::
   :depth: 2

1. Overview
===========

Two copies of a block run the same work; the *shadow* copy runs ``DELAY`` cycles (0..4) behind
the *main* one (temporal diversity against common-cause faults such as a supply glitch that hits
both at once). ``lsc_top`` delays the main side's output vector by ``DELAY`` cycles and compares
it with the shadow side's vector every cycle while comparison is active. The vector is cut into
``G`` groups (at most 32); each group has its own result, so the first mismatch names the
interface that diverged.

Each group is compared twice, by two trees of different structure in separate hierarchy: tree A
ORs the bitwise XOR of the operands (result: *mismatch*), tree B ANDs the bitwise equality of
the complemented operands (result: *equal*). The pair (mismatch_A, equal_B) is itself a two-rail
code: (1,0) mismatch, (0,1) match, (0,0) and (1,1) a *comparator fault*. The two rails are kept
apart up to the error output pair ``lsc_err_p`` / ``lsc_err_n``, so a single fault in the
comparator shows as a code violation there, and an internal checker turns every disagreement
into the sticky FAULT status and ``lsc_fatal``. A register-started self-test flips one chosen
bit per group, first in tree A's operand only, then in tree B's, and checks that each tree and
the disagreement checker see it; the error rails meanwhile take the result of the tree not
under test, so real mismatches are still reported and the injections raise no error.

::

   lsc_main[W-1:0] --> lsc_delay (DELAY flops) --dly_main--+
                                                            |     st_flip_a  st_flip_b
   lsc_shadow[W-1:0] ---------------------------------------+        |          |
                                                            v        v          v
                          +------------------------------------------------------------+
                          | lsc_cmp  (per group g)                                     |
                          |   lsc_tree_xor: OR(main ^ shadow ^ flip_a)  -> mis_a_q[g]  |
                          |   lsc_tree_eq : AND(~main == ~(shadow^flip_b)) -> eq_b_q[g]|
                          |   cross-check : dis[g] = (mis_a_q[g] == eq_b_q[g])         |
                          +------------------------------------------------------------+
                               | mis_a_q, eq_b_q, dis          ^ flips, eval flags
                               v                               |
   lsc_cmp_en --> +----------------------------+   +-----------------------+
                  | lsc_err                    |<--| lsc_selftest          |
                  |  rail A: OR(en & mis_a)    |   |  START -> inject A,   |
                  |  rail B: AND(~en | eq_b)   |   |  inject B, evaluate,  |
                  |  fault checks, fatal latch |-->|  pass / FAIL[g]       |
                  |  cycle counter, hit groups |   +-----------------------+
                  +----------------------------+         ^ ST_BIT, START
                     |  |  |          | pulses, groups, count
                     |  |  |          v
      lsc_err_p <----+  |  |   +---------------------------------------+
      lsc_err_n <-------+  |   | lsc_regs: APB4 slave, CTRL, GMASK,    |
      lsc_fatal <----------+   | self-test, STATUS (W1C), GSTICKY,     |<--> PSEL .. PSLVERR
                               | FIRST_GRP, FIRST_CYC, IRQ_EN          |---> lsc_irq
                               +---------------------------------------+

2. Units
========

====================  ========  ================================================================
unit                  prefix    role
====================  ========  ================================================================
``lsc_top``           top\_     pins, unit wiring, parameters ``W``, ``G``, ``DELAY``,
                                ``GROUP_END``
``lsc_rst_sync``      rsync\_   active-low reset: asynchronous assert, two-flop synchronous release
``lsc_delay``         dly\_     ``DELAY``-deep pipeline of a ``W``-bit vector, reset to 0
``lsc_cmp``           cmp\_     the two trees of every group and their cross-check
``lsc_tree_xor``      txor\_    tree A: XOR per bit, OR per group, group flops (kept hierarchy)
``lsc_tree_eq``       teq\_     tree B: equality of complemented bits, AND per group, group flops
                                (kept hierarchy)
``lsc_err``           err\_     two error rails, fault checks, error pair, fatal latch, compared-
                                cycle counter, sticky mismatch and group mask, first mismatch
                                (its groups and count)
``lsc_selftest``      st\_      self-test sequence, flip vectors, pass / fail per group
``lsc_regs``          regs\_    APB4 slave, register map, duplicated enable and mask, sticky
                                status, write-one-to-clear pulses, interrupt
``lsc_usp_pair``      pair\_    integration top: two ``usp_top`` (trimmed build), input and reset
                                delay for the shadow, the output vectors, ``lsc_top``
====================  ========  ================================================================

Naming follows the sigma-delta front end: a wire is named after the unit that drives it, flop
outputs end in ``_q``, except the register bank's setting outputs, which carry their field names.
Per-group wires are packed buses with group *g* at bit *g*. Shared definitions are in
``rtl/lsc/include/lsc_defs.vh`` (localparams, included inside each module body). File lists:
``rtl/lsc/lsc.f`` (``lsc_top`` alone) and ``rtl/lsc/lsc_usp_pair.f`` (the engine's trimmed file
list, then the comparator's files, then ``lsc_usp_pair.v``).

3. Parameters and group map
===========================

==============  ==============  ===============================================================
parameter       range           meaning
==============  ==============  ===============================================================
``W``           2 .. 65,535     compared width
``G``           1 .. 32         number of groups
``DELAY``       0 .. 4          cycles the main vector is delayed before the compare
``GROUP_END``   G x 16 bits     flat: field *g* (bits ``16g +: 16``) is the index of the last
                                bit of group *g*
==============  ==============  ===============================================================

Groups are contiguous and in order: group 0 is bits ``0 .. GROUP_END[0]``, group *g* > 0 is bits
``GROUP_END[g-1] + 1 .. GROUP_END[g]``. The fields must rise strictly, the last must be
``W - 1``, and no group may hold more than 256 bits (``LSC_GRP_MAX``, the self-test bit offset is
8 bits). The RTL does not check the parameters. The defaults of
``lsc_top`` are the pair's configuration (section 10): ``W = 181``, ``G = 7``, ``DELAY = 2``,
``GROUP_END`` = ``LSC_PAIR_GROUP_END``.

4. Pins of ``lsc_top``
======================

All inputs are synchronous to ``clk`` except ``rst_n``. Every output is a flop output or a
constant; no input reaches an output combinationally. In reset all outputs are 0 except
``PREADY`` and ``lsc_err_n`` (1: the pair reads "no error").

==================  ===  =====  ==============================================================
pin                 dir  width  meaning
==================  ===  =====  ==============================================================
clk                 in   1      80 MHz clock
rst_n               in   1      asynchronous assert, released through ``lsc_rst_sync``
lsc_main            in   W      main side's vector, delayed by ``DELAY`` before the compare
lsc_shadow          in   W      shadow side's vector, compared as sampled
lsc_cmp_en          in   1      compare enable from the integration, qualifies the shadow
                                vector of the same edge (ANDed with CTRL.EN)
PSEL                in   1      APB4 slave, 12-bit byte address, 32-bit data
PENABLE             in   1
PWRITE              in   1
PADDR               in   12
PWDATA              in   32
PSTRB               in   4      byte strobes, honoured on writes
PPROT               in   3      ignored: no protected registers
PRDATA              out  32     flop; zero outside the access phase
PREADY              out  1      constant 1: every transfer completes without wait states
PSLVERR             out  1      flop; zero outside the access phase
lsc_err_p           out  1      error pair, true rail (section 6)
lsc_err_n           out  1      error pair, complement rail
lsc_fatal           out  1      latched: a mismatch or a comparator fault since reset
lsc_irq             out  1      level interrupt, high while an enabled STATUS bit is set
==================  ===  =====  ==============================================================

5. Timeline and detection latency
=================================

Edge numbers count rising edges of ``clk``; "at edge *x*" means a flop takes its new value at
*x*. The shadow vector *sampled at edge s* is the value on ``lsc_shadow`` in the cycle that ends
at *s*. It is compared with the main vector sampled at edge ``m = s - DELAY``, which
``lsc_delay`` presents in the same cycle. The sample is *active* if ``lsc_cmp_en`` and CTRL.EN
(both copies, 8.3) are 1 in that cycle.

====================  =========================================================================
edge                  event for the shadow sample of edge *s*
====================  =========================================================================
s                     tree flops ``txor_mis_q[g]``, ``teq_eq_q[g]`` of every group; the
                      active flags of both rails (``err_act_q``, ``err_act_b_q``)
s + 1                 ``lsc_err_p`` / ``lsc_err_n`` (section 6), ``lsc_fatal``;
                      internal mismatch pulse ``err_mis_q`` with its groups and count; fault
                      pulse ``err_fault_q``
s + 2                 STATUS.MISMATCH / FAULT, GSTICKY, FIRST_GRP, FIRST_CYC;
                      an output pair disagreement found at s + 1 reaches the fault pulse
s + 3                 ``lsc_irq`` (status enabled, none set before)
====================  =========================================================================

**Detection latency.** The error pair and the fatal output take a mismatch at edge

   ``s + LSC_DET_LAT = m + DELAY + LSC_DET_LAT``,  ``LSC_DET_LAT = 1`` (the tree flop stage;
   the error flops take their input from it),

i.e. one edge after the shadow sample. For sources whose outputs are flops that change at edge
*e* (both engines in the pair), the sample edge is *e + 1*: the error pair and ``lsc_fatal``
change at ``e_shadow + 2 = e_main + DELAY + 2``, where ``e_main`` and ``e_shadow = e_main +
DELAY`` are the edges at which the differing outputs of the main and the shadow appear. With the
pair's ``DELAY = 2`` that is 4 cycles after the main's output, 2 after the shadow's. No
path is longer than one clock at the pair's width (section 12), so no further register stage is
needed; a wider instance would add stages and change ``LSC_DET_LAT``.

Comparison counter: ``err_cnt_q`` (register CYCLE) counts active samples. A sample's *count* is
the number of active samples before it since the last inactive one: the first active sample
after comparison starts (CTRL.EN written 1, or ``lsc_cmp_en`` rising) has count 0. The counter
saturates at ``2^32 - 1``. It counts the sample of edge *s* at edge *s + 1*, so a CYCLE read whose
setup cycle ends at edge *q* counts the samples through that of *q - 2*.

6. Error rails and two-rail code
================================

For the sample of edge *s* (flops of section 5, read in the cycle after *s*), with
``en_a[g] = err_act_q & regs_gmask[g]`` and ``en_b[g] = err_act_b_q & ~regs_gmask_n[g]``:

* rail A: ``hit_a[g] = en_a[g] & mis_a[g]``, ``any_a = OR_g hit_a[g]``;
* rail B: ``ok_b[g] = ~en_b[g] | eq_b[g]``, ``all_ok_b = AND_g ok_b[g]``;
* ``mis_a[g]`` is ``txor_mis_q[g]``, except in the self-test's evaluation cycle of tree A, where
  it is ``~teq_eq_q[g]``; ``eq_b[g]`` is ``teq_eq_q[g]``, except in the evaluation cycle of tree
  B, where it is ``~txor_mis_q[g]`` (section 7: the rails follow the tree not under test).

At edge *s + 1*: ``lsc_err_p <= any_a``, ``lsc_err_n <= all_ok_b``. The pair is a two-rail
code of "a mismatch in an enabled group in this sample":

=============  =============  ==================================================================
``lsc_err_p``  ``lsc_err_n``  meaning
=============  =============  ==================================================================
0              1              no mismatch (also in reset and while comparison is not active)
1              0              mismatch in at least one enabled group
0              0              code violation: the comparator is faulty
1              1              code violation: the comparator is faulty
=============  =============  ==================================================================

The receiver treats anything but (0, 1) as an error. The pair is live: it shows each sample's
result; ``lsc_fatal`` holds. A single stuck line anywhere on one rail, including the output
flop and pin, turns the next sample whose result that line carries into a code violation; a
disagreement of the trees in an enabled group does so too, since each rail follows its own tree.

**Faults.** A *comparator fault* in the sample of edge *s* is any of:

* tree disagreement ``err_dis_any = OR_g cmp_dis[g]``, ``cmp_dis[g] = (txor_mis_q[g] ==
  teq_eq_q[g])``, over all groups, enabled or not, outside the two self-test evaluation
  cycles;
* rail disagreement: ``any_a == all_ok_b``;
* configuration copies disagree: ``regs_en == regs_en_n`` or ``regs_gmask[g] ==
  regs_gmask_n[g]`` for any *g* < G;
* output pair disagreement: ``lsc_err_p == lsc_err_n`` in the cycle after *s*, or the
  mismatch pulse disagrees with the pair, ``err_mis_q != (lsc_err_p | ~lsc_err_n)`` (both
  reach the fault pulse one edge later than the others).

A *mismatch* is ``any_a | ~all_ok_b`` (either rail). ``lsc_fatal`` sets at *s + 1* on a
mismatch or a comparator fault and only reset clears it. From the internal mismatch pulse
``err_mis_q`` (at *s + 1*), its groups ``err_grp_q[g] = hit_a[g] | ~ok_b[g]`` and its count
``err_cyc_q``, ``lsc_err`` also keeps, at *s + 2*, the sticky mismatch (``err_mis_st_q``, read
as STATUS.MISMATCH), the sticky group mask (GSTICKY) and the first mismatch (FIRST_GRP,
FIRST_CYC); the register bank's write-one-to-clear pulses clear them. ``err_fault_q`` sets
STATUS.FAULT in the register bank.

**How the trees are kept apart.** Tree A computes ``OR(m ^ s ^ flip_a)``; tree B computes
``AND(~m XNOR ~(s ^ flip_b))`` from the complemented operands. Each is its own module with the
``keep_hierarchy`` attribute, so neither synthesis nor the flow's flattening can merge or share
their gates, and the per-bit difference and equality nets carry ``keep``. Only the operand nets
(``dly_main``, ``lsc_shadow``) are shared: a fault there changes what both trees see and is a
mismatch, as it should be. Each tree has its own flip vector and its own group flops (reset:
mismatch 0, equal 1, a valid code).

**Single faults and how they show.** The fault campaign covers these lines (stuck-at 0, stuck-at
1, one-cycle flip); none stays silent once the line carries a result that matters:

==========================================  ======================================================
line                                        detected by
==========================================  ======================================================
operand bit (pin, delay flop, fan-out)      mismatch (both trees see the difference)
``st_flip_a[i]`` / ``st_flip_b[i]``         stuck 1: tree disagreement, FAULT next sample;
                                            stuck 0: self-test FAIL of the group
tree A per-bit XOR, OR-tree node,           towards "mismatch": disagreement, FAULT at once;
tree B per-bit XNOR, AND-tree node          towards "match": at the next real mismatch on that
                                            bit (disagreement and FAULT, a code violation if
                                            the group is enabled, the other tree reports the
                                            mismatch) and by a self-test with ST_BIT on that bit
group flops ``txor_mis_q``, ``teq_eq_q``    as the tree nodes; a flip gives a one-sample FAULT
``cmp_dis[g]``, ``err_dis_any``             stuck 1: FAULT; stuck 0: self-test FAIL (of the group;
                                            of every group for ``err_dis_any``)
rail A / rail B gates, ``en_a``, ``en_b``,  whenever the line carries a result that matters (a
``err_act_q``, ``err_act_b_q``,             mismatch in that group for the enables and rail
``err_p_q``, ``err_n_q``                    gates, every sample for the output flops): rail or
                                            output-pair disagreement, FAULT, code violation
CTRL.EN, GMASK and their complement copies  copy disagreement: FAULT
self-test sequence flops                    self-test FAIL or no ST_DONE (software time-out)
ST_BIT flops, chosen-bit decoder            chosen bit not flipped: self-test FAIL; a second bit
                                            flipped in the group: not detected and harmless
                                            (the group's mismatch is still seen)
==========================================  ======================================================

Not self-checked: ``lsc_fatal`` is a single line (its flop stuck at 0 hides the latch; the pair
and STATUS still report); the diagnostic registers (counter, FIRST_*, GSTICKY, STATUS) are
single copies; the gates of the fault check after ``err_dis_any`` (the suppression in the
evaluation cycles, the OR of the fault terms, ``err_fault_q``) stuck at "no fault" are latent:
they hide only a second fault, which still shows on the error pair when it concerns an enabled
group.

7. Self-test
============

Writing ST_CTRL.START = 1 at edge *w* (while ST_CTRL.BUSY is 0 in the access cycle that edge *w*
ends; otherwise the write is ignored) runs, for every group at once, whether enabled or not:

=========  ====================================================================================
edge       step
=========  ====================================================================================
w          ``regs_st_start`` high for one cycle
w + 1      inject A: ``st_flip_a`` has bit ``start(g) + ST_BIT[g]`` of every group set for one
           cycle; tree A's operand bit is flipped, tree B's is not
w + 2      tree flops hold the injected A results; evaluation A: rails take tree B (section 6),
           tree disagreement is not a fault; inject B: ``st_flip_b`` set for one cycle
w + 3      ``st_pass_a_q[g]`` takes ``txor_mis_q[g] & cmp_dis[g] & err_dis_any`` of evaluation A;
           evaluation B: rails take tree A, tree disagreement is not a fault
w + 4      ``st_fail_q[g]`` takes ``~(st_pass_a_q[g] & ~teq_eq_q[g] & cmp_dis[g] &
           err_dis_any)`` of evaluation B (ST_RESULT); ``st_done_q`` pulse; ``st_busy_q`` falls
w + 5      STATUS.ST_DONE, and STATUS.ST_FAIL if any FAIL bit is set (``LSC_ST_LAT = 5``)
=========  ====================================================================================

A group passes when each tree reported the injected mismatch and the cross-check saw the
disagreement, both per group and in the OR that feeds the fault check. The injections never reach the rails, the fault checks, STATUS.MISMATCH or
``lsc_fatal``. A real mismatch during the self-test is reported as always, by the tree not under
test in the two evaluation cycles and by both otherwise. If it lies in a group during that
group's evaluation, the group may also read FAIL (a real difference on the chosen bit cancels
the flip; on another bit it breaks the expected disagreement); a FAIL with STATUS.MISMATCH set
is therefore no evidence of a comparator fault. The self-test leaves comparison running; it
takes 4 cycles and can be repeated with other ST_BIT values to exercise every bit of every tree.

8. Register map
===============

8.1 Access rules
----------------

As in the sigma-delta front end specification, section 9.1: ``PREADY`` is always 1; ``PRDATA`` and
``PSLVERR`` are flops loaded at the edge that ends the setup phase and cleared at the edge that ends
the access phase (at the edge after any cycle that is not a setup phase, so a transfer broken off
after its setup phase clears them too; ``PRDATA`` is 0 for a write); a write acts at the edge that
ends the access phase, with the verdict of its own setup phase (the checks below are taken in the
setup cycle; an access phase that follows no write setup phase writes nothing). Byte lanes with
``PSTRB`` 0 keep their bits; range checks look at the merged word. Reserved bits read 0 and ignore
writes. ``PSLVERR`` = 1, with no state change, for:

* an address outside the map, or ``PADDR[1:0]`` != 0 (read or write; PRDATA 0);
* a write to a read-only register (ID, PARAM, ST_RESULT, FIRST_GRP, FIRST_CYC, CYCLE, STATE);
* a write to an ST_BIT register while the self-test runs (ST_CTRL.BUSY in its setup cycle), or
  one that leaves a field of a group *g* < G at or above that group's size.

8.2 Registers
-------------

=======  ==========  ======  ==========================================================  ============
addr     register    access  fields                                                      reset
=======  ==========  ======  ==========================================================  ============
0x000    ID          RO      block 0x4C_5343 ("LSC") in 31:8, version 1 in 7:0           0x4C53_4301
0x004    PARAM       RO      15:0 W; 21:16 G; 26:24 DELAY                                W, G, DELAY
0x008    CTRL        RW      0 EN: compare active samples (with ``lsc_cmp_en``)          0
0x00C    GMASK       RW      G-1:0 group g is compared when 1                            ones in G-1:0
0x010    ST_CTRL     RW      0 START: write 1 starts the self-test, reads 0;             0
                             8 BUSY (read-only: ``regs_st_start`` or the sequence)
0x014    ST_RESULT   RO      G-1:0 FAIL of group g in the last self-test                 0
0x018    STATUS      W1C     0 MISMATCH, 1 FAULT, 2 ST_DONE, 3 ST_FAIL                   0
0x01C    IRQ_EN      RW      3:0 enables, layout of STATUS                               0
0x020    GSTICKY     W1C     G-1:0 group g had a mismatch                                0
0x024    FIRST_GRP   RO      G-1:0 groups of the first mismatch (valid with MISMATCH)    0
0x028    FIRST_CYC   RO      31:0 count (section 5) of that sample                       0
0x02C    CYCLE       RO      31:0 live ``err_cnt_q``                                     0
0x030    STATE       RO      0 FATAL; 1 ACTIVE (``err_act_q``); 2 ST_BUSY;               0x10
                             3 ERR_P; 4 ERR_N (the pins)
0x040    ST_BITj     RW      j = 0..7 at 0x040 + 4j; bits 8k+7:8k: bit offset in group   0
                             4j+k; fields of groups >= G read 0, ignore writes
=======  ==========  ======  ==========================================================  ============

8.3 Behaviour
-------------

* CTRL.EN and GMASK are held twice, as written and complemented (``regs_en`` / ``regs_en_n``,
  ``regs_gmask`` / ``regs_gmask_n``); rail A uses the first copy, rail B the second, and the
  copies are compared every cycle (section 6). Reads return the first copy.
* STATUS and GSTICKY: a bit sets at the edge after its source pulse (section 5) and clears on a
  write of 1; a bit that sets in the edge of its W1C write stays set. STATUS.MISMATCH and
  GSTICKY are held in ``lsc_err``, the other STATUS bits in ``lsc_regs``.
* FIRST_GRP and FIRST_CYC (in ``lsc_err``) take ``err_grp_q`` and ``err_cyc_q`` at the edge
  where a mismatch pulse sets STATUS.MISMATCH from 0, or where it arrives with the W1C write
  that clears MISMATCH; they hold the first mismatch since STATUS.MISMATCH was last cleared.
* ``lsc_irq`` is a flop: ``OR(STATUS & IRQ_EN)``, one edge behind STATUS.
* GMASK may change at any time; written at edge *w* it applies to the shadow samples of edges
  ``>= w`` (the rails read it in the cycle after the tree flops). CTRL.EN written at edge *w*
  makes the shadow samples of edges ``>= w + 1`` active.

9. Unit interfaces
==================

Widths in brackets; ``W``, ``G`` as in section 3; all units take ``clk`` and ``rst_n`` (the
synchronized reset ``rsync_rst_n``) except the combinational cross-check. Every output named
``_q`` is a flop; the others are combinational, as stated.

9.1 ``lsc_top``, ``lsc_rst_sync``
---------------------------------

``lsc_top``: the pins of section 4, parameters of section 3. ``lsc_rst_sync``: ``clk``,
``rst_n`` (pin), ``rsync_rst_n`` (out), release two edges after ``rst_n`` rises.

9.2 ``lsc_delay #(W, DELAY)``
-----------------------------

==============  ===  =====  =================================================================
port            dir  width  meaning
==============  ===  =====  =================================================================
dly_in          in   W      vector
dly_out         out  W      ``dly_in`` of ``DELAY`` edges earlier (a wire for DELAY = 0);
                            flops reset to 0
==============  ===  =====  =================================================================

In ``lsc_top`` it delays ``lsc_main`` (output ``dly_main``); the pair uses further instances for
the shadow's inputs and reset (section 10).

9.3 ``lsc_cmp #(W, G, GROUP_END)``, ``lsc_tree_xor``, ``lsc_tree_eq``
---------------------------------------------------------------------

==============  ===  =====  =================================================================
port            dir  width  meaning
==============  ===  =====  =================================================================
dly_main        in   W      delayed main vector
lsc_shadow      in   W      shadow vector
st_flip_a       in   W      tree A operand flips (self-test)
st_flip_b       in   W      tree B operand flips (self-test)
cmp_mis_a_q     out  G      tree A: group differs, at edge s (``txor_mis_q``), reset 0
cmp_eq_b_q      out  G      tree B: group equal, at edge s (``teq_eq_q``), reset 1
cmp_dis         out  G      combinational: ``cmp_mis_a_q == cmp_eq_b_q`` (trees disagree)
==============  ===  =====  =================================================================

``lsc_tree_xor`` (ports ``dly_main``, ``lsc_shadow``, ``st_flip_a``, ``txor_mis_q``) and
``lsc_tree_eq`` (``dly_main``, ``lsc_shadow``, ``st_flip_b``, ``teq_eq_q``) take the same
parameters and carry ``(* keep_hierarchy *)``.

9.4 ``lsc_err #(G)``
--------------------

================  ===  =====  ===============================================================
port              dir  width  meaning
================  ===  =====  ===============================================================
lsc_cmp_en        in   1      pin
regs_en           in   1      CTRL.EN
regs_en_n         in   1      complement copy of CTRL.EN
regs_gmask        in   G      GMASK
regs_gmask_n      in   G      complement copy of GMASK
cmp_mis_a_q       in   G
cmp_eq_b_q        in   G
cmp_dis           in   G
st_eval_a_q       in   1      the tree flops hold the tree-A injection
st_eval_b_q       in   1      the tree flops hold the tree-B injection
regs_mis_clr      in   1      combinational: W1C of STATUS.MISMATCH, acts at this edge
regs_gsticky_clr  in   G      combinational: W1C of GSTICKY bits, acts at this edge
err_act_q         out  1      rail A's active flag of the sample in the tree flops
err_p_q           out  1      ``lsc_err_p``, reset 0
err_n_q           out  1      ``lsc_err_n``, reset 1
err_fatal_q       out  1      ``lsc_fatal``
err_fault_q       out  1      one cycle: a comparator fault (section 6)
err_cnt_q         out  32     live count of active samples (register CYCLE)
err_dis_any       out  1      combinational: OR of ``cmp_dis`` (the fault check's own net)
err_mis_st_q      out  1      STATUS.MISMATCH (sticky)
err_gsticky_q     out  G      GSTICKY
err_first_grp_q   out  G      FIRST_GRP
err_first_cyc_q   out  32     FIRST_CYC
================  ===  =====  ===============================================================

9.5 ``lsc_selftest #(W, G, GROUP_END)``
---------------------------------------

==============  ===  =====  =================================================================
port            dir  width  meaning
==============  ===  =====  =================================================================
regs_st_start   in   1      one-cycle start command
regs_st_bit     in   8G     ST_BIT fields, group g at ``8g +: 8``
cmp_mis_a_q     in   G
cmp_eq_b_q      in   G
cmp_dis         in   G
err_dis_any     in   1
st_flip_a       out  W      combinational: inject-A flop AND the decoded chosen bits
st_flip_b       out  W      combinational: inject-B flop AND the decoded chosen bits
st_eval_a_q     out  1      high in the cycle after edge w + 2
st_eval_b_q     out  1      high in the cycle after edge w + 3
st_busy_q       out  1      sequence running: set at edge w + 1, cleared at w + 4
st_done_q       out  1      one cycle after edge w + 4
st_fail_q       out  G      FAIL per group of the last self-test (ST_RESULT)
==============  ===  =====  =================================================================

The sequence is a shift register of ``LSC_SEQ_W`` flops (``LSC_SEQ_INJ_A`` .. ``LSC_SEQ_DONE``
in the include file): a start enters bit 0 and walks one bit per edge.

9.6 ``lsc_regs #(W, G, DELAY, GROUP_END)``
------------------------------------------

Inputs: the APB pins, ``err_act_q``, ``err_p_q``, ``err_n_q``, ``err_fatal_q``,
``err_fault_q``, ``err_cnt_q[32]``, ``err_mis_st_q``, ``err_gsticky_q[G]``,
``err_first_grp_q[G]``, ``err_first_cyc_q[32]``, ``st_busy_q``, ``st_done_q``, ``st_fail_q[G]``.
Outputs: PRDATA, PREADY, PSLVERR, ``regs_irq_q`` (pin ``lsc_irq``), the combinational W1C
pulses ``regs_mis_clr`` and ``regs_gsticky_clr[G]`` (9.4) and, all flops:

==================  =====  =============================================================
port                width  field
==================  =====  =============================================================
regs_en             1      CTRL.EN
regs_en_n           1      complement copy, reset 1
regs_gmask          G      GMASK, reset ones
regs_gmask_n        G      complement copy, reset 0
regs_st_start       1      one cycle after a START write (not while busy)
regs_st_bit         8G     ST_BIT fields
==================  =====  =============================================================

10. Integration top ``lsc_usp_pair``
====================================

10.1 Structure
--------------

::

   rst_n --> lsc_rst_sync --pair_rst_n--+--------------------------> u_main.rst_n
                                        +--> DELAY flops (ones) --pair_shadow_rst_n--> u_shadow.rst_n
                                                  pair_in_step_q (set one edge later) --> lsc_cmp_en
   enable, frame_tick, cfg_*  ------+------------------------------> u_main (usp_top)
   AXI responses to the main -------+                                 | AXI pins, results,
                                    +--> lsc_delay (DELAY, 184) --> u_shadow (usp_top)
                                                                      | bus outputs unused
   u_main outputs   --> vector (181) --> lsc_top.lsc_main             |
   u_shadow outputs --> vector (181) --> lsc_top.lsc_shadow <---------+
   PSEL .. PSLVERR, lsc_err_p, lsc_err_n, lsc_fatal, lsc_irq <--> lsc_top (DELAY)

Parameter ``DELAY`` (0..4, default 2) goes to every delay line and to ``lsc_top``. The engines
are the trimmed build (file list ``rtl/usp_trimmed.f``); their RTL is unchanged.

* **Reset.** ``pair_rst_n`` is ``rst_n`` through ``lsc_rst_sync``. The main engine takes it
  directly; the shadow takes ``pair_shadow_rst_n``, the output of ``DELAY`` flops that
  ``pair_rst_n`` clears asynchronously and that fill with ones (a one-bit ``lsc_delay`` of
  ``DELAY - 1`` stages and a last flop used only as the shadow's reset; a wire for DELAY = 0).
  Both assert at once; the shadow's release comes exactly ``DELAY`` edges after the main's, and
  each engine's own two-flop synchronizer then releases it a fixed two edges later, so the
  shadow leaves reset ``DELAY`` cycles after the main. ``lsc_top`` takes ``rst_n`` (its own
  synchronizer).
* **Shadow inputs.** ``enable``, ``frame_tick``, the five ``cfg_*`` pins and every AXI input of
  the main (``arready``, ``r*``, ``awready``, ``wready``, ``b*``) pass a 184-bit ``lsc_delay``
  (reset 0) to the shadow. The shadow thus sees at cycle *t + DELAY* what the main saw at *t*,
  including the slave's responses to the main's own requests.
* **Compare enable.** ``lsc_cmp_en = pair_in_step_q``, a flop cleared by
  ``pair_shadow_rst_n`` that sets at the first edge after its release: comparison is possible
  once the engines are in step (and needs CTRL.EN over APB). Both engines drive all outputs to 0
  in reset, so every sample from then on compares equal on a fault-free pair.
* **APB and outputs.** The pair's pins are the main engine's pins of the engine specification,
  section 3 (same names), plus ``lsc_top``'s APB pins, ``lsc_err_p``, ``lsc_err_n``,
  ``lsc_fatal`` and ``lsc_irq``. In reset all outputs are 0 except ``PREADY`` and
  ``lsc_err_n``. The file list names the engine's list with ``-f``, read relative to the
  working directory (Verilator, slang); Icarus reads a nested list relative to the including
  file, so an Icarus build concatenates the two lists.
* **Unreset engine state.** The register file, the FU data registers and the frame banks are
  not reset, so the two engines start from different values. Every engine output is a reset
  flop; the only output fed from unreset storage is W data, loaded from an output bank that the
  program wrote in the frame being drained (engine specification, section 4.7). The pair
  compares every bit in every cycle, with no valid qualification; a program that drains a word
  it did not write shows as a W-group mismatch, which is a real difference on the bus.
* **Held outputs.** The engine's bus registers hold their value between transfers (W data
  between bursts, for example). A divergent value in such a register mismatches in every sample
  until it is next loaded, so after a fault the error pair may show errors for many cycles; the
  detection latency of section 5 refers to the first differing sample.

10.2 Group map
--------------

``LSC_PAIR_W`` = 181, ``LSC_PAIR_G`` = 7. Bits of the vector, same order for main and shadow:

=====  =========  =========  =====  =========================================================
group  name       bits       width  engine outputs (low bit first)
=====  =========  =========  =====  =========================================================
0      AW         57:0       58     awaddr[31:0], awlen[7:0], awsize[2:0], awburst[1:0],
                                    awid[3:0], awlock, awcache[3:0], awprot[2:0], awvalid
1      W          95:58      38     wdata[31:0], wstrb[3:0], wlast, wvalid
2      BREADY     96         1      bready
3      AR         154:97     58     araddr[31:0], arlen[7:0], arsize[2:0], arburst[1:0],
                                    arid[3:0], arlock, arcache[3:0], arprot[2:0], arvalid
4      RREADY     155        1      rready
5      RESULT     161:156    6      result_valid, result_frame_bad, result_channel[2:0],
                                    result_sat
6      STATUS     180:162    19     status_ready, status_busy, status_err_code[3:0],
                                    status_err_index[8:0], status_overrun, status_sat,
                                    status_wr_err, status_rd_fault
=====  =========  =========  =====  =========================================================

``LSC_PAIR_GROUP_END`` = {180, 161, 155, 154, 96, 95, 57} (group 6 .. 0, 16 bits each).

The shadow input vector (184 bits, low bit first): enable, frame_tick, cfg_prog_base[31:0],
cfg_in_base[31:0], cfg_out_base[31:0], cfg_frame_stride[31:0], cfg_channels[3:0], arready,
rdata[31:0], rresp[1:0], rid[3:0], rlast, rvalid, awready, wready, bresp[1:0], bid[3:0], bvalid.

11. Verification
================

The lockstep comparator test plan holds the model, the unit and top benches and the fault
campaign, written from this specification. What they must show: the detection edge of section 5
for every injected mismatch; every line of the fault table of section 6 detected (mismatch,
FAULT, code violation or self-test FAIL); the self-test with and without real mismatches; on
``lsc_usp_pair`` no mismatch over the engine's top-level scenarios and every non-masked
single-bit flip in either engine detected.

12. Implementation figures
==========================

As measured on the RTL of this revision; no thresholds.

==========================================  =====================================================
target                                      figure
==========================================  =====================================================
``make elab`` (``elab-lsc``), Yosys         ``lsc_top`` 3,266 cells (the trees 543 each);
generic cells, design totals                ``lsc_usp_pair`` 42,944 cells (SRAM macros as black
                                            boxes)
``make lsc-synth``, stock flow synthesis    2,921 cells (151 buffers, 636 flops), 56,316 um2;
of ``lsc_top`` (W 181, G 7, DELAY 2)        the trees stay modules of their own (431 and 440
                                            cells: different structures)
``make lsc-sta``, slow corner, data pins,   worst setup slack +6.282 ns (APB address to the
before placement, 12.5 ns, 30 % I/O delay   write-verdict flop); no path needs a further stage
==========================================  =====================================================

A register stage in the compare path would add one edge to ``LSC_DET_LAT``; none is needed at
this width.
