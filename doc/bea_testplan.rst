=================================================
ubiety-spectra: band-energy alarm test plan
=================================================

:Scope: ``bea_top`` and its units against the band-energy alarm specification; the system
        test of the engine with the alarm on its write channels; the model's own tests
:Run: ``make bea-tests`` (rules in ``tb/bea/bea.mk`` and ``tb/sys/sys.mk``, part of
      ``make test``), ``make bea-model-test`` (part of ``make model-test``),
      ``make coverage-bea`` (part of ``make coverage``), the ``bea_`` proofs and twins of
      ``make formal`` (``formal/bea.mk``), the ``BC``/``BD`` rows of ``make mutants``

.. contents::
   :depth: 2

1. Environment
==============

The model and every test were written from the specification; nothing in them is taken from
the RTL but port and instance names.

=======================  ==================================================================
component                role
=======================  ==================================================================
``model/bea/``           Edge-exact model (``bea_model.py``): stream framing, tap bookkeeping,
                         band energies in exact integers, average, max-hold, MAXCLR timing,
                         level table, PRIMED, EN clears, decision edges D = X + 9 (stream) and
                         X + 10 (tap), sticky status, counters, ``bea_irq``, ``bea_in_ready``
                         and every register read and PSLVERR. ``bea_math.py`` holds the
                         arithmetic; numpy int64 sums of squares are its independent check.
                         ``bea_cases.py`` writes the operation lists of the top tests,
                         ``bea_sys_cases.py`` the alarm settings of the system tests,
                         ``bea_check.py`` judges a run record.
``bea_tb_src``           Bin-stream source: spectra in index order or with their own index
                         list, channel changes inside a spectrum, bad flags, random gaps
                         (``src_gap_pct``), payload held while ``bea_in_ready`` is low.
``bea_tb_axiw``          AXI write-channel driver playing both the engine's master and the
                         memory slave (the tap is passive): 16-beat INCR bursts at
                         ``TAP_BASE + c * TAP_STRIDE``, one outstanding, W one or more cycles
                         after AWVALID; random AW/W/B ready, W gaps, B latency, error responses;
                         bad AW fields, WSTRB and WLAST faults, B before WLAST, overlapping AW
                         (before the B or in the cycle of the B handshake), stray B; bursts cut as by a reset of the engine and its memory (AW and
                         0..16 W beats, or AWVALID dropped before AWREADY, then no beat and no
                         B; the tap checker's AW hold rule is off around such a drop).
``bea_tb_axmon``         Records what the tap sees: burst opens, W beats, B handshakes.
``bea_tb_apb``           APB4 master, idle or back-to-back transfers, random PPROT, access phase
                         held until PREADY (the slave has one wait state); records every
                         transfer for the scoreboard.
``bea_tb_wdog``          Cycle watchdog (``+max_cycles``): a hung run fails.
bound checkers           ``bea_apb_chk`` (one wait state: PREADY 1 only in the second access
                         cycle; PRDATA/PSLVERR 0 outside it and in reset; master rules), ``bea_stream_chk`` (payload held,
                         ``bea_in_ready`` exactly the cycle after a tap B), ``bea_tap_chk``
                         (every taken beat a token the cycle after, close, bad and ok flags,
                         event flags against ``bea_tap_ref``, the specification's tap
                         bookkeeping; a B with no open since the last B stray, an overlap with
                         no B in its cycle closing the tracked burst it abandons with ok 0 at
                         o + 1, every open with no answering B tracked; AW/W/B payloads held),
                         ``bea_core_chk`` (never two frame results in one cycle, their fields
                         0 unless valid, as the OR merge needs). Verilator only.
reset                    Power-on from random state (``--x-assign unique --x-initial
                         unique``, ``+verilator+rand+reset+2``); reset asserted between edges
                         in operation, outputs 0 in reset.
=======================  ==================================================================

Icarus 13 runs the plain bench (no bound checkers) of ``thr_edges`` and ``stream_bad``; its
records equal the Verilator ones byte for byte (``bea-top-cmp``), since every random number of
the bench is drawn from its own xorshift generator.

2. Top-level tests (``tb/bea/top/tests.txt``)
=============================================

Every run: every decision strobe (edge, channel, bad), every edge of ``bea_warn``,
``bea_alarm``, ``bea_irq`` and ``bea_in_ready``, every PRDATA and PSLVERR compared with the
model; the decision latency measured on the design for every processed spectrum (figure
``latency_in``, ``latency_tap``) and required to be 9 and 10 edges.

=============  ===============================================================================
test           what it shows (figures required by the list)
=============  ===============================================================================
thr_edges      V exactly at 16 x SET and 16 x CLR and one under and over, warning and alarm,
               four channels (thr_at, thr_below, rises); also under Icarus
debounce       runs of N_SET = 4 and N_CLR = 3 broken one frame short, bad spectra (bad flag,
               protocol error, SLVERR, short WSTRB) inside runs neither counting nor breaking
               them; stream and tap channels side by side
overlap        eight overlapping bands per channel (full, halves, single bin, empty LO > HI,
               wide), shifts 0..7, max-hold and MAXCLR
full_scale     -32768 in every bin: E = 2^35 = 16 x 2^31 exactly at the threshold, HI words,
               slots wrapping past 2^32; stream and tap
tap_b2b        twelve rounds of back-to-back 16-beat bursts of all eight channels, every
               ready high, B at once: 16 W beats on consecutive edges (w_run = 16), every
               burst decided with exact energies
tap_bad        every bad-burst rule of section 4.4, not at the slot start, outside, overlap,
               stray B, SRC and TAP_EN dropping bursts, TAP_CNT clear
tap_cut        a drain cut by a reset of the engine and its memory, the alarm running on: a
               burst with five W beats and no B, then sixteen bursts of all channels across
               TAP_EN, SRC and EN toggles, each decided 10 edges after its B (the first is an
               overlap that abandons the cut burst and is decided bad: TAP_CNT.OVERLAP 1,
               STATUS.OVERLAP; the other fifteen good); cuts abandoned by a burst outside
               every slot and cuts after cuts, each followed by good bursts with exact
               ENERGY, AVG and MAX (none of the cut's sums); then cuts after 0..16 beats
               and before the AW handshake among good bursts, some followed by an outside
               burst, AWs opening in the cycle of a B (overlaps not tracked), random bus
               timing, W beats with the AW, TAP_EN off over a cut, reads (lat_tap_n,
               decisions, overlap, abandoned: tracked bursts ended by an overlap, outside);
               also under Icarus
stream_bad     index errors, no last, early last, last at position 0 and 34, channel change
               inside a spectrum, bad flag, EN and SRC dropping spectra; also under Icarus
apb            outside the map, misaligned, read-only, locked, out-of-range writes, strobes,
               W1C racing status sets, RC counters, IRQ_EN and ``bea_irq``, MAXCLR
reset_mid      reset in operation during stream spectra, tap bursts and APB traffic (four
               times), thresholds kept, settings back at reset values
rand1..rand4   random settings, spectra, sources, timing, illegal traffic, MAXCLR, EN
               toggles between epochs, resets (rand4 stream only)
=============  ===============================================================================

3. System tests (``tb/sys/tests.txt``)
======================================

``tb_sys``: ``usp_top`` (trimmed build) loads and runs ``dct.prog`` or ``fir.prog`` over the
engine's memory, sensor, tick and interval models (``tb/top``), eight channels; ``bea_top``
watches the engine's AW, W and B through its tap (``TAP_BASE`` = ``cfg_out_base``,
``TAP_STRIDE`` = ``cfg_frame_stride``). Thresholds come from the engine model's spectra
(``expect.hex``) so that warnings and alarms set and clear. The memory answers three spectrum
writes of each engine run with SLVERR or DECERR (its write count restarts with its reset): their
spectra must be bad. The scoreboard checks each engine
write against the engine model's spectrum of that frame, then the alarm against the model run
on those spectra.

=============  ====================================================================
test           figures
=============  ====================================================================
sys_dct        32 frames, 32 tap decisions at X + 10, 3 bad, warnings and alarms rise
sys_fir        the same with the FIR program
sys_eng_reset  the DCT program; after W beat 5 of drain 12 the engine, its memory,
               sensor and interval monitor are reset (the alarm is not), the engine is
               enabled again, reloads and runs 32 frames from frame 0: the cut drain is
               never decided, every answered write is (B + 10, its channel, bad when
               BRESP is not OKAY or when it is the overlap that abandons the cut drain),
               43 in all, 32 after the reset; one overlap, one abandoned burst
=============  ====================================================================

4. Unit tests (``tb/bea/unit/<unit>/``, seeds 1 and 2)
======================================================

==============  =============================================================================
unit            reference and stimulus
==============  =============================================================================
bea_rst_sync    asynchronous assert, release at the second edge, random phases
bea_ram         array model, decoded write selects of any pattern, row port (one select
                per column, OR over rows, 0 without a select) and word port
bea_in          framing reference: tokens, closes, bad, ok over gap cycles, SEQ, ready after
                a tap B; resets inside spectra
bea_axitap      ``bea_tap_ref`` every cycle under the driver's good and bad items, settings
                and enables changing, resets; back-to-back run of 16 tokens
bea_energy      64-bit sums of squares per band, full scale, early closes, closes without a
                pair; result five edges after a close with ok (none without), row selects of
                its channel, every field 0 without a result
bea_avg         average and max-hold formulas, PRIMED, MAXCLR at every distance from U, bad
                frames, EN toggles with clears pending; word write selects of the row,
                threshold row selects per band enable
bea_avg_clr     as bea_avg, with MAXCLR written again while a clear is pending (a clear at
                U - 1 or U must stay for the next spectrum)
bea_level       level table at, under and over thresholds, debounce 1..15, BEN 0, CLR above
                SET, EN clears
bea_mem         array model of BAND, thresholds, ENERGY, AVG, MAX rows and APB words through
                the one-hot selects, 0 without a select
bea_regs        register-map model: one wait state, PSLVERR rules, PRDATA from the first
                access cycle, strobes, W1C against sets, RC counters, TAP_CNT, MAXCLR,
                band word select and port, ``bea_irq``
==============  =============================================================================

5. Cover points (``bea_top_cover``, Verilator top tests)
========================================================

==========================  ==============================================================
cover point                 situation
==========================  ==============================================================
``c_dec_good``              a good spectrum decided
``c_dec_bad``               a bad spectrum decided (strobe with ``bea_dec_bad``)
``c_warn_rise``             a warning pin rises
``c_warn_fall``             a warning pin falls
``c_alarm_rise``            an alarm pin rises
``c_alarm_fall``            an alarm pin falls
``c_irq_rise``              ``bea_irq`` rises
``c_stream_stall``          a stream bin waits for ``bea_in_ready``
``c_tap_w_b2b``             pair tokens of the tap on consecutive cycles
``c_b_then_w``              a W beat in the cycle after a B handshake
``c_sources_adjacent``      a stream result the cycle after a tap result
``c_both_tokens``           stream and tap tokens in one cycle
``c_pslverr``               an access ending with PSLVERR
``c_seq_err``               a stream protocol error
``c_outside``               a burst outside every slot
``c_overlap``               a burst opening while one is outstanding
``c_abandon``               an overlap with no B in its cycle closing the burst it abandons
                            (ok 0)
``c_stray``                 a B with no burst outstanding
``c_maxclr``                a MAXCLR write
==========================  ==============================================================

6. Proofs (``formal/bea.mk``) and their twins
=============================================

Each proof is a SymbiYosys k-induction over a wrapper that holds a reference written from the
specification; its lemmas tie the reference's state to the unit's and are proved with it. Each
property also runs as concurrent SVA in Verilator under the unit test's stimulus.

=============  ================================================================  ========================
proof          property                                                          twin (bench)
=============  ================================================================  ========================
``bea_tap``    every W beat a tracked burst takes becomes a pair token with its  ``bea_tap_chk``
               beat number, bins and channel (the tap never loses a beat);       (``formal_sva_axitap``,
               every close with the burst's bad and ok flags; outside, overlap   also bound in every top
               and stray flags; at most one burst outstanding (a B with no open  and system run)
               since the last B is stray); an overlap with no B in its cycle
               closes the tracked burst it abandons with ok 0 at o + 1 on that
               burst's channel; every open with no answering B is tracked (the
               tap cannot lock up); for any bus input and settings
``bea_level``  the level table for every band and level: set at or over          ``bea_level_formal_sva``
               16 x SET after N_SET good spectra, clear under 16 x CLR after     (``formal_sva_level``)
               N_CLR, bad spectra neither count nor break a run, BEN 0 and EN 0
               hold ACT and RUN at 0; pins the OR of the bands; decision strobe
``bea_regs``   PREADY 1; PRDATA and PSLVERR 0 outside the access phase;          ``bea_regs_formal_sva``
               PSLVERR exactly for the refused accesses of 9.1 (merged word for  (``formal_sva_regs``)
               the ranges); no setting change or downstream write on PSLVERR;
               CTRL writes with strobes; the master follows the protocol
=============  ================================================================  ========================

7. Mutants (``tests/mutants/mutants.tsv``, rows BC01..BC05, BD01..BD05)
========================================================================

Ten one-line faults drawn with ``shuf`` from ``tests/mutants/candidates_bea.txt`` (written by
``tests/mutants/list_candidates.py --block bea`` from the RTL with decoded storage selects; a
first draw on the earlier RTL was dropped with it), five control and five datapath, each
applied to a copy and run against its named target. BD04 (the reset value of a register
loaded every cycle and read only with a select or valid) survives its test and is proved
equivalent by ``tests/mutants/eqy/BD04.sh``.

8. What was run
===============

On the RTL of the revised specification (decoded storage selects, one APB wait state, OR-merged
frame results), in Verilator 5.052 and Icarus 13:

* ``make bea-tests`` on the present RTL (one outstanding-burst flag in the tap, storage selects
  one flop per word): model suite (34 tests); unit tests of every unit on seeds 1 and 2; 14 top
  tests in Verilator and 3 in Icarus (``thr_edges``, ``stream_bad``, ``tap_cut``) with
  identical records; the three system tests. ``tap_cut`` and ``sys_eng_reset`` fail on the tap
  that counted outstanding bursts: the cut burst is decided, bad, at the next burst's B, and no
  later burst is decided (``tap_cut``: lat_tap_n 1, decisions 2).
* ``bea_avg_clr`` failed on an earlier RTL, which dropped a MAXCLR written at U - 1 when the
  spectrum at U took an earlier clear of the band; fixed in the RTL.
* Decision latency, measured on the design for every processed spectrum of every top and
  system run (909 top, 107 system decisions): 9 edges after the last bin on the stream, 10
  edges after the B handshake on the tap, no other value.
* Tap throughput (``tap_b2b``): 96 bursts of all eight channels back to back, every ready high
  and B at once, 1,536 W beats, 16 on consecutive cycles in every burst (two bins per cycle),
  88 beats per 100 cycles over the run (16 beats per AW, 16 W, B), every burst decided with
  exact energies: no beat lost.
* ``make coverage-bea``: line 60/61 (98.4 %), branch 167/168 (99.4 %) of ``rtl/bea/*.v``, no
  exclusion; the two points missed are CNT.BAD counting at the edge of its clearing write and
  CNT.BAD saturation (``bea_regs``). Cover points 19/19.
* Proofs: ``formal-bea_tap``, ``formal-bea_level``, ``formal-bea_regs`` PASS (k-induction);
  their twins ``unit-bea_formal_sva_axitap``, ``_level``, ``_regs`` pass on seeds 1 and 2 (and
  were seen to fire on planted faults in a scratch copy).
* Mutants: BC01..BC05, BD01..BD03, BD05 killed by their targets' own checks (unit benches,
  the tap checker, the scoreboard's TEST FAILED), BD04 proved equivalent.

Not run or not shown: TAP_CNT, CNT.BAD saturation and CNT.FRAMES wrap (65,536 events); EN
changing between a spectrum's end and its decision (only "EN low wins at the same edge" is
specified); a protocol error of a dropped stream spectrum at the top level (the model sets
STATUS.SEQ for it, as specified, but no directed test makes one); the structural claim that
no input reaches an output combinationally. A MAXCLR pending while EN is 0 is run in the
bea_avg unit tests only.
