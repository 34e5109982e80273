==========================================================
ubiety-spectra: envelope demodulator test plan
==========================================================

:Scope: ``env_top`` end to end, every unit of the envelope demodulator, its proofs, mutants and
        coverage, and the model's own tests. Written from the envelope demodulator
        specification; expected values come from the model (``model/env``), the float64
        references of SciPy, or references written in the benches from the specification,
        never from the RTL.
:Run: ``make env-tests`` (part of ``make test``: ``env-model-test``, ``env-unit-tests``,
      ``env-top-tests``; rules in ``tb/env/env.mk``, list in ``tb/env/top/tests.txt``),
      ``make coverage-env`` (``tb/env/coverage.mk``), the ``env_*`` proofs and twins of
      ``make formal`` (``formal/env.mk``), ``bash tests/mutants/run_mutants.sh EC01 .. ED05``

.. contents::
   :depth: 2

1. Environment
==============

``tb_env_top`` (``tb/env/top/``) instantiates ``env_top`` with plain-module models, so that
the same bench runs in Verilator 5.052 and Icarus 13. It runs a program written by
``model/env/env_cases.py`` for the test (``build/env/cases/<test>/prog.txt``, waves
``wave.hex``) and writes a line record of every transfer, handshake and pin change. The
scoreboard ``model/env/env_check.py`` recomputes from the record, with the model, every output
sample (data, channel, flags) bit-exact, the edge at which each output is first presented
(the timing of section 6.4 with the FIFO rules of section 10: this is the latency of every
output), every change of ``env_in_ready``, every PSLVERR and read value, and ``env_irq``.

=======================  ==================================================================
component                role
=======================  ==================================================================
``env_tb_src``           Stream source: one generator per channel (period, phase, count,
                         jitter) over the channel's wave (sine, impact-train-modulated
                         resonance, noise, full-scale steps; source flags: GAP on about 1 %
                         of the samples, SAT and FIRST at random, which the block ignores),
                         a queue in arrival order, valid held with its payload until the
                         handshake, random idle cycles (gaps), random payload while not valid.
``env_tb_sink``          Output sink, ready with a set probability each cycle (back-pressure).
``env_tb_apb``           APB4 master: one transfer per command, random idle or back-to-back,
                         random PPROT, random strobes from the program.
program                  Coefficient loads (four profiles of scipy designs quantized as 5.2),
                         channel settings, enables, stops and restarts, coefficient reload
                         between runs, random legal and illegal accesses (anywhere,
                         misaligned, read-only, unmapped, locked CFG/DEC and coefficient
                         writes, out-of-range fields, W1C with strobes), reset in operation
                         (asynchronous assert off the clock edge), waits and drains.
monitor                  Record: ``I`` input handshakes, ``Y`` ready changes, ``O`` output
                         handshakes with their first edge, ``W``/``R`` transfers, ``Q``
                         ``env_irq``, ``X`` reset. Checks PREADY = 1, PRDATA and PSLVERR 0
                         outside the access phase, output payload held until taken.
random state             Verilator ``--x-assign unique --x-initial unique``,
                         ``+verilator+rand+reset+2``; Icarus from X.
watchdog                 ``+max_cycles`` (default 2,000,000): the run ends with "TEST FAILED
                         (watchdog)".
bound checkers           Verilator only (``tb/env/top/tb_env_top_sva.sv``, ``+define+ENV_TB_SVA``):
                         ``env_apb_chk`` (pins), ``env_stream_chk`` (input and output
                         streams), ``env_infifo_chk`` (``env_in``), ``env_outfifo_chk``
                         (``env_out``), ``env_seq_chk`` (``env_seq``).
=======================  ==================================================================

The register model of the scoreboard predicts each PSLVERR exactly except for a coefficient
write whose lock by a sample in process (11.1) changes within one edge of the setup phase;
STATUS, IRQ_SUM and ``env_irq`` are checked within the window an event takes to reach them
(SAT: t + E + 3 .. t + E + 9 after its take, OVF: o + 1 .. o + 4 after its drop); both counts
are printed as ``ambiguous``. Outside these windows every read is exact.

2. Top-level tests
==================

Every row runs in Verilator with the bound checkers; ``thru_ivl`` and ``apb_ivl`` also run in
Icarus 13 with the plain bench, and ``env-top-cmp`` checks that both simulators deliver the same
outputs per channel. The figures are cover points: a run that misses one fails.

==========  =====================================================  ==========================================
test        what it drives                                         cover points (figures)
==========  =====================================================  ==========================================
thru8       8 channels at 200 kS/s (one sample every 50 cycles),   samples >= 12000, lost <= 0,
            worst configuration (AMAG, NBP 4, NLP 2, D 8),         ready_low <= 0, outputs >= 1496,
            staggered arrivals, four profiles                      latency measured (lat_bad <= 0)
burst8      as thru8, the eight samples of a period at once,       samples >= 12000, lost <= 0,
            10 % jitter                                            ready_low <= 0, outputs >= 1496
rate_all    8 channels at 200 kS/s in each of the 45               samples >= 8640, lost <= 0,
            configurations, the 8 samples of a period at once      ready_low <= 0
thru_ivl    thru8 shortened, both simulators                       samples >= 1600, lost <= 0
cps         all 45 configurations (mode x NBP x NLP): input        cps_configs >= 45, cps_bad <= 0,
            saturating (T from the handshake spacing of a full     lat_configs >= 45, lat_bad <= 0
            input FIFO), then isolated samples (latency from an
            idle block)
e2e         5 kHz resonance rung by an impact train at 710 Hz      defect_ch >= 3, defect_bad <= 0
            with noise; ABS, SQR, AMAG (channels 0..2), D 16;
            the FFT of each channel's outputs peaks at 710 Hz
apb         random legal and illegal accesses with four channels   reads >= 250, slverr >= 100,
            running, back-pressure, steps (SAT)                    writes >= 300, sat_flags >= 1
apb_ivl     apb shortened, both simulators                         reads >= 100, slverr >= 30
reload      three runs, coefficients and settings reloaded         outputs >= 300, first_flags >= 24
            between them
reset_mid   reset in operation three times, then a clean run       segments >= 4, outputs >= 100
ovf         slow sink (4 %): output drops, GAP, STATUS.OVF, IRQ    out_drops >= 50, gap_flags >= 8,
                                                                   irq_edges >= 1
sat         full-scale steps in every mode, D 4 with S 0: SAT      sat_flags >= 50, irq_edges >= 1
            flags, clamps, STATUS.SAT, W1C
stop        stops and restarts with samples of the channel in      dropped_off >= 1, first_flags >= 40,
            the input FIFO, coefficient writes locked or not       slverr >= 10
rand1..3    random epochs: settings, D 1..64, S 0..25, stimuli,    outputs, segments (rand2, rand3 with
            rates, jitter, gaps, sink, APB traffic, resets         resets)
==========  =====================================================  ==========================================

3. Unit tests
=============

``tb/env/unit/<unit>/`` (``tb_<unit>.sv``, ``files.f``), the Makefile's unit recipe, seeds 1
and 2, shared include ``env_unit.svh`` (clock, reset, seed, cycle watchdog, ``$fatal`` on a
failed check). References are written in the benches from the specification.

=================  =================================================================================
unit               reference and checks
=================  =================================================================================
env_rst_sync       asynchronous assert at once, release at the second edge, short releases
env_fifo_mem       array: write at the edge, combinational read, read after write
env_coef_mem       120 words, both read ports, index >= 120 reads 0 and is never written
env_state_mem      state array with ports A and B in one cycle, delay line, index >= 248 reads 0
env_mac            exact 64-bit sums of 1..8 ops, every coefficient and data source, negation, zero
                   mask, rails; mac_dmux, result, saturation, write tag at k + 5, held result
env_cordic         the recurrence of 7.4, rails and random operands one per cycle or with gaps,
                   latency 16, clamp flag, held magnitude; the bound ``|m - 16 |(I, Q)|| <= 3``
env_dec            per-channel sums, D 1..64, S 0..25, sat, gap, restart; output 3 cycles after the
                   final, SAT/GAP/FIRST, stage A and stage C saturation pulses
env_demod          u from the MAC or 16 x, registered clamped ``|u|``, v, Q, CORDIC operands,
                   dem_sat per strobe, dem_d per mode
env_hilbert        delay-line addresses, write address, masked pair differences, taps, centre latch
env_in             queue: head, order, level, ready exactly below 8, no refusal, reset in operation
env_out            queue: drop at 8 held (even when the head leaves), drop pulse, GAP on the
                   channel's next output, order, level, valid
env_regs           register model of section 11: every address class, strobes, locks (EN, profile
                   in use, sample in process), range checks on the merged word, W1C with set-wins,
                   IRQ_SUM, env_irq one edge behind, start pulses, coefficient port, reset
env_seq            microsequence of 6.2: each op's cycle, coefficient source and index, sign,
                   first/last and write tag; take spacing T (1 for a drop); the final value in cycle
                   E + 1 with channel, restart, D, S, GAP; env_seq_chk bound
=================  =================================================================================

``env_top`` is tested by the top-level tests of section 2.

4. Proofs and their twins
=========================

=====================  ========================================================  ===========================
proof                  properties                                                concurrent-SVA twin
=====================  ========================================================  ===========================
``env_fifo``           input FIFO never drops (ready exactly below 8, level =    ``unit-env_formal_sva_fifo``
                       handshakes - pops), output FIFO never drops silently      (``env_infifo_chk``,
                       (pulse of the channel, GAP on its next output), hold,     ``env_outfifo_chk``,
                       order of one free watched word in each; k-induction       ``env_stream_chk``; order by
                       with pointer and memory lemmas                            the unit benches' queues)
``env_regs``           PREADY 1; PRDATA, PSLVERR 0 outside the access phase;     ``unit-env_formal_sva_regs``
                       PSLVERR for misaligned, unmapped, read-only and locked    (``env_regs_formal_sva``)
                       CFG/DEC writes; refused writes change nothing; a legal
                       master assumed; k-induction
``env_seq``            no sample taken before the previous one wrote its last    ``unit-env_formal_sva_seq``
                       state word (no write-tagged sum in cycles c - 4 .. c);    (``env_seq_chk``)
                       sums consecutive; legal settings assumed; k-induction
                       depth 48 with lemmas on the sample registers
=====================  ========================================================  ===========================

5. Mutants
==========

Ten rows drawn from ``tests/mutants/candidates_env.txt`` (five control, five datapath), in
``tests/mutants/mutants.tsv``: EC01 .. EC05 and ED02, ED05 are killed by the unit tests named
in the table; ED01, ED03 and ED04 are reset values of data registers that are always loaded
before use and are proved equivalent (``tests/mutants/eqy/ED01.sh``,
``tests/mutants/eqy/env_dec_equiv.sh``).

6. Coverage
===========

``make coverage-env``: line and branch points of ``rtl/env/*.v`` over every unit test (both
seeds) and every Verilator top test, goal 90 %, exclusions in
``tb/env/coverage_exclusions.txt``.

7. Model tests
==============

``model/env/tests`` (``make env-model-test``, part of ``make model-test``): the Hilbert taps
against their formula and table, the FIR gain figures of 5.4, the CORDIC constants and bound
of 7.4 (exhaustive corners and 20,000 random points), tables 6.3 and 6.4, rnd and sat, the
decimator and flags, the chain against ``scipy.signal.sosfilt`` (ABS, SQR) and
``scipy.signal.hilbert`` (AMAG) within the bound of 9.4 computed for the test's coefficients,
and the defect line of each mode. ``test_hilbert_gain_max_figure`` is a known failure: the FIR
reaches 1.0054 at 0.425 fs, above the 1.001 of 5.4.

Planted faults (scratch copies, never the product): the MAC's rounding term removed
(``env_mac``, truncation instead of round to nearest) fails ``thru_ivl`` in the scoreboard
(178 output mismatches); the ten mutants of section 5 are killed by the unit tests' own checks
or bound assertions.

8. Not covered
==============

* Gate-level runs, synthesis and timing of ``env_top``: the design side's targets.
* The order of words through the FIFOs has no concurrent-SVA twin; the unit benches check it
  against queues and the proof ``env_fifo`` proves it.
* The scoreboard checks STATUS, IRQ_SUM and ``env_irq`` within the windows of section 1, not to
  the edge.

9. Figures of the last run
==========================

Cycles per sample T measured by ``cps`` (handshake spacing with a full input FIFO) and latency
L from an idle block measured on every output of ``cps`` and ``rate_all`` (input handshake
edge to the edge ``env_out_valid`` rises), equal to tables 6.3 and 6.4 in all 45
configurations (``cps_bad`` = 0, ``lat_bad`` = 0):

=====  ====  ============  ============  ============
mode   NBP   NLP 0 T / L   NLP 1 T / L   NLP 2 T / L
=====  ====  ============  ============  ============
ABS    0     3 / 8         11 / 16       16 / 21
ABS    1     12 / 17       17 / 22       22 / 27
ABS    2     17 / 22       22 / 27       27 / 32
ABS    3     22 / 27       27 / 32       32 / 37
ABS    4     27 / 32       32 / 37       37 / 42
SQR    0     7 / 12        12 / 17       17 / 22
SQR    1     16 / 21       21 / 26       26 / 31
SQR    2     21 / 26       26 / 31       31 / 36
SQR    3     26 / 31       31 / 36       36 / 41
SQR    4     31 / 36       36 / 41       41 / 46
AMAG   0..3  30 / 35       35 / 40       40 / 45
AMAG   4     34 / 39       39 / 44       44 / 49
=====  ====  ============  ============  ============

* ``thru8`` and ``burst8``: 12,000 samples of eight channels at 200 kS/s in the worst
  configuration, 12,000 taken, none lost, ``env_in_ready`` never low, 1,496 outputs bit-exact;
  ``rate_all``: 8,640 samples over all 45 configurations, none lost, ready never low.
* Against ``scipy.signal.sosfilt`` (model tests): ABS, NBP 4, NLP 2, D 8, S 7: band-pass output
  16.5 Q19 units (bound 76.3), final value 26.0 (bound 203.5), output 1.64 LSB (bound 13.2);
  SQR, NBP 4, NLP 2: output 3.2 LSB (bound 29.0). Against ``scipy.signal.hilbert``: 25 kHz tone
  1,126 Q19 units (bound 1,159, dominated by the FIR gain term of 9.4), 60 kHz 260 (bound 288),
  through two band-pass sections 1,067 (bound 1,150).
* CORDIC: worst ``|m - 16 |(I, Q)||`` over the unit test's operands within 3 Q19 units (7.4).
* End to end (``e2e`` on the RTL, ``test_defect_line`` on the model): the largest line of each
  mode's envelope is at 705.6 Hz for a 710 Hz defect (bin 50.4 Hz on the RTL run, 12.6 Hz on
  the model run).
* Coverage (``make coverage-env``): 99/99 line and 186/186 branch points of ``rtl/env/*.v``,
  no exclusion.
* Proofs: ``env_fifo`` PASS (4 s), ``env_regs`` PASS (3 s), ``env_seq`` PASS (49 s).
* Mutants: 7 killed, 3 proved equivalent, none survived.
