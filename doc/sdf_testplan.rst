==========================================================
ubiety-spectra: sigma-delta front end test plan
==========================================================

:Scope: ``sdf_top`` end to end (sections 1 to 7); the model's own tests (section 8); release
        1.1: the unit tests of the new and changed units (section 9) and the proofs with their
        twins (section 10). The release 1.0 unit tests are planned in the engine's test plan.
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
                         isolator delay. Manchester mode (release 1.1): the bits coded on
                         ``sdf_mdat[c]`` alone at the source's own bit period (a 1 low then high
                         for CKPOL 0, the inverse for CKPOL 1), a mid-bit transition left out on
                         command (a decode error), the line held (clock loss). Clock held (clock
                         loss) and data stuck on command. All edges fall on odd picoseconds,
                         never on a clk edge.
``sdf_tb_cap`` (x8)      Applies section 4 to the first synchronizer flop's values: for every bit,
                         its sample edge s_k and value (record ``C``). Internal mode s_k = e + SDLY
                         with the SDLY held after edge s_k (none when SDLY >= 2H or a new rising
                         edge comes first), external mode s_k = f - 1; Manchester mode: every
                         transition of the data line's first flop (record ``L``), decoded by the
                         model (4.3). The first flop's values are the bench's own copy of the pins
                         (one flop), or, with the metastability model on (``+sdf_meta``, random
                         tests), the design's first flop: a check at every edge requires that it
                         equals the pin's value of that edge or, with the model on only, of the
                         edge before (the model's one-edge lag), and counts the lags
                         (``meta_holds``).
``sdf_tb_apb``           APB4 master (random idle or back-to-back transfers, random PPROT) and
                         register model. PSLVERR of every transfer is checked against section
                         9.1 (outside the map, misaligned, read-only, locked, field out of range on
                         the merged word); PRDATA of every settings register; PRDATA and PSLVERR 0
                         outside the access phase, PRDATA 0 on writes, PREADY 1. Records writes
                         (``W``, with the register value after them) and reads of status-like
                         registers (``R``). Random traffic: reads anywhere, writes outside the map,
                         misaligned, to read-only and locked registers, out-of-range fields,
                         unchanged values with random strobes and reserved bits, W1C clears,
                         interrupt-enable and FIFO threshold changes. Release 1.1: the second
                         channel block (PEND, EVF, next sets, MDEC), the lock rules of 9.1 (CLK,
                         SUP, EVF; the structure of DF and CMP), the range rules of CLK.MAN/MPER
                         and EVF; the register model keeps the next sets (what a write merges
                         into, what the second block reads); reads of the sets in force (DF,
                         DF_OFS, CMP, CMP_THR), PEND and MDEC are recorded for the scoreboard; with
                         ``live_writes`` (random tests, live_upd) new offsets, shifts, thresholds
                         and hysteresis at random times. A reset during a transfer ends it as a
                         master in reset would (no record, PRDATA and PSLVERR 0 in reset).
``sdf_tb_sink``          Stream sink; back-pressure always ready, 3 cycles in 4, random
                         (``ready_pct``) or stalled. Checks valid and payload hold until ready;
                         records each sample when first presented (``P``) and each handshake (``T``).
monitors                 ``sdf_irq`` (``I``), the live flags ``evf_hi``, ``evf_lo`` (after the
                         event filters), ``sup_loss_q``, ``sup_stuck_q`` and ``fifo_drop_q`` of the
                         top-level wiring of section 10 (``F``, ``D``), every FIFO write
                         (``comb_valid_q[c]``, record ``Q`` with the write edge), every decode-error
                         event (``sup_mderr_q``, ``U``), the sync pin as the first synchronizer flop
                         took it (``G``), resets (``X``).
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
shift and sat16 with the offset set in force after the output's boundary b_m = c_k + 2 (5.5),
and for each output its comb service edge a (first slot of the channel from c_k + 5, dropped
when the stop comes before it) and FIFO write edge c_k + 20 (5.4; samples of one edge in
channel order). Manchester channels: the decoder of 4.3 on the recorded transitions of each EN
interval gives the captures and the decode errors. With the observed
handshakes it models the FIFO (16 held, a sample offered at 16 dropped even when the head leaves
at that edge, GAP on the channel's next sample), the presentation edge of every sample, the level,
DATA, the comparator (section 6: outputs from bit Nc - 1 on, decisions with the threshold set in
force before the compare edge x_m = c_k + 7, hysteresis, the event filter's vote, live flag at
c_k + 7 + V), the sets in force and PEND (commit at a boundary or at the stop edge + 1),
supervision (LOSS at c + T + 1, cleared at c' + 1; STUCK at c_k + 1; both 0 the edge after EN
falls), the sticky bits one edge after each rise, W1C at their write edge, IRQ_SUM and
``sdf_irq`` one edge behind, MDERR and MDEC at t_e + 4. The one figure the specification leaves
to the design, the comb slot counter's phase (it decides only which requests a stop drops), is
fitted once per reset from the first 400 presentations (the presentation delay is 0 by section
8); everything else is then compared exactly: every sample's edge, channel, data and flags in
order (no sample lost unless a drop was predicted), every FIFO write of the design (kept or
dropped) at exactly c_k + 20 after the capture of its window's last bit (any other latency
fails the run), drop edges, every live-flag and ``sdf_irq`` edge, every trip at c_k + 7 + V
(V = 1 with the vote), every decode-error event, every status-like read (in-force sets, PEND and
MDEC included). Clean steps (data held at -1, then +1) against full-scale thresholds are checked
against the trip bound of 6.4: the live flag must rise exactly for the T-th full window after the
step, at most ``j + Nc(Rc - 1) + T Rc - 1`` bits after it (``step_trips``, ``step_slack_min``). A run passes with exit 0, the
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
                              latency <= 24 and (release 1.1) every FIFO write at exactly c_k + 20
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
apb_reset      sine8  vl,ivl  release 1.1: resets asserted in the setup phase, in the access phase
                              and just after random transfers while channels stream (12 rounds);
                              the whole map read back after each, restart; both phases must occur
live_upd       trip   vl      release 1.1: all channels run both filters; random live writes of
                              offsets, shifts, thresholds and hysteresis (30 % traffic), merged
                              back-to-back writes read back at once (next sets, PEND, in force), a
                              staged write followed at once by a stop, writes to stopped channels
evf            evf    vl      release 1.1: glitchy comparator streams (short spikes among a base
                              level, long real excursions) against votes bypass, W = T = 1, 2T <= W,
                              T near W, W = 32 with T = 1 and T = 32; then clean steps with
                              full-scale thresholds on every channel (the trip bound of 6.4)
man8           sine8  vl,ivl  release 1.1: all eight channels Manchester at P = 8 (clk/8, 10 Mbit/s),
                              both conventions, two modulators drifting by 2 ps a bit, every order;
                              no decode error; the slowest channel's decoded bit rate (man_kbps_min)
man_err        sine8  vl      release 1.1: P = 8 .. 255, modulators at 7.6 and 8.4 cycles (P = 8)
                              and +-15 %, both conventions, mid-bit transitions left out (MDERR,
                              MDEC, sdf_irq), the line held, MDEC and STATUS2 cleared, restarts
clk_change     sine8  vl      release 1.1: SDLY, CKPOL, MODE, MAN and MPER changed between short
                              stops (enable back to back with the CLK write), MCLK_DIV changes (4.5)
reset_rel      sine8  vl,ivl  release 1.1: reset with flags, status and interrupt set and
                              sdf_sync_in high across the release; the map reads its reset values at
                              once; channels waiting for sync do not start on the release's own
                              sync event, only on the next pin edge (3.1)
rand1..rand5   mix,   vl      4 to 6 epochs of random settings (clock mode, rate, polarity, SDLY
               full,          sometimes >= 2H, order, ratio, shift, offset, comparator, supervision;
               trip           release 1.1: one channel in five Manchester with P 8..40, random event
                              filters), random back-pressure and bus traffic with random live writes,
                              with random sync pulses and writes, stuck data, clock holds, decode
                              errors, channel restarts with new settings, run bits changed while
                              running, MCLK_EN off, sink stalls, resets (some during a transfer);
                              the synchronizer's metastability model on (``+sdf_meta``, its own seed)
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
release 1.1: fixed latency c_k + 20, every sample (5.4)     every test (``Q`` records)
eight FIFO writes at one edge, channel order (8)            man8, thru8, rand*; unit sdf_fifo
live offset and shift, boundary b_m, stop commit (5.5)      live_upd, rand*; proof sdf_shadow
live thresholds and hysteresis, compare edge (6.5)          live_upd, rand*; proof sdf_shadow
read-back of in force, next and PEND (9.4)                  live_upd, rand*; unit sdf_regs
lock rules of 1.1: CLK, SUP, EVF, DF/CMP structure (9.1)    apb_illegal, rand*; proof sdf_regs
event filter vote, bypass, set wins (6.3)                   evf, rand*; unit sdf_evf
trip latency c_k + 7 + V, trip bound of 6.4                 every trip; evf, live_upd (steps)
Manchester decoding, both conventions, P 8..255 (4.3)       man8, man_err, rand*; unit sdf_mdec
decode errors: MDERR, MDEC, sdf_irq (7)                     man_err, rand*; unit sdf_regs
clock-setting changes with the channel stopped (4.5)        clk_change
reset release values, sync pin high at release (3.1)        reset_rel
reset during an APB transfer                                apb_reset, rand*
synchronizer metastability model (4.4)                      rand* (``+sdf_meta``, meta_holds)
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
                                                  handshakes; of the samples offered at one edge
                                                  the i-th is kept while level + i < 16, each
                                                  dropped one gives exactly its channel's
                                                  ``fifo_drop_q`` pulse, no pulse otherwise; valid
                                                  only with a sample held; the head equals the
                                                  oldest accepted word with the GAP of the drops
                                                  seen (order, payload, flags)
``sdf_comb_chk``      every ``sdf_integ``         a request is acked within 8 cycles, an ack only
                                                  with a request; a waiting request keeps its
                                                  snapshot and stays pending while the filter
                                                  runs; its age is the cycles it has waited
====================  ==========================  ===================================================

5. Cover points and figures
===========================

Each test line carries the figures its run must reach (``KEY>=N``, ``KEY<=N``), counted by the
scoreboard: samples, SAT, GAP, FIRST samples, drops, comparator trips, the trip latency measured
from the design's live flag (``trip_lat_min``, ``trip_lat_max``: 7 in every trip), trips whose
``sdf_irq`` rise came at c_k + 9 (``trip_irq``), LOSS and STUCK rises, ``sdf_irq`` edges,
status-like reads, reset segments, the largest sample latency (``lat_max``) and sync events after
which two internal channels emitted FIRST from the same modulator period (``aligned``). Release
1.1 cover points: FIFO writes measured (``fifo_writes``) and their latency (``lat_fix_min``,
``lat_fix_max``: 20 in every run, any other value fails), trips with the vote (``trips_vote``),
step trips against the bound of 6.4 and their smallest slack (``step_trips``,
``step_slack_min``), decoded Manchester bits, channels and the slowest channel's bit rate in
kbit/s (``man_bits``, ``man_chans``, ``man_kbps_min``), decode errors (``man_errors``), writes
staged while a filter ran (``staged``), PEND reads that found a set pending (``pend_reads``) and
first-flop lags of the metastability model (``meta_holds``). The
bench's closing lines give the PSLVERR count by cause; ``apb_illegal`` fails unless every cause
occurred (over 1,000 outside the map, 80 read-only, 24 locked, 14 range).

Functional cover points (release 1.1), cover properties of ``sdf_top_cover``
(``tb/sdf/top/tb_sdf_top_cover.sv``, bound in the Verilator build); ``make coverage`` fails
when one is never hit in the top tests:

==============================  ==============================================  =================
cover point                     event                                           tests
==============================  ==============================================  =================
``c_req_age0``                  a request served in its first cycle (age 0)     every test
``c_req_age7``                  a request served after the full wait (age 7)    thru8, rand*
``c_fifo_two_writes``           two or more FIFO writes at one edge             thru8, man8, rand*
``c_fifo_four_writes``          four or more FIFO writes at one edge            reset_rel
``c_fifo_drop_two``             two or more samples dropped at one edge         fifo_ovf
``c_df_commit_bound``           a staged offset set committed at a boundary     live_upd, rand*
``c_df_commit_stop``            a staged offset set committed at a stop         live_upd
``c_cmp_commit_bound``          a staged threshold set committed at a compare   live_upd, rand*
                                edge
``c_cmp_commit_stop``           a staged threshold set committed at a stop      live_upd
``c_evf_hi_vote_set``           HI set by a vote                                evf, rand*
``c_evf_lo_vote_set``           LO set by a vote                                evf, rand*
``c_evf_hi_vote_clear``         HI cleared by a vote while running              evf, rand*
``c_evf_bypass_set``            HI set in bypass                                cmp_hyst, evf
``c_man_bit``                   a Manchester bit decoded                        man8, man_err
``c_man_two_bits``              two or more channels decode a bit at one edge   man8
``c_man_error``                 a decode error                                  man_err, rand*
``c_meta_hold``                 the metastability model holds a first flop      rand*
==============================  ==============================================  =================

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

Release 1.1: on scratch copies (never committed), one fault at a time, each check below was run
and failed (a proof: no PASS, with the failed property), with the first message shown:

===================================================  ======================  =========================
fault                                                check                   found by
===================================================  ======================  =========================
comb slot counter counting by two                    sdf_comb proof, twin    p_wait (basecase); a_wait
served requests of channel 5 not entering the comb   sdf_comb proof, twin    p_out; a_out
hold count of an age-2 result one short              sdf_comb proof, twin,   p_out; a_out; unit output
                                                     unit sdf_comb, thru8    a cycle early; FIFO write
                                                                             latency 19
i-th offer kept while level + i <= 16                sdf_fifo proof, twin    induction fails; twin
no commit of a staged offset set at a stop           sdf_shadow proof,       induction fails; a_in_force;
                                                     twin, live_upd          PEND read (1, model 0)
Manchester window 3P/4 .. (5P + 4)/4                 unit sdf_mdec, man_err  decode error one edge late
vote setting at n_over >= T - 1                      unit sdf_evf, evf       vote flag, live HI edge
===================================================  ======================  =========================

7. Not covered
==============

The synchronizer's metastability is modelled only as the specification's one-edge lag of the
first flop (4.4, random tests); the bench keeps every asynchronous edge off the clk edges, so
the first flop's value is always defined. A clock that violates the limits of section 4.2 and a
Manchester modulator outside the tolerance of 4.3 are not driven (the decode-error path is driven
by left-out transitions and a held line). An access phase without its setup phase (a master
that keeps PENABLE through a reset) is not driven. The trip bound of 6.4 is checked on clean
steps against full-scale thresholds only; on other streams every trip is checked at its edge
against the model.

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
``rtl/sdf/include/sdf_defs.vh``. Release 1.1 (``test_sdf_release11.py`` and the timeline tests):
the vote against a brute-force count for W 1, 2, 3, 5, 8, 17, 31, 32 and several T, W = T = 1
against the hysteresis flag, a single glitch rejected, setting winning; the decision table with
extreme thresholds; the comparator with bypass against release 1.0; per-output threshold and
offset sets; the trip bound of 6.4 on steps for four filter and vote shapes (the trip exactly at
the T-th full window, within Rc - 1 bits of the bound); the Manchester decoder on lines coded by
``sdf_mod2.manchester`` and sampled with jitter, P 8 .. 255, both conventions, the rate
tolerance at P = 8 (7 .. 9 cycles), decode errors at r + floor(5P/4) + 1, a quiet line; the
staged sets (commit at a boundary, a write at the boundary edge waiting for the next one, the
stop commit, writes while stopped), the event filter's latency, Manchester channels in the
timeline with MDERR and MDEC, FIFO writes of one edge; the scoreboard finding a FIFO write one
edge late.

9. Unit tests of release 1.1
============================

``make unit-sdf_<unit>`` (rules in ``tb/sdf/unit/units.mk``), seeds 1 and 2, each self-checking
against a reference written from the specification:

===============  ===========================================================================
bench            reference and what it checks
===============  ===========================================================================
sdf_mdec         new: a reference decoder written from the rules of 4.3 compares every decoded
                 bit (edge s_k + 2, value) and decode error (t_e + 2) of each EN interval:
                 random P 8..255, modulators within the tolerance, both conventions (and the
                 wrong one), sampling jitter, left-out transitions, glitches, a quiet line, EN
                 toggled, other clock modes (nothing decoded), reset
sdf_evf          new: a reference vote of 6.3 (last W decisions, none before the start, set at
                 n_over >= T else clear at n_under >= T, one edge after the decision), W 1..32,
                 T 1..W, random and glitch patterns, set winning, bypass in the same cycle,
                 history cleared while not running, reset
sdf_comb         changed: every output on its channel exactly 14 cycles after its request rose
                 (c_k + 19) whatever its age 0..7, two channels at one edge
sdf_integ        changed: the request age (cycles waited) and the output boundary in the
                 cycle after c_k + 1 of every window's last bit
sdf_cmp          changed: the compare boundary in the cycle before every compare edge (compared
                 or not) and the over/under decisions after it
sdf_supervise    changed: the decode-error event one edge after the decoder's, only with EN 1
sdf_capture      changed: Manchester mode takes the decoder's bit (2-bit clock mode)
sdf_fifo         changed: up to eight samples at one edge in channel order, the i-th kept while
                 level + i < 16; memory writes at distinct addresses in order; presentation
                 from the write edge (the release 1.0 bound of 4 cycles tightened to 0); bursts
                 of eight at the worst-case rate with the sink ready 3 in 4 lose nothing
sdf_regs         changed: the register model of 1.1: next sets, PEND, commit at a boundary or a
                 stop, the second block, the new lock and range rules, MDERR and MDEC, DATA of
                 eight channels; directed staging, commit and read-back cases
===============  ===========================================================================

10. Proofs and twins of release 1.1
===================================

``make formal`` (``formal/sdf.mk``): each proof passes only with status PASS; each twin is the
same properties as concurrent SVA in a Verilator bench with random stimulus
(``tb/sdf/unit/formal_sva_<name>/``), which also shows that the properties' events happened.

==========  ========================================================  ======================
proof       what is proved                                            engine, twin
==========  ========================================================  ======================
sdf_comb    new: the comb schedule. Requests, snapshots, tags and     k-induction depth 20
            settings free within the sdf_integ contract (a request    with a lemma (yices);
            holds until served or dropped, its age counts its wait,   formal_sva_comb
            a channel's requests start 15 or more cycles apart):
            served only while pending, at most one a cycle, no
            request waits 8 cycles, and each channel's outputs are
            exactly its served requests with emit, 14 cycles after
            the request's start (c_k + 19), with FIRST: none lost,
            duplicated, moved or early
sdf_shadow  new: the staged live settings of sdf_regs. Per channel    k-induction with
            the offset and threshold sets in force follow a model     lemmas (bitwuzla);
            of the update rule of 5.5 and 6.5; they change only at a  formal_sva_shadow
            boundary, at a stop or by a write while the filter does
            not run, and only to the whole staged set (no mix of old
            and new values); PEND follows the model. Which writes
            are accepted is taken from the register bank's own error
            decision (the access rules are sdf_regs')
sdf_regs    updated to 1.1: the register model gains the second       k-induction with
            block, the staged sets, the new lock and range rules,     lemmas (bitwuzla);
            MDERR, MDEC and eight-channel DATA                        formal_sva_regs
sdf_fifo    updated to 1.1: eight write ports, the i-th offer kept    k-induction with
            while level + i < 16, the watched sample chosen among     lemmas (yices);
            the offers                                                formal_sva_fifo
sdf_cmp     unchanged (the hysteresis flags; the decisions are        formal_sva_cmp
            checked by the unit test and the top tests)
==========  ========================================================  ======================

