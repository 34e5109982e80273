==========================================
ubiety-spectra: test plan
==========================================

:Scope: ``usp_top`` end to end on both link masks (sections 1 to 8), the unit tests, proofs and mutants (section 9)
:Run: ``make top-tests`` (rules in ``tb/top/top.mk``, test list in ``tb/top/tests.txt``; random
      programs: ``tb/top/rand.mk``, ``tb/top/rand_tests.txt``)

.. contents::
   :depth: 2

1. Environment
==============

``tb_top`` (``tb/top/tb_top.sv``) instantiates ``usp_top`` and plain-module models, so that the
same bench runs in Verilator 5.052 and Icarus 13. Every check compares the design with a model
written from the specification or with the case files of ``model/usp_cases.py``; any mismatch
calls ``$fatal``. A test passes only with exit 0 and its ``TEST PASSED: <test> checks=<n>`` line.

=======================  ==================================================================
component                role
=======================  ==================================================================
``usp_axi_mem``          AXI4 slave over a 64 K word array. First-beat latency and per-beat
                         waits drawn from ``[+lat_min, +lat_max]`` and ``[+wait_min,
                         +wait_max]`` (fixed when min = max), random ARREADY, AWREADY, WREADY
                         (``+ready_pct``), random B latency, W accepted before or after AW.
                         Errors injected per burst number: SLVERR, DECERR, EXOKAY, RID or BID
                         not 0, RLAST missing, RLAST early with the rest of the burst sent anyway
                         (stray beats to the master) or with the burst ended there (no more
                         beats). Stray R beats while no read burst is outstanding (ARREADY held
                         low meanwhile). A W stall on a chosen write burst until a set cycle after
                         a chosen accepted tick, and a B delay on a chosen write burst. Places the
                         last R beat of a chosen frame fetch at exactly T + 256 or T + 257.
                         Checks the master side of section 10: attributes, alignment, 4 KB, burst
                         length, one outstanding burst per direction, VALID held and payload
                         stable, WSTRB, WLAST, and that the loader reads the image in order,
                         exactly once, without reading past it.
``usp_sensor``           Fills slot ``cfg_in_base + c * stride`` with frame k of channel c and
                         refills it only after the engine's fetch of it completed, so the k-th
                         fetch of channel c sees frame k mod F; stride 0 (all slots alias) too.
                         Checks that fetch n reads the slot of channel n mod C.
``usp_tick_gen``         Ticks on a grid of periods in ``[L, L + +period_extra]``, widths 1 to
                         ``+width_max``, with early ticks, extra edges and missing ticks.
``usp_interval_mon``     Independent tick acceptance model (section 9): an edge while ready and
                         outside T+1 .. T+L-1 is accepted and needs ``result_valid`` exactly at
                         T + L; any other ``result_valid`` fails; an edge inside a frame must set
                         ``status_overrun`` within 3 cycles, and the flag never rises without
                         one. ``status_busy`` and ``status_ready`` high inside every frame.
                         Prints interval min and max.
``usp_scoreboard``       Result n is channel n mod C, frame (n div C) mod F. Judges its fetch
                         (error beat, last beat after T + 256 or after the next accepted tick)
                         and checks ``result_frame_bad``, ``result_channel``, ``result_sat``
                         (flags.hex), sticky ``status_sat``, ``status_wr_err`` and
                         ``status_rd_fault`` (set by every stray R beat the memory sends). Each
                         result must be written exactly once, in order, to ``cfg_out_base + c *
                         stride`` with the expect.hex words, all zero when bad, unless its drain
                         request found one drain active and one queued (dropped: never written).
                         Drain model of sections 6.9 and 9: a drain still open at the tick that
                         gives its bank to frame n + 2 is late; each sample it writes is frame
                         n's or frame n + 2's value (zero if bad), and in the drain tests the
                         beats of frame n form a prefix, those of frame n + 2 the rest. A request
                         or a tick that meets a drain in its last beat or waiting only for its B,
                         where the specification leaves the outcome open, stops the test.
``tb_top_sva.sv``        Verilator only: binds ``usp_axi_chk`` to the ``usp_top`` pins,
                         ``usp_rot_chk`` to ``usp_rot`` and ``usp_top_inv_chk`` to the unit
                         wiring (section 4 below).
watchdog                 ``+max_cycles`` (default 3,000,000) and a timeout on every wait.
=======================  ==================================================================

Each run writes ``build/top/<mask>/<test>.dump``: one ``S channel frame bad words..`` line per
spectrum burst and one ``I n interval`` line per frame. ``top-cmp`` compares the trimmed and
full dumps of every test whose case loads under both masks, and the Icarus dump of
``dct_main`` with the Verilator one.

2. Tests
========

==============  ===============  ===========================================================
test            case             what it runs
==============  ===============  ===========================================================
dct_main        dct_main         8 channels, 72 frames, up to 16 cycles before the first beat
                                 and 8 waits per beat, ready 50 %, period L .. L+40; image at
                                 0x3F34 (loader bursts split at 4 KB); one tick during LOAD
dct_main_s2     dct_main         24 frames, stride 0x1040, image at 0x7FF0, ready 80 %
dct_minus1      dct_minus1       all-minus-one frames (X[0] = -32767), stride 0
dct_one_ch      dct_one_ch       1 channel, zero-wait bus, period exactly L
fir_main        fir_main         FIR (rotating 16-tap loop, RSZ 20), 56 frames, interval equal
                                 to case.txt's L in every frame, saturating frames:
                                 ``result_sat`` per frame and sticky ``status_sat``
dct_ticks       dct_main         period exactly L; ticks one cycle early (T+L-1), two early,
                                 L/2 early, an extra edge at L/3 and 2 cycles after a tick,
                                 two missing ticks: 6 dropped, overrun set and held, every
                                 interval L, channel order unbroken
dct_budget      dct_main         last beat of fetches 2 and 7 exactly at T + 256 (good), of
                                 fetches 4 and 8 at T + 257 (bad, zero, on time; next good)
dct_arm_tick    dct_main         tick in the first ARMED cycle T (the first status_ready
                                 cycle), slave at the slowest the read budget covers (ARREADY
                                 at once, 16 cycles before the first beat, 8 waits before
                                 every beat): no AR for the frame-0 fetch, the frame-1 AR by
                                 T+4 and its last beat by T+256; frame 0 bad and zero, the 16
                                 later frames good and bit-exact, interval L in every frame
dct_rd_err      dct_main         SLVERR, DECERR, EXOKAY, RID 1, RLAST early, RLAST missing on
                                 single fetches and SLVERR on the last beat of the next one:
                                 7 bad frames, all zero, neighbours good, schedule unchanged
dct_wr_err      dct_main         SLVERR, DECERR and BID 1 on spectrum writes: wr_err sticky,
                                 data and intervals unchanged
dct_load_err    dct_main         SLVERR on a random loader burst, DECERR on the header burst:
                                 LOAD_BUS index 0, no further loader burst or fetch, code held
                                 after enable falls and cleared by the next rise; clean reload
dct_reset       dct_main         reset asserted between edges in a loader burst, in a frame
                                 fetch burst mid-frame, in a spectrum write burst mid-frame
                                 (enable held high: IDLE re-enters CONFIG); all pins 0 during
                                 reset; full restart bit-exact
dct_enable      dct_main         enable falls mid-frame (frame finishes, spectrum written,
                                 STOPPING to IDLE, overrun held), tick in IDLE ignored; re-rise
                                 reloads, clears flags, frames restart at channel 0 frame 0;
                                 fall in ARMED; fall during LOAD (abort, no fetch); re-run
dct_fir_reload  dct_fir          two programs of different L in one simulation, checkers
                                 on: the DCT (2 channels, 9 frames, L 559), enable low until
                                 IDLE, the FIR image at 0x8F80 (3 channels, 9 frames, L 283,
                                 saturating frames), then the DCT again (4 frames); each
                                 load's spectra bit-exact against its own case files (the
                                 FIR's in ``load1/``) and every interval equal to the L of
                                 the program loaded
cfg_err         dct_main         cfg_channels 0, 9, 15; in_base + 0x20; out_base + 4; stride
                                 0x50; prog_base + 2 and + 1: CFG index 0 within 20 cycles, no
                                 bus read, ticks ignored, code held; then a good configuration
bad_link_last   bad_link_last    trimmed: LINK at the last instruction; full: loads and runs
bad_reg         bad_reg          REG at the model's index
bad_unit        bad_unit         UNIT at the model's index
bad_header      bad_header       HEADER, index 0
bad_end         bad_end          END at the model's index
bad_rot_last    bad_rot_last     ROT at index N-1 (the case itself is checked to say so), on
                                 both masks
rlast_enable    dct_main         early RLAST on fetch 3 ending the burst (no more beats): that
                                 frame bad, zero and on time, the next good; early RLAST on the
                                 frame-0 fetch with enable falling in ARMED while it is in
                                 flight: STOPPING reaches IDLE; a new enable loads and runs 8
                                 good frames; spectrum slots compared word by word
stray_beat      dct_main         1 to 3 stray R beats in frames 1, 4, 7, 10 (after the prefetch,
                                 before the next tick) and 2 in IDLE: ``status_rd_fault`` set
                                 and held, frames bit-exact, flag cleared by the next enable,
                                 4 more frames without it
late_drain      dct_main         W stall on drain 2 until 2 cycles after tick 4 (bus ready
                                 100 %), its B delayed by 60: late drain, ``status_wr_err`` set,
                                 nothing dropped, drain 2 written whole before frame 4's first
                                 store; slots compared word by word
drain_queue     dct_main         W stall on drain 2 until tick 4 + L + 100, its B delayed by 40,
                                 tick 5 missing: drain 2 late, result 4's request dropped (one
                                 active, one queued), drain 2 writes its pre-stall beats of
                                 frame 2 then frame 4's; ``status_wr_err`` set; frame 4's slot
                                 keeps its old contents (word by word)
==============  ===============  ===========================================================

The bad-image tests check, twice (enable re-rise included): the code and index that case.txt
gives for the mask under test, ``status_ready`` and ``status_busy`` low, no frame on ticks, no
bus read after the error, and the code held after enable falls.

Random programs. ``make rand-tests`` (part of ``make top-tests``) runs the cases of
``tb/top/rand_tests.txt``, each drawn from a fixed seed by ``model/usp_randcases.py`` with the
generator ``model/usp_randprog.py``: 33 programs that use only the links of the trimmed mask
(run on both builds, dumps compared byte for byte), 19 that use every link (all-ones build only)
and 13 illegal images (both builds), 65 cases and 111 runs in all; 12 of the trimmed-links
programs, 8 of the all-links ones and 6 of the illegal images draw a rotating register region
(``rot on`` in the list), and rnd_t33 and rnd_f19 fix RSZ at 31, the class no drawn case
reached.

* Legal programs. Loop layouts: none, one, two in sequence, nested to depth 2 (one or two inner
  loops, an inner loop right behind the outer LOOP and one ending one word before the outer
  end), counts 1, 2, random and 1,024, bodies from the minimum of 3 words, the last loop ending
  right before END; 262 to 4,500 executed instructions (L 270 to 4,508). Fields drawn in
  executed order against an abstract state that follows the reference model's rules (section
  4.4 latencies including moves at exactly 5 and 2 and a second move of an unmoved result,
  reads of written registers only, known operands and accumulators, coefficient reads below the
  count): every ALU op, LD and ST in IMM, PINC and PSET, LDI of extreme and random values, MAC
  START/ADD/SUB/HOLD chains, A x coefficient and A x B, pointer HOLD, INC and SET, captures with
  every shift 0..31, operands held with NONE, one FU moved through two write ports, all four
  read ports, with rotation a region of 1, 2..8, 9..30, 31 or 32 registers and random steps
  (base wraps included; read codes and write destinations chosen through the current base),
  random unused fields (read codes of unused ports, destinations of idle write
  ports, LD/ST immediate bits above the address, the LOOP and END words' other fields).
  Coefficient tables of 0, 1..40, random and 1,024 entries with extreme and random values;
  half of the programs use fewer saturating shifts, so that saturation depends on the frame.
  Every output address is stored in every frame (immediate stores before END fill the
  addresses some frame leaves out), only written registers are stored. The reference model
  then runs the case's frames and must report no program error.
* Runs. 1 to 8 channels, 4 to 10 frames in all, random frames (full-scale and small noise,
  extremes, impulses, zeros); bus with 16 cycles before the first beat, up to 8 waits per beat,
  random ready 25 to 100 %; tick period L to L + 0, 3, 40 or 200; image at a random word address
  below 0x10000 (loader bursts split at 4 KB), stride 0x40 .. 0x1040 (0 with one channel). A
  legal case passes when the bench passes (every spectrum word compared with the model,
  ``result_sat`` per frame and sticky ``status_sat`` as the model's), every tick was accepted,
  every result was good and written, and the interval of every frame equals the model's L.
* Illegal images: one field of one word of a legal trimmed-links program changed into REG,
  UNIT, LINK, OP, ROT (a step with RSZ 0, a step not below RSZ), WCONF, LOOP (a LOOP's end
  too short, past N - 2 or not before the enclosing loop's end, or a NOP word turned into a
  LOOP with its random end) or END (early, missing), accepted only when the packer's
  validation gives that code at that word on both builds.
  LINK names a link absent in the trimmed mask; the image fails with LINK on the trimmed build
  and, on the all-ones build, loads and runs against the model (the mutated program is checked
  free of program errors first).

3. Features and error cases
===========================

=========================================================  ===============================
specification item                                          tests
=========================================================  ===============================
DCT bit-exact (section 11), L static and <= 600             dct_main, dct_main_s2, dct_one_ch
DCT extreme input                                           dct_minus1
FIR bit-exact with saturation flag (sections 4.6, 11)       fir_main
round-robin channels, slots, stride 0 (section 10)          all frame tests, dct_minus1
result_valid at exactly T+L, one cycle (section 9)          every test (interval monitor)
tick at T+L accepted                                        dct_ticks, dct_one_ch, dct_enable
overrun: drop, sticky, schedule unchanged                   dct_ticks, dct_enable
missing ticks                                               dct_ticks
ticks ignored outside ARMED/RUN                             dct_main (LOAD), dct_enable
                                                            (IDLE), cfg_err and bad_* (ERROR)
read budget edge, T+256 good, T+257 bad                     dct_budget
fetch bus errors: RRESP, RID, RLAST                         dct_rd_err
read burst ends at an early RLAST (section 6.8); STOPPING    rlast_enable
ends after a burst the slave cut
stray R beats, sticky status_rd_fault (sections 3, 6.8)     stray_beat, dct_rd_err (the rest
                                                            of a burst after an early RLAST)
late drain, sticky status_wr_err (section 9)                late_drain, drain_queue
third drain request dropped (section 6.9)                   drain_queue
ROT (sections 4.10, 8)                                      bad_rot_last
bad frame reads zero, result zero, next frame good          dct_budget, dct_rd_err
spectrum write errors, sticky status_wr_err                 dct_wr_err
loader: in-order bursts, 4 KB split, exact image            every loading test
LOAD_BUS                                                    dct_load_err
HEADER, REG, UNIT, LINK, END, ROT (section 8)               bad_header, bad_reg, bad_unit,
                                                            bad_link_last, bad_end,
                                                            bad_rot_last
CFG                                                         cfg_err
error code held until the next enable rise                  dct_load_err, cfg_err, bad_*
enable fall in RUN, ARMED, LOAD; re-rise reload             dct_enable
sticky flags cleared on CONFIG                              dct_enable, dct_load_err
reset mid-load, mid-frame, mid-burst; outputs 0 in reset    dct_reset (all tests: power-up)
AXI master rules (section 10)                               every test (memory model; bound
                                                            checker in Verilator)
trimmed and full builds identical (section 4.9)             top-cmp on every common test,
                                                            rand-cmp on rnd_t*
ALU ops with flags, LD/ST modes, MAC SUB, A x B, pointer    rnd_t*, rnd_f* (A x B, ALU.B and
modes, shifts other than 15 and 20 (4.5, 4.6)               ADD/SUB/ADDS/SUBS: rnd_f* only)
latency edges of 4.4, operand hold, write-port fan-out      rnd_t*, rnd_f*
loops: counts 1 and 1,024, nesting, minimum body (4.8)      rnd_t*, rnd_f*
read ports 2 and 3, every link of the all-ones build        rnd_f*
OP, ROT, WCONF, LOOP at the top; REG, UNIT, END, LINK       rnd_bad_*
rotating register region: RSZ classes, steps (4.10)         rnd_t21..33, rnd_f11..19,
                                                            fir_main
=========================================================  ===============================

4. Bound invariants (Verilator only)
====================================

``usp_top_inv_chk``: a frame beat never written into the input compute bank; a fetch starts
into the fill bank; no ALU store into an output bank whose drain is active or queued; two enabled
write ports never name one register; ``seq_pc_d`` below the image's N while valid; legal
controller state; ``ctrl_seq_start`` to ``result_valid`` equal in every frame and equal to L - 1;
``result_valid`` one cycle. ``usp_axi_chk`` covers the AXI handshakes of section 10 (a read
burst ends at its first RLAST or its expected count; RVALID without a burst is allowed only in
the tests that send stray beats on purpose). ``usp_rot_chk`` on ``usp_rot``: with an instruction
in D the base lies in the region (0 with rotation off), the seven codes map as one permutation of
the region, static codes unchanged, base 0 after a frame start. ``usp_latency_chk`` on
``usp_ctrl``, the twin of the latency proof (section 9), with the case's L: ``result_valid``
exactly L cycles after each accepted tick and at no other time, RUN in T+1 .. T+L-1,
``status_overrun`` set by a tick dropped there and by nothing else, ARMED at T+L with enable
high; each run's log ends with its counts of results, dropped ticks and ticks taken at T+L.

They run only in the Verilator build because Icarus 13 supports ``bind`` and concurrent
assertions only in part; the Icarus build therefore leaves out ``tb_top_sva.sv`` (``USP_TB_SVA``
undefined) and relies on the checks in the plain-module models, which both simulators run.
With random power-up state, flops behind the reset synchronizer may see no reset edge and reset
only at the first clock edge, so the bound checkers are switched on just after it.

5. Cover points
===============

Each directed test fails unless its scenario really happened: a tick seen while loading
(dct_main), 6 dropped and ticks - 6 accepted ticks (dct_ticks), 4 placed fetches and 2 bad
frames (dct_budget), 7 bad frames (dct_rd_err), a B error seen and ``status_wr_err`` set
(dct_wr_err), at least one spectrum before the mid-frame reset (dct_reset), at least one
saturating FIR frame (fir_main), an overrun held in IDLE and cleared on re-enable (dct_enable),
and zero bad frames with a clean bus (frame tests); one cut fetch and 2 cut bursts in all
(rlast_enable); every stray beat sent taken and the flag set after each (stray_beat); exactly
1 late and 0 dropped drains with no sample of the later frame written (late_drain); 1 late and
1 dropped drain with at least one sample of the later frame written and one spectrum fewer than
results (drain_queue). The final summary line of each run gives the
good, bad and saturated result counts, dropped and ignored ticks and the interval range.

6. Checking the checks
======================

Each check was shown to fail on a scratch copy of the RTL with one deliberate fault: budget one
cycle longer (dct_budget), overrun never set (dct_ticks), RLAST not checked (dct_rd_err), one
spectrum bit flipped (dct_main), L one cycle longer (dct_main), write errors not sticky
(dct_wr_err), 9 channels accepted (cfg_err), wrong channel slot (dct_main, dct_one_ch), a result
pin not 0 in reset (dct_reset), error index off by one (bad_reg, bad_end); and with a wrong L and
N given to the bound invariants (both fire).

The random set was run on the all-ones build against eight such faults, one at a time; of its 36
runs there that load and run today (the rotating ones aside), these failed: MAC SUB accumulating
as ADD (20), MAC pointer SET leaving the pointer at imm instead of imm + 1 (25), read port 3
addressed with port 2's code (10), SATN never clamping (17), SUBS never clamping (2), ALU PSET
leaving the pointer at imm (26), the sequencer dropping the outer loop when an inner one ends
(12), a count-1,024 loop running 1,023 times (7).

The checks of the rotating region, the RLAST-ended bursts, stray beats and drains were shown to
fail the same way (one fault per scratch copy, both seeds for the unit tests, the trimmed build
at the top):

=================================================================  ==========================
fault                                                              caught by
=================================================================  ==========================
RRB stepped without ``seq_valid_d``; step beats the frame start;   rot
region end ``>`` for ``>=``; wrap compare ``>`` for ``>=`` (codes
and step); RRB 3 out of reset
the same bench without its own mapping and base comparisons:       rot (``usp_rot_chk``)
a static code flipped, no wrap, no region wrap of the base, a
step beating the frame start
a burst not ended by an early RLAST; no ``axrd_stray``; stray      axi_rd
beats written into the bank; a missing RLAST not an error;
``axrd_ldr_last`` only on the expected count
RSZ 33 accepted; bits 31:22 of word 1 ignored; ``ldr_rsz`` not     loader
cleared at a load start
rule ROT with ``>`` for ``>=``; ROT ahead of OP                    validate
``status_rd_fault`` not sticky; not cleared on CONFIG              ctrl
a burst not ended by an early RLAST (STOPPING never ends)          rlast_enable
no ``status_rd_fault``                                             stray_beat, dct_rd_err
stray beats written into the fill bank                             stray_beat
no ``status_wr_err`` for a late drain                              late_drain, drain_queue
a third drain request overwrites the queued one                    drain_queue
rule ROT never fires                                               bad_rot_last
region wrap compare ``>`` for ``>=`` in ``usp_rot``                fir_main (bound
                                                                   ``usp_rot_chk``)
result one cycle late                                              dct_main (bound
                                                                   ``usp_latency_chk``)
``status_overrun`` set by an accepted tick                         dct_ticks, dct_main (bound
                                                                   ``usp_latency_chk``)
=================================================================  ==========================

7. Not covered
==============

A drain request or a tick that meets a drain in its last W beat, or one waiting only for its B
response: whether that drain still counts as active (and the bank as busy) is left open by the
specification (section 6.9), so the scoreboard stops a test that would reach it and the drain
tests keep clear of it. The B delay of late_drain and drain_queue acts only where the outcome is
defined (it holds back the queued drain, one write burst outstanding). A slave that never sends
the remaining beats of a burst it has not ended (no RLAST, fewer than ARLEN + 1 beats) is not
run: the master must wait for them (section 6.8).

8. Coverage
===========

``make coverage`` (rules in ``tb/coverage.mk``) builds every unit test, the directed coverage
bench ``tb/unit/loader_abort`` and ``tb_top`` on both link masks with Verilator
``--coverage-line --coverage-user``, runs them with the seeds of ``make test`` (unit tests:
seeds 1 and 2; top tests: every line of ``tb/top/tests.txt`` with its own plusargs, on the
trimmed and the full build, and every run of ``tb/top/rand_tests.txt`` on its builds with the
plusargs and pass rule of ``tb/top/rand.mk``), merges the data with ``verilator_coverage --write`` into
``build/coverage/merged.dat``, annotates the sources into ``build/coverage/annotate/`` and runs
``tb/coverage_report.py``. The report lists line, branch and combined figures per RTL file and
in total, the uncovered points (``build/coverage/uncovered.txt``) and the cover points below.
The target fails when the line or the branch total is under 90 %, when a cover point of this
section is never hit or missing from the data, when a cover property is not listed here, when
an exclusion has no reason, no longer matches a point or matches a point that some test hits,
and when an input file (data of a run, exclusions, this plan, an RTL file) is missing.

Measure. Only ``rtl/*.v`` counts; the testbenches and checkers do not. Verilator 5.052 line
coverage gives two kinds of point: a *line* point per straight-line block of statements
(``block``, and every ``case`` item as its own point) and a *branch* point per arm of every
``if``/``else`` and every ``?:`` (``if``, ``elsif``, ``else``, ``cond_then``, ``cond_else``).
Together they are the lines and branches of the requirement. A point is identified by file,
line, column and arm; it is hit when any instance (both MACs, both coefficient memories), any
mask and any run hits it. ``usp_top.v`` holds only continuous assignments and has no points;
toggle and expression coverage are not measured.

Exclusions (``tb/coverage_exclusions.txt``, one per line: file, line or range, optional arm and
source anchor, reason): the constant functions of both crossbars, which the elaborator evaluates
and simulation never executes; and the loader's recovery from its unused state encodings.

Directed coverage bench. ``loader_abort`` aborts a load in each of the last four cycles before
``ldr_done`` (the last one in the cycle of the last memory write), in the done cycle and after
it, on images with no coefficients, MAC0 coefficients only, both lists and a missing END, with a
fixed bus (where the end cycle is known) and a random one; reset in the last cycles; each
followed by a clean load read back through the engine ports. No done or fail pulse may follow the
abort; an abort after the end leaves exactly one pulse.

Cover points (``tb/top/tb_top_cover.sv``, bound to ``usp_top`` in the Verilator build, counted as
``cover property`` with ``--coverage-user``; hit counts are in the report):

==================================  ============================================  ===============
cover point                         scenario                                      hit by
==================================  ============================================  ===============
``c_tick_in_load``                  tick edge while loading (ignored)             dct_main
``c_tick_dropped_in_run``           tick edge inside a frame (dropped)            dct_ticks
``c_tick_at_result``                tick edge in the cycle of result_valid        dct_ticks
``c_tick_in_idle``                  tick edge in IDLE (ignored)                   dct_enable
``c_tick_in_error``                 tick edge in ERROR (ignored)                  cfg_err, bad_*
``c_overrun_set``                   status_overrun rises                          dct_ticks
``c_budget_last_good``              last fetch beat in the last budget cycle      dct_budget
``c_budget_last_late``              last fetch beat one cycle after the budget    dct_budget
``c_fetch_err``                     an error beat in a frame fetch                dct_rd_err
``c_frame_r_slverr``                frame fetch beat with SLVERR                  dct_rd_err
``c_frame_r_decerr``                frame fetch beat with DECERR                  dct_rd_err
``c_frame_r_exokay``                frame fetch beat with EXOKAY                  dct_rd_err
``c_frame_r_rid``                   frame fetch beat with RID not 0               dct_rd_err
``c_frame_rlast_early``             RLAST before the 16th beat                    dct_rd_err
``c_frame_rlast_missing``           no RLAST on the 16th beat                     dct_rd_err
``c_result_bad``                    result_valid with result_frame_bad            dct_budget
``c_result_good``                   result_valid with a good frame                frame tests
``c_result_sat``                    result_valid with result_sat                  fir_main
``c_b_error``                       B response not OKAY or BID not 0              dct_wr_err
``c_wr_err_set``                    status_wr_err rises                           dct_wr_err
``c_load_4k_split``                 loader burst shortened at a 4 KB boundary     dct_main
``c_cfg_one_channel``               configuration with 1 channel                  dct_one_ch
``c_cfg_eight_channels``            configuration with 8 channels                 dct_main
``c_cfg_stride_zero``               configuration with stride 0                   dct_minus1
``c_err_cfg``                       ERROR with code CFG                           cfg_err
``c_err_header``                    ERROR with code HEADER                        bad_header
``c_err_load_bus``                  ERROR with code LOAD_BUS                      dct_load_err
``c_err_link``                      ERROR with code LINK                          bad_link_last
``c_err_reg``                       ERROR with code REG                           bad_reg
``c_err_unit``                      ERROR with code UNIT                          bad_unit
``c_err_end``                       ERROR with code END                           bad_end
``c_err_op``                        ERROR with code OP                            rnd_bad_op_*
``c_err_wconf``                     ERROR with code WCONF                         rnd_bad_wconf_*
``c_err_loop``                      ERROR with code LOOP                          rnd_bad_loop_*
``c_err_rot``                       ERROR with code ROT                           bad_rot_last, rnd_bad_rot_*
``c_err_held_after_fall``           error code held in IDLE after enable fell     cfg_err, bad_*
``c_stop_from_run``                 enable low ends a frame into STOPPING         dct_enable
``c_stop_from_armed``               enable low in ARMED                           dct_enable
``c_stop_from_load``                enable low during LOAD (abort)                dct_enable
``c_stopping_to_idle``              STOPPING drains to IDLE                       dct_enable
``c_error_to_idle``                 ERROR left on enable low                      cfg_err, bad_*
``c_overrun_held_in_idle``          overrun still set in IDLE                     dct_enable
``c_sticky_cleared_on_config``      overrun cleared on entering CONFIG            dct_enable
``c_stray_beat``                    axrd_stray pulse                              stray_beat, dct_rd_err
``c_rd_fault_set``                  status_rd_fault rises                         stray_beat, dct_rd_err
``c_rd_fault_cleared_on_config``    status_rd_fault cleared on entering CONFIG    stray_beat
``c_late_drain``                    frame start with its output bank draining     late_drain, drain_queue
``c_drain_third``                   drain request with both banks draining        drain_queue
``c_reset_in_load``                 reset while loading                           dct_reset
``c_reset_in_run``                  reset inside a frame                          dct_reset
``c_reset_in_write_burst``          reset with a spectrum write burst on W        dct_reset
``c_isa_alu_add``                   ALU ADD in D                                  rnd_f*
``c_isa_alu_sub``                   ALU SUB in D                                  rnd_f*
``c_isa_alu_adds``                  ALU ADDS in D                                 rnd_f*
``c_isa_alu_subs``                  ALU SUBS in D                                 rnd_f*
``c_isa_alu_sra``                   ALU SRA in D                                  rnd_t*, rnd_f*
``c_isa_alu_sls``                   ALU SLS in D                                  rnd_t*, rnd_f*
``c_isa_alu_satn``                  ALU SATN in D                                 rnd_t*, rnd_f*
``c_isa_alu_mov``                   ALU MOV in D                                  rnd_t*, rnd_f*
``c_isa_alu_ldi``                   ALU LDI in D                                  rnd_t*, rnd_f*
``c_isa_alu_sat_adds``              alu_sat_q raised by ADDS                      rnd_f*
``c_isa_alu_sat_subs``              alu_sat_q raised by SUBS                      rnd_f*
``c_isa_alu_sat_sls``               alu_sat_q raised by SLS                       rnd_t*, rnd_f*
``c_isa_alu_sat_satn``              alu_sat_q raised by SATN                      rnd_t*, rnd_f*
``c_isa_ld_imm``                    LD with IMM addressing                        rnd_t*, rnd_f*
``c_isa_ld_pinc``                   LD with PINC                                  rnd_t*, rnd_f*
``c_isa_ld_pset``                   LD with PSET                                  rnd_t*, rnd_f*
``c_isa_st_imm``                    ST with IMM                                   rnd_t*, rnd_f*
``c_isa_st_pinc``                   ST with PINC                                  rnd_t*, rnd_f*
``c_isa_st_pset``                   ST with PSET                                  rnd_t*, rnd_f*
``c_isa_mac0_sub``                  MAC0 accumulate SUB                           rnd_t*, rnd_f*
``c_isa_mac1_sub``                  MAC1 accumulate SUB                           rnd_t*, rnd_f*
``c_isa_mac0_src_b``                MAC0 product A x B                            rnd_f*
``c_isa_mac1_src_b``                MAC1 product A x B                            rnd_f*
``c_isa_mac0_ptr_hold``             MAC0 coefficient read, pointer HOLD           rnd_t*, rnd_f*
``c_isa_mac0_ptr_inc``              MAC0 coefficient read, pointer INC            rnd_t*, rnd_f*
``c_isa_mac0_ptr_set``              MAC0 coefficient read, pointer SET            rnd_t*, rnd_f*
``c_isa_mac1_ptr_hold``             MAC1 coefficient read, pointer HOLD           rnd_t*, rnd_f*
``c_isa_mac1_ptr_inc``              MAC1 coefficient read, pointer INC            rnd_t*, rnd_f*
``c_isa_mac1_ptr_set``              MAC1 coefficient read, pointer SET            rnd_t*, rnd_f*
``c_isa_cap_shift_other``           capture with a shift other than 15 and 20     rnd_t*, rnd_f*
``c_isa_cap_shift_0``               capture with shift 0                          rnd_t*, rnd_f*
``c_isa_cap_shift_31``              capture with shift 31                         rnd_t*, rnd_f*
``c_isa_mac0_sat``                  mac_sat_q of MAC0                             rnd_t*, rnd_f*
``c_isa_mac1_sat``                  mac_sat_q of MAC1                             rnd_t*, rnd_f*
``c_isa_loop_count1``               LOOP with count 1 in D                        rnd_t*, rnd_f*
``c_isa_loop_count1024``            LOOP with count 1,024 in D                    rnd_t*, rnd_f*
``c_isa_loop_min_body``             LOOP with the minimum body (end = a + 3)      rnd_t*, rnd_f*
``c_isa_loop_nested``               LOOP in D inside an active loop               rnd_t*, rnd_f*
``c_isa_loop_nested_at_end``        inner loop ending one word before the outer   rnd_t*, rnd_f*
``c_isa_rd_port0``                  an FU input fed by read port 0                every frame test
``c_isa_rd_port1``                  an FU input fed by read port 1                every frame test
``c_isa_rd_port2``                  an FU input fed by read port 2                rnd_t*, rnd_f*
``c_isa_rd_port3``                  an FU input fed by read port 3                rnd_f*
``c_isa_move_fanout``               one FU output moved by two write ports        rnd_f*
``c_link_m0a_p0``                   read link 0: MAC0.A from read port 0          rnd_t*, rnd_f*
``c_link_m0a_p1``                   read link 1: MAC0.A from read port 1          rnd_f*
``c_link_m0a_p2``                   read link 2: MAC0.A from read port 2          rnd_f*
``c_link_m0a_p3``                   read link 3: MAC0.A from read port 3          rnd_f*
``c_link_m0b_p0``                   read link 4: MAC0.B from read port 0          rnd_f*
``c_link_m0b_p1``                   read link 5: MAC0.B from read port 1          rnd_f*
``c_link_m0b_p2``                   read link 6: MAC0.B from read port 2          rnd_f*
``c_link_m0b_p3``                   read link 7: MAC0.B from read port 3          rnd_f*
``c_link_m1a_p0``                   read link 8: MAC1.A from read port 0          rnd_t*, rnd_f*
``c_link_m1a_p1``                   read link 9: MAC1.A from read port 1          rnd_f*
``c_link_m1a_p2``                   read link 10: MAC1.A from read port 2         rnd_t*, rnd_f*
``c_link_m1a_p3``                   read link 11: MAC1.A from read port 3         rnd_f*
``c_link_m1b_p0``                   read link 12: MAC1.B from read port 0         rnd_f*
``c_link_m1b_p1``                   read link 13: MAC1.B from read port 1         rnd_f*
``c_link_m1b_p2``                   read link 14: MAC1.B from read port 2         rnd_f*
``c_link_m1b_p3``                   read link 15: MAC1.B from read port 3         rnd_f*
``c_link_alua_p0``                  read link 16: ALU.A from read port 0          rnd_f*
``c_link_alua_p1``                  read link 17: ALU.A from read port 1          rnd_t*, rnd_f*
``c_link_alua_p2``                  read link 18: ALU.A from read port 2          rnd_f*
``c_link_alua_p3``                  read link 19: ALU.A from read port 3          rnd_f*
``c_link_alub_p0``                  read link 20: ALU.B from read port 0          rnd_f*
``c_link_alub_p1``                  read link 21: ALU.B from read port 1          rnd_f*
``c_link_alub_p2``                  read link 22: ALU.B from read port 2          rnd_f*
``c_link_alub_p3``                  read link 23: ALU.B from read port 3          rnd_f*
``c_link_w0_mac0``                  write link 24: write port 0 from MAC0         rnd_t*, rnd_f*
``c_link_w0_mac1``                  write link 25: write port 0 from MAC1         rnd_f*
``c_link_w0_alu``                   write link 26: write port 0 from ALU          rnd_f*
``c_link_w1_mac0``                  write link 27: write port 1 from MAC0         rnd_f*
``c_link_w1_mac1``                  write link 28: write port 1 from MAC1         rnd_t*, rnd_f*
``c_link_w1_alu``                   write link 29: write port 1 from ALU          rnd_f*
``c_link_w2_mac0``                  write link 30: write port 2 from MAC0         rnd_f*
``c_link_w2_mac1``                  write link 31: write port 2 from MAC1         rnd_f*
``c_link_w2_alu``                   write link 32: write port 2 from ALU          rnd_t*, rnd_f*
``c_rot_step``                      a non-zero rot.step applied in D              rnd_t21..33, rnd_f11, rnd_f13..19, fir_main
``c_rot_base_wrap``                 a step with RRB + step >= RSZ (base wraps)    rnd_t21..24, rnd_t26..33, rnd_f11, rnd_f13..15, rnd_f17..19, fir_main
``c_rot_rd_wrap``                   a read port in use names q < RSZ with         rnd_t21, rnd_t22, rnd_t25..33, rnd_f11, rnd_f13..19, fir_main
                                    q + RRB >= RSZ (the name wraps to r0 up)
``c_rot_wr_moved``                  a write port enabled with a destination       rnd_t22, rnd_t23, rnd_t25..33, rnd_f11, rnd_f13..19, fir_main
                                    q < RSZ while RRB != 0
``c_rot_rsz_off``                   RSZ 0, a register code in use                 rnd_t01..20, rnd_f01..10, DCT tests
``c_rot_rsz_1``                     RSZ 1, code 0 in use                          rnd_f12
``c_rot_rsz_small``                 RSZ 2..8, a region code in use                rnd_t21, rnd_t23, rnd_t27, rnd_t31, rnd_f14
``c_rot_rsz_mid``                   RSZ 9..30, a region code in use               rnd_t22, rnd_t28..30, rnd_t32, rnd_f11, rnd_f13, rnd_f15, fir_main
``c_rot_rsz_31``                    RSZ 31, a region code in use                  rnd_t33, rnd_f19
``c_rot_rsz_32``                    RSZ 32 (every register rotates), code in use  rnd_t25, rnd_t26, rnd_f16..18
==================================  ============================================  ===============

The ``c_isa_*``, ``c_link_*`` and ``c_rot_*`` points watch the word in D (``seq_valid_d``), the crossbar
enables and the FU flags, so they count what the engine executed. The coefficient write path and
the loader's abort paths are covered by the unit tests (``validate``, ``loader``,
``loader_abort``) rather than at the top.

9. Unit tests, proofs and mutants
=================================

``make test`` also runs one Verilator unit test per unit (``tb/unit/<name>/``, seeds 1 and 2,
random initial state, bound checker of the unit compiled in). Each compares the unit with a
model written in the bench from the specification, or, for the validator, with the vectors of
``model/usp_image.py``.

==============  ======================  ======================================================
test            unit                    what it checks
==============  ======================  ======================================================
rf              usp_rf                  every register through every port, old value on a
                                        same-cycle read, random traffic
rot             usp_rot                 mapping model of section 4.10: every code through
                                        every slot at every base for RSZ 0, 1, 2, 3, 5, 8, 16,
                                        17, 20, 24, 31, 32 and a random size; base wrap by
                                        large steps; steps ignored without seq_valid_d; the
                                        step seen from the next instruction on; frame start
                                        over a step; 60,000 random cycles with size changes;
                                        reset in operation; checker ``usp_rot_chk``
xbar            usp_xbar_rd, _wr        trimmed, all-ones and two random masks: every present
                                        link carries data, absent links and NONE keep the
                                        enable low
mac             usp_mac                 products at the extremes, 512 same-sign and 1,024
                                        mixed-sign full-scale products, modulo-2^40 wrap,
                                        every shift, saturation and flag, pointer modes
alu, alu_mut    usp_alu                 every op over boundary operands, every shift, SATN
                                        limits, LD/ST addressing and pointer wrap, reset
seq             usp_seq                 loops at minimum body, counts 1 and 1,024, nesting,
                                        END timing, 300 random legal programs, resets
mem             usp_sram_sp, imem,      read latency, hold, write priority
                coef_mem
banks           usp_ibank, usp_obank    beat layout, zero flag, both banks
axi_rd,         usp_axi_rd              loader bursts with throttle, fetches, every error kind,
axi_rd_mut                              close and late beats, reset mid-burst; early RLAST at
                                        every beat of loader and fetch bursts (error, burst
                                        ends, next burst at once), no RLAST on the last beat,
                                        stray beats while idle and after a fetch is done
                                        (accepted, one axrd_stray pulse each, bank and flags
                                        unchanged), the rest of a cut burst sent anyway; no AR
                                        for a fetch closed before its AR nor for a start with
                                        a close in its cycle, slot free or busy (old burst
                                        drains), a start with the slot free has its AR in the
                                        next cycle; AXI checker bound
axi_wr          usp_axi_wr              drains, queue of one, dropped third request, B errors
validate        usp_validate            the model's vectors (with RSZ) under both masks,
                                        priority order, rule ROT at every RSZ 0..32
loader,         usp_loader              images with every header, instruction and bus fault,
loader_abort                            4 KB splits, coefficient counts 0..1,024, aborts; RSZ
                                        0, 1, 17, 20, 32 and random load and ldr_rsz holds it
                                        from done to the next start; RSZ 33..63 and bits 31:22
                                        give HEADER; ROT at first, middle and last word
ctrl            usp_ctrl                every edge of the timeline of section 9 cycle by cycle;
                                        axrd_stray in every state sets status_rd_fault, held
                                        in IDLE, cleared on leaving IDLE for CONFIG; a tick in
                                        the first ARMED cycle closes the frame-0 fetch with its
                                        start (frame 0 bad, frame-1 start in the next cycle);
                                        checker ``usp_ctrl_chk`` bound
rst_sync        usp_rst_sync            asynchronous assert, release after two edges
==============  ======================  ======================================================

``make formal`` proves 31 control properties with SymbiYosys (``formal/*.sby``), each a full
proof (a failed or undecided one fails the target), and runs their concurrent-SVA twins in
Verilator: the unit twins in ``tb/unit/formal_sva_<unit>/``, the latency twin in every
top-level Verilator run (``make top-tests``).

==============  ================================  ==================  ==============================
proof           properties                        engine              concurrent-SVA twin
==============  ================================  ==================  ==============================
axi_rd          P1..P7 AR hold, one burst,        abc pdr             ``formal_sva_axi_rd``
                ARLEN, 4 KB, RREADY while idle,
                no AR after a close (a start
                with a close in its cycle
                included), AR in the cycle after
                a start with the slot free
axi_wr          P1..P5 AW and W hold, WLAST, one  abc pdr             ``formal_sva_axi_wr``
                burst, WSTRB
ctrl            C1..C6 tick accept, result        abc pdr             ``formal_sva_ctrl``
                pulse, fill bank, state codes,
                no start while busy, an accepted
                tick closes the open fetch in
                its cycle (the frame-0 start
                cycle included)
seq             S1..S3 IR zero, END valid, valid  abc pdr             ``formal_sva_seq``
                while busy
seq_stack       S4 loop stack room, programs of   smtbmc yices,       ``formal_sva_seq``
                up to 24 instructions (cover      k-induction with
                task seq_stack_cover)             lemmas
loader          L1..L5 done/fail, writes while    abc pdr             ``formal_sva_loader``
                loading, one request, hold, 4 KB
latency,        F1 result_valid exactly at T+L    smtbmc bitwuzla,    ``usp_latency_chk``
latency_body,   and only then; F2 RUN in T+1 ..   k-induction with    (``tb/top/tb_latency_sva.sv``)
latency_b16,    T+L-1 (no tick accepted); F3 a    lemmas              bound to usp_ctrl with the
latency_b32     tick there sets                                       case's L, in every top-level
                ``status_overrun`` and nothing                        Verilator run
                else does; F4 ARMED at T+L
                (cover task latency_cover)
==============  ================================  ==================  ==============================

The latency proof runs the real ``usp_ctrl`` and ``usp_seq`` over an instruction memory that
holds a symbolic program the loader accepts: N instructions, N any of 1..512, END at N-1, no
loop or one LOOP at any address, so L = N + (count - 1) x body + 8. ``latency`` takes any count
1..1,024 with bodies of 3..7 instructions, ``latency_body`` counts 1..8 with bodies of 3..509,
``latency_b16`` and ``latency_b32`` any count with a body of 16 or 32 (the loops of the FIR and
DCT programs); the words at N and above are free. The loader, both AXI masters and the datapath flags are free inputs
of the controller, so every slave behaviour (ready, latency, response, RLAST, stray beats) is
included; reset, ``enable`` and ``frame_tick`` are free too. Nested loops, and counts or bodies
outside these ranges, are left to simulation. Faults planted on copies (result one cycle late,
one extra loop iteration, overrun set by an accepted tick) fail the proof; the first and the
third also fail the twin, in ``dct_main`` and ``dct_ticks``.

``make mutants`` applies the 30 deliberate one-line faults of ``tests/mutants/mutants.tsv`` to
copies and runs each against the test named in the table.

Release checks on the flow's synthesized netlist of ``usp_top`` (``tb/gl/``, Icarus 13 with the
IHP SG13G2 cell models without timing and the project's models of the two SRAM macros; not part
of CI):

==============  ================================================================================
target          what it checks
==============  ================================================================================
gl-test         ``tb_top`` scenario ``dct_main`` with 6 ticks on the netlist, every spectrum
                bit-exact against the model's case files, interval equal to L
gl-xreset       from unknown state, reset held 6 cycles: every result, status and AXI handshake
                output and every AXI address, length and control field 0 or 1 (no X, no Z) in
                every cycle from the second reset cycle to 48 cycles after release, enable low
==============  ================================================================================

Both fail on a planted netlist fault (a removed reset on ARVALID fails gl-xreset, a crossed
write-data bit fails gl-test).

10. Sigma-delta front end unit tests
====================================

``make unit-tests`` also runs one Verilator bench per unit of the sigma-delta front end
(``tb/sdf/unit/<unit>/``, rules in ``tb/sdf/unit/units.mk``, ``make unit-sdf_<unit>`` for one):
seeds 1 and 2, random initial state, assertions on, a cycle watchdog, reset in operation. Each
bench compares the unit every cycle with a reference written in the bench from the sigma-delta
front end specification (section numbers below are that document's); the boxcar reference of
``tb/sdf/unit/sdf_unit_ref.svh`` convolves the bits directly with ``h_N`` built by repeated
convolution. The benches bind no checkers: the bound checkers of the front end belong to its
top-level bench.

The table below describes the release 1.0 benches. For release 1.1 the benches of the changed
units (comb, integ, cmp, supervise, capture, fifo, regs) and the new ``sdf_mdec`` and ``sdf_evf``
benches are described in the sigma-delta front end test plan, section 9, which holds where the
two differ.

===============  ===================  ==========================================================
test             unit                 reference and what it checks
===============  ===================  ==========================================================
sdf_rst_sync     sdf_rst_sync         asynchronous assert without a clock edge, release after
                                      exactly two edges, no glitch; reset edges and pulses at
                                      random points of the period (10.1)
sdf_sync         sdf_sync             widths 17 and 1: each output the input sampled two edges
                                      earlier, 0 in reset and for two edges after release,
                                      changes only at an edge; inputs and reset moving at random
                                      points of the period, glitches shorter than a cycle (4)
sdf_clkgen       sdf_clkgen           edge-by-edge divider reference: rise at e, fall at e + H,
                                      next rise at e + 2H with H taken per period, MCLK_EN on at
                                      w rises at w + 1, off finishes the period, on again before
                                      its end runs on; strobe at e + SDLY + 2, none for SDLY >=
                                      2H; ratios 4 and 130 measured directly; MCLK_DIV changed
                                      mid-period (4.1)
sdf_capture      sdf_capture          internal strobe and external edge detection on both
                                      polarities, bit of one edge earlier, EN gating, first
                                      edge after enable, bit held between captures; modulator
                                      clocks faster than the specification allows (4, 10.3)
sdf_integ        sdf_integ            snapshot = I_N at the last bit modulo 2^33, from the direct
                                      convolution (N-fold running sum of raw); request at c_k +
                                      5 with newest, fresh, emit and first, held until the ack
                                      (random delays 0..7); start, waiting for sync and clearing
                                      SYNC_EN, sync restart swept -3..6 edges around a window's
                                      last bit, stop swept 0..14 edges after it (c_k <= w - 12
                                      delivered, >= w - 4 not); sinc4 R = 256 full scale (5.1
                                      to 5.4, 10.4)
sdf_comb         sdf_comb             eight generators with their own bitstreams: every output
                                      sat16(floor((raw - DF_OFS) / 2^SHIFT)) with raw from the
                                      direct convolution, so combs, history, fresh start and the
                                      +2^32 fix-up are checked; comb_ack exactly at slot =
                                      channel, slot 0 after reset; comb_valid_q at a + 7;
                                      no output for emit = 0; ORD, OFS, SHIFT of the service
                                      cycle; back to back requests (one output per cycle);
                                      offsets and shifts at their ends (5.2, 5.4, 10.5)
sdf_cmp          sdf_cmp              direct convolution with h_Nc and a reference of the HI
                                      and LO hysteresis state machines, flags at c_k + 7, first
                                      compared output m = Nc - 1, flags 0 from the first edge
                                      without run; +-32768 with the fix-up, HYST 65535 (18-bit
                                      arithmetic), inverted thresholds, modulator bitstreams
                                      (6)
sdf_supervise    sdf_supervise        LOSS at c + T + 1 and cleared at c' + 1, from the EN edge
                                      too; STUCK = run since EN >= N, the run saturating at
                                      255 (600 equal bits with N = 255); T = 1, 65535; N = 1;
                                      settings 0 off; captures two cycles apart (7)
sdf_fifo         sdf_fifo,            queue model: drop at 16 held even when the head leaves,
                 sdf_fifo_mem         fifo_drop_q pulse, GAP on the channel's next written
                                      sample, order, payload, level, valid and payload held
                                      until ready, a held sample presented within 4 cycles;
                                      memory writes are accepted words in order (word layout);
                                      0.5 samples per cycle with a sink ready 3 cycles in 4
                                      loses none; the storage alone: write at the edge,
                                      combinational read (8, 10.8)
sdf_regs         sdf_regs             register model typed from the tables: every reset value,
                                      RW, RW* (locked while EN = 1), RO, W1C, W, reserved bits,
                                      PSTRB merging and range checks on the merged word, every
                                      PSLVERR case with no state change, PRDATA and PSLVERR at
                                      the end of setup (PRDATA 0 for writes), PREADY 1; sticky
                                      status on rises and drop pulses, set at the clearing edge
                                      stays set, DATA, sync pulse (SW_SYNC, pin edge), IRQ_SUM,
                                      sdf_irq one edge behind, every regs_* output; random
                                      legal and illegal traffic, back to back and with idle
                                      bus noise, read strobes not 0, reset mid-transfer (9,
                                      10.9)
===============  ===================  ==========================================================

Each bench was run against copies of the RTL with planted one-line faults, at least two per
unit (41 in all, none committed); every one made its bench fail.
