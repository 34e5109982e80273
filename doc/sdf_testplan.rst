==========================================================
ubiety-spectra: sigma-delta front end test plan
==========================================================

:Scope: ``sdf_top`` end to end (sections 1 to 7); the model's own tests (section 8). The unit
        tests of the sdf units are planned separately.
:Run: ``make sdf-top-tests`` (rules in ``tb/sdf/sdf.mk``, test list in
      ``tb/sdf/top/tests.txt``), part of ``make test``; ``make model-test`` runs the model's
      pytest suite

.. contents::
   :depth: 2

1. Environment
==============

``tb_sdf_top`` (``tb/sdf/top/``) instantiates ``sdf_top`` with plain-module models, so that the
same bench runs in Verilator 5.052 and Icarus 13. It does not predict the design's outputs: it
drives the pins, checks what it can decide alone (APB access rules, register read-back,
handshakes, reset values) and writes a line record of the run (``build/sdf/<sim>/<test>.rec``).
``model/sdf/sdf_check.py`` then recomputes from that record, with the model of the sigma-delta
front end specification, every stream sample, FIFO drop, live flag, status bit and ``sdf_irq``
edge, and compares them with what the design did, edge by edge.

=======================  ==================================================================
component                role
=======================  ==================================================================
``sdf_tb_src`` (x8)      Modulator of one channel: replays ``build/sdf/cases/<case>/ch<c>.hex``
                         (written by ``model/sdf/sdf_cases.py`` from the recipe
                         ``tests/cases/sdf_<case>.txt``: second-order modulator of
                         ``model/sdf/sdf_mod2.py`` driven by sine plus uniform noise, steps,
                         rails, 0101.., iid bits), one bit per modulator clock. External mode:
                         its own clock on ``sdf_mclk_in[c]`` (period >= 4 clk cycles, levels >=
                         1.5 cycles, any phase, rising or falling active edge), data changing a
                         few ns after the active edge. Internal mode: ``sdf_mclk_out`` through an
                         isolator delay. Clock held (clock loss) and data stuck on command. All
                         edges fall on odd picoseconds, never on a clk edge.
``sdf_tb_cap`` (x8)      Applies section 4 to the pins: for every bit the pins present, its sample
                         edge s_k and value (record ``C``). Internal mode s_k = e + SDLY (none
                         when SDLY >= 2H or a new rising edge comes first), external mode
                         s_k = f - 1.
``sdf_tb_apb``           APB4 master (random idle or back-to-back transfers, random PPROT) and
                         register model. PSLVERR of every transfer is checked against section
                         9.1 (outside the map, misaligned, read-only, locked, field out of range on
                         the merged word); PRDATA of every settings register; PRDATA and PSLVERR 0
                         outside the access phase, PRDATA 0 on writes, PREADY 1. Records writes
                         (``W``, with the register value after them) and reads of status-like
                         registers (``R``). Random traffic: reads anywhere, writes outside the map,
                         misaligned, to read-only and locked registers, out-of-range fields,
                         unchanged values with random strobes and reserved bits, W1C clears,
                         interrupt-enable and FIFO threshold changes.
``sdf_tb_sink``          Stream sink; back-pressure always ready, 3 cycles in 4, random
                         (``ready_pct``) or stalled. Checks valid and payload hold until ready;
                         records each sample when first presented (``P``) and each handshake (``T``).
monitors                 ``sdf_irq`` (``I``), the live flags ``cmp_hi_q``, ``cmp_lo_q``,
                         ``sup_loss_q``, ``sup_stuck_q`` and ``fifo_drop_q`` of the top-level
                         wiring of section 10 (``F``, ``D``), the sync pin as the first
                         synchronizer flop sees it (``G``), resets (``X``).
reset                    power-on from random state (Verilator ``--x-assign unique
                         --x-initial unique``, ``+verilator+rand+reset+2``); reset asserted and
                         released between edges in operation; every output 0 (PREADY 1) in reset.
watchdog                 ``+max_cycles`` (default 2,000,000) and a time-out on every drain.
``tb_sdf_top_sva.sv``    Verilator only: binds the checkers of section 4.
=======================  ==================================================================

Scoreboard (``sdf_check.py`` over ``sdf_timeline.py``, ``sdf_model.py``). From the captures and
the CTRL writes it finds each filter run, its start (first bit with c_k >= w; waiting for sync;
restarts at g + 2 and w; the start when SYNC_EN is cleared while waiting), the bits of each phase,
the outputs by the convolution of section 5.1 (start-up outputs suppressed, FIRST), offset,
shift and sat16, and for each output its comb service edge a (first slot of the channel from
c_k + 5, dropped when the stop comes before it) and FIFO write edge a + 8. With the observed
handshakes it models the FIFO (16 held, a sample offered at 16 dropped even when the head leaves
at that edge, GAP on the channel's next sample), the presentation edge of every sample, the level,
DATA, the comparator (section 6: outputs from bit Nc - 1 on, hysteresis, live flag at c_k + 7),
supervision (LOSS at c + T + 1, cleared at c' + 1; STUCK at c_k + 1; both 0 the edge after EN
falls), the sticky bits one edge after each rise, W1C at their write edge, IRQ_SUM and
``sdf_irq`` one edge behind. Two figures the specification leaves to the design, the comb slot
counter's phase and the FIFO's presentation delay (0 for this design), are fitted once per reset
from the first 400 presentations; everything else is then compared exactly: every sample's
edge, channel, data and flags in order (no sample lost unless a drop was predicted), drop edges,
every live-flag and ``sdf_irq`` edge, every status-like read. A run passes with exit 0, the
bench's ``SIM DONE`` line and the scoreboard's ``TEST PASSED`` line with every figure of its
test line met; ``make`` prints ``top sdf <sim> <test>: TEST PASSED ...``.

2. Tests
========

All on fixed seeds (``+seed``, one random generator per bench component, so that both simulators
draw the same sequence).

=============  =====  ======  =======================================================================
test           case   sim     what it runs
=============  =====  ======  =======================================================================
thru8          sine8  vl      throughput worst case: all eight channels at clk/4, R = 4, N = 4 (0.5
                              samples a cycle), four internal with SDLY 0..3, four external at 50 ns
                              (one drifting by 2 ps a period, two on the falling edge); sink ready
                              3 in 4, then always, then 97 %; bus traffic 20 %; no drop, no GAP,
                              latency <= 24
thru8_ivl      sine8  ivl     the same, shorter, under Icarus
r256           full   vl,ivl  R = 256, N = 4 on all channels: all +1 (raw = +2^32) with shift 17
                              (SAT) and 18 (2^14), all -1, 0101.., iid bits with offset -2^31,
                              offset 2^31 - 1, shifts 0 to 18; comparator sinc3 Rc 32 on the rails
                              (v = +-2^15); then orders 1..4 at R = 4, 255, 256, shift 31
sync           sine8  vl      channels waiting for sync, free-running ones; pin and software sync,
                              SYNC_EN set while running, SYNC_CMD without lane 0, a burst of syncs
                              faster than the decimation, pin and software sync together
cmp_hyst       trip   vl      comparators of every order with Rc 1 .. 32, thresholds and hysteresis
                              set to the stimulus, periodic W1C, IRQ_EN on CMP; then THR_HI -32768
                              and THR_LO 32767, HYST 65535
clk_loss       sine8  vl      external clocks held, SDLY >= 2H, MCLK_EN off and quickly back on,
                              MCLK_DIV changed while running, up to 63 (ratio 130); timeouts 5 .. 50
                              and off
stuck          sine8  vl      stuck bits injected for 29 .. 325 bits against STUCK_N 0, 1 (set from
                              the first bit on), 2, 30, 40, 60, 100, 255 (counter saturation)
fifo_ovf       sine8  vl      the worst case rate with the sink stalled and slow: drops, GAP, sticky
                              OVF with back-to-back W1C during drops, each followed by reads of
                              STATUS2, IRQ_SUM and DATA (dropped samples reach DATA), FIFO level
                              interrupt (THR 8, 16, off)
apb_illegal    sine8  vl,ivl  reads of all 1,024 aligned addresses and misaligned ones, writes outside
                              the map, misaligned, to every read-only register with every strobe,
                              locked writes, ORD 0/5/6/7, RATIO_M1 0..2 whole and by one lane,
                              CMP ORD 0 by one lane, legal partial writes, PSTRB 0, read-back of the
                              whole map, 4,000 random accesses
reset_mid      sine8  vl,ivl  reset with the FIFO full and flags and interrupt set, reset while
                              streaming with bus traffic, a third run drained
rand1..rand5   mix,   vl      4 to 6 epochs of random settings (clock mode, rate, polarity, SDLY
               full,          sometimes >= 2H, order, ratio, shift, offset, comparator, supervision),
               trip           random back-pressure and bus traffic, with random sync pulses and
                              writes, stuck data, clock holds, channel restarts with new settings,
                              run bits changed while running, MCLK_EN off, sink stalls, resets
=============  =====  ======  =======================================================================

3. Features and error cases
===========================

=========================================================  =====================================
specification item                                          tests
=========================================================  =====================================
capture rules, internal (SDLY, 2H limit) and external       every test (``sdf_tb_cap``)
(edge, polarity) (4)
data filter bit-exact, orders 1..4, ratios 4..256 (5.1)     every test; r256, rand*
+2^32 fix-up (5.2)                                          r256 (channels 0 and 6)
offset, shift, sat16, SAT (5.1)                             r256, rand*
start, FIRST, start-up suppression (5.1, 5.3)               every test
sync wait, pin and software restart, alignment (5.3)        sync, rand*
stop: pipeline delivered, request dropped (5.3)             every test with stops; rand*
comb schedule, latency <= 24 (5.4)                          every test; thru8 worst case
comparator bit-exact, Rc = 1, v = +-2^15 (6.1)              cmp_hyst, r256
hysteresis HI and LO (6.2)                                  cmp_hyst, rand*
trip latency c_k + 7 / + 8 / + 9 (6.3)                      cmp_hyst, r256 (every trip)
missing clock: hold, SDLY >= 2H, MCLK_EN off (7)            clk_loss, rand*
stuck data, run saturation at 255 (7)                       stuck, rand*
FIFO 16, drop at full, GAP, OVF, order (8)                  fifo_ovf, rand2, reset_mid
no loss when the sink keeps up; 3 in 4 at 0.5 a cycle (8)   thru8
access rules and PSLVERR (9.1)                              apb_illegal; random traffic in most
reset values, reserved bits, strobes (9.2, 9.3)             apb_illegal, reset_mid
W1C, sticky set at its clear edge, IRQ_SUM, sdf_irq (9.2)   every test (irq timeline compared)
reset in operation, outputs in reset                        reset_mid, rand3 (power-on: all)
=========================================================  =====================================

4. Bound checkers (Verilator only)
==================================

Icarus 13 supports ``bind`` and concurrent assertions only in part; the Icarus build leaves out
``tb_sdf_top_sva.sv`` and relies on the checks in the plain modules, which both simulators run.
The checkers are switched off until the first clock edge of the power-on reset (a flop behind the
reset synchronizer that powers up with its reset net low resets only at that edge).

====================  ==========================  ===================================================
checker               bound to                    properties
====================  ==========================  ===================================================
``sdf_apb_chk``       ``sdf_top`` pins            PREADY 1; PRDATA, PSLVERR 0 outside the access
                                                  phase and in reset; master side: access follows
                                                  setup with stable address, control, data; one
                                                  access cycle; reads strobe 0
``sdf_stream_chk``    ``sdf_top`` pins            valid and payload held until ready; valid and, when
                                                  valid, payload known; stream pins 0 in reset
``sdf_fifo_chk``      every ``sdf_fifo``          level <= 16 and equal to accepted writes minus
                                                  handshakes; a sample offered at 16 gives exactly
                                                  its channel's ``fifo_drop_q`` pulse, no pulse
                                                  otherwise; valid only with a sample held; the
                                                  head equals the oldest accepted word with the GAP
                                                  of the drops seen (order, payload, flags)
``sdf_comb_chk``      every ``sdf_integ``         a request is acked within 8 cycles, an ack only
                                                  with a request; a waiting request keeps its
                                                  snapshot and stays pending while the filter runs
====================  ==========================  ===================================================

5. Cover points and figures
===========================

Each test line carries the figures its run must reach (``KEY>=N``, ``KEY<=N``), counted by the
scoreboard: samples, SAT, GAP, FIRST samples, drops, comparator trips, the trip latency measured
from the design's live flag (``trip_lat_min``, ``trip_lat_max``: 7 in every trip), trips whose
``sdf_irq`` rise came at c_k + 9 (``trip_irq``), LOSS and STUCK rises, ``sdf_irq`` edges,
status-like reads, reset segments, the largest sample latency (``lat_max``) and sync events after
which two internal channels emitted FIRST from the same modulator period (``aligned``). The
bench's closing lines give the PSLVERR count by cause; ``apb_illegal`` fails unless every cause
occurred (over 1,000 outside the map, 80 read-only, 24 locked, 14 range).

6. Checking the checks
======================

The scoreboard's own tests (``model/sdf/tests/test_sdf_timeline.py``) include a record with one
sample changed, which it must reject. On scratch copies of the RTL (never committed), one
deliberate fault at a time, each named test was run and failed, with the first mismatch shown:

==========================================================  ==============  ==============================
fault                                                       test            found by
==========================================================  ==============  ==============================
+2^32 fix-up removed                                        r256            sample data 8000, model 7fff
start-up output emitted (m = N - 2)                         r256            sample order and data
FIRST missing at order 1                                    r256            sample flags
SAT dropped from DATA                                       r256            DATA read
comb slot order reversed                                    thru8           sample data
internal strobe one cycle early                             thru8           sample edge
capture takes the bit one edge late                         thru8           sample data
CKPOL ignored                                               thru8           sample data
half period H one too long                                  thru8           ``sdf_mclk_out`` edge
``sdf_mclk_out`` falling one edge late                      thru8           ``sdf_mclk_out`` edge
request not dropped by a stop                               rand1           extra sample
pin sync on the falling edge                                sync            sample order
HI set at ``v > THR_HI``                                    cmp_hyst        live HI edge
HI cleared at ``v <= THR_HI - HYST``                        cmp_hyst        live HI edge
LO cleared at ``v >= THR_LO + HYST``                        cmp_hyst        live LO edge
CMP status set losing to its W1C in the same edge           cmp_hyst        ``sdf_irq`` edge
LOSS one cycle late                                         clk_loss        live LOSS edge
stuck run saturating at 254                                 stuck           live STUCK edge
GAP never set                                               fifo_ovf        ``sdf_fifo_chk`` (head word)
write accepted at 16 when the head leaves                   fifo_ovf        ``sdf_fifo_chk`` (level)
FIFO level interrupt at ``level > THR``                     fifo_ovf        ``sdf_irq`` edge
OVF set losing to its W1C in the same edge                  fifo_ovf        ``sdf_irq`` edge
OVF left out of IRQ_SUM                                     fifo_ovf        IRQ_SUM read
lock check removed                                          apb_illegal     PSLVERR (register model)
PRDATA not 0 on writes                                      apb_illegal     PRDATA (register model)
==========================================================  ==============  ==============================

The first version of fifo_ovf let the two OVF faults through (the level interrupt held
``sdf_irq`` high, and no read came while OVF alone was enabled); the back-to-back clears with
reads of STATUS2 and IRQ_SUM, with the level interrupt off, were added for them. The FIRST fault
at order 1 does not show in thru8 (order 4 only) and was run against r256.

7. Not covered
==============

Metastability of the synchronizers is not modelled: the bench keeps every asynchronous edge off
the clk edges, so the first synchronizer flop's value is always defined. A clock that violates
the limits of section 4.2 and reset during an APB transfer are not driven.

8. Model tests
==============

``model/sdf/tests`` (``make model-test``): the convolution model against ``scipy.signal.lfilter``
with the boxcar kernel raised to the order, decimated, for orders 1..4 and ratios 4, 5, 16, 63,
64, 255, 256 on rails, iid bits and a modulated sine, and against the window sum of section 5.1;
the 33-bit and 16-bit modular integrator/comb arithmetic with the fix-up against the
convolution (raw = +2^32 and v = +2^15 included); offset, shift and saturation for offsets
0, +-1, 12,345, -2^31, 2^31 - 1 and shifts 0, 1, 3, 17, 31 against a hand-written floor and
clamp; start-up suppression and FIRST; the comparator with Rc = 1; the hysteresis rules; stuck
runs with saturation; the modulator against its input (within 2 % of full scale after sinc3)
and at DC; the timeline model on hand-made runs (bit 0, sync, the stop rule for every slot, the
FIFO drop and GAP, latencies, W1C and ``sdf_irq``); ``sdf_defs.py`` against every localparam of
``rtl/sdf/include/sdf_defs.vh``.
