# ubiety-spectra

Signal-processing blocks for the condition-monitoring option of industrial drives, each usable
alone, all on one 80 MHz clock for IHP SG13G2.

- **The engine** (`usp_top`, prefix `usp_`): a statically scheduled VLIW datapath with trimmed
  interconnect that turns 32-sample vibration frames into 32-point DCT-II spectra or, with a
  second program, 16-tap FIR low-pass frames. Every frame finishes a fixed number of cycles
  after its `frame_tick`, whatever the bus does; an AXI4 master loads the program and moves
  frames and spectra through double-buffered banks. Register file 32 x 16 with 4 read and 3
  write ports and a rotating region for delay lines; two crossbars whose absent links
  (`LINK_MASK`) lose their mux inputs; two MACs with their own coefficient memories and 40-bit
  accumulators; one ALU with frame-bank load and store; hardware loops only. Specification
  [doc/spec.rst](doc/spec.rst), test plan [doc/testplan.rst](doc/testplan.rst).
- **The sigma-delta front end** (`sdf_top`, prefix `sdf_`), release 1.1: eight channels of
  sigma-delta modulator bitstreams (internal or external modulator clock, or Manchester-coded
  data with the bit clock recovered from the line) through sinc1..4 data filters (ratio
  4..256, offset, shift, Q15 saturation) whose every output leaves a fixed 20 cycles after its
  window's last bit, into one channel-tagged valid/ready sample stream behind a 16-deep FIFO
  that never drops a sample silently; per channel a sinc1..3 comparator filter with high and
  low thresholds, hysteresis and a majority-vote event filter per flag; offset, shift,
  thresholds and hysteresis updatable while the channel runs through staged sets that take
  effect together at a filter boundary; missing-clock, stuck-data and Manchester decode-error
  supervision; an APB4 register bank with sticky status and one level interrupt. Specification
  [doc/sdf.rst](doc/sdf.rst), test plan [doc/sdf_testplan.rst](doc/sdf_testplan.rst).
- **The envelope demodulator** (`env_top`, prefix `env_`): eight channels of the front end's
  sample stream through up to four band-pass biquads, a demodulator (full-wave rectification,
  square law, or the analytic-signal magnitude from a 31-tap Hilbert FIR and a CORDIC), up to
  two low-pass biquads and decimation by 1..64 with an output shift, on one time-shared
  multiply-accumulate pipeline, at eight times 200 kS/s in every configuration; coefficient
  profiles and channel settings over APB4. Specification [doc/env.rst](doc/env.rst), test plan
  [doc/env_testplan.rst](doc/env_testplan.rst).
- **The band-energy alarm** (`bea_top`, prefix `bea_`): band energies of each channel's 32-bin
  spectrum (eight bands per channel, from a bin stream or from a passive tap on the engine's
  AXI4 write channels), exponential average and max-hold, warning and alarm levels with
  hysteresis and debounce, per-channel warning and alarm pins, APB4 register bank. Specification
  [doc/bea.rst](doc/bea.rst), test plan [doc/bea_testplan.rst](doc/bea_testplan.rst).
- **The lockstep comparator** (`lsc_top`, prefix `lsc_`): a generic comparator of a main and a
  delayed shadow vector in up to 32 groups, with two cross-checked comparison trees, a
  two-rail error pair, a fatal latch, first-mismatch capture, a self-test and an APB4
  register bank; `lsc_usp_pair` runs two engines in lockstep through it. Specification
  [doc/lsc.rst](doc/lsc.rst), test plan [doc/lsc_testplan.rst](doc/lsc_testplan.rst).

Verilog-2005 RTL, SystemVerilog testbenches and bound checkers (Verilator 5.052, Icarus 13),
bit-true NumPy reference models with SciPy as the independent check.

## Repository

| path | content |
|---|---|
| `rtl/` | engine: one module per file; `usp_trimmed.f` and `usp_full.f` are the file lists of the trimmed and all-ones builds |
| `rtl/include/` | `usp_defs.vh` (shared localparams), `trimmed/` and `full/usp_link_mask.vh`, per-unit state encodings |
| `rtl/sdf/`, `rtl/env/`, `rtl/bea/`, `rtl/lsc/` | the companion blocks: one module per file, each with its file list (`sdf.f`, `env.f`, `bea.f`, `lsc.f`; `lsc_usp_pair.f` for the engine pair) and `include/<prefix>_defs.vh` |
| `model/` | engine: instruction-set simulator, image packer and validator, math models, case generators (directed and random programs), pytest suite |
| `model/sdf/`, `model/env/`, `model/bea/` | the companion blocks' bit-exact NumPy models, case generators, run-record checkers and pytest suites (the lockstep comparator's reference models are SystemVerilog, in `tb/lsc/common/`) |
| `tests/cases/` | engine programs (instruction-field tables), coefficient tables, FIR design script; companion blocks' test recipes |
| `tests/mutants/` | the deliberate one-line test faults of all blocks, their candidate lists, per-block row counts (`blocks.txt`) and runner |
| `tb/unit/`, `tb/top/`, `tb/checkers/`, `tb/gl/` | engine unit benches, top-level environment, bound checkers (all blocks), gate-level benches |
| `tb/<block>/` | each companion block's unit benches, top-level bench and make fragments (`build.mk`: lint, elaboration, synthesis; `<block>.mk`: tests; `coverage.mk`); `tb/sdf/gl/` gate-level benches of the front end |
| `tb/sys/` | system test: the engine with its memory, sensor and tick models and the band-energy alarm on its write channels |
| `formal/` | SymbiYosys proofs of all blocks |
| `flow/` | elaboration scripts, cell-count and sign-off reports, OpenROAD settings (`config.mk`, SDC; `flow/<block>/` for each companion block) |
| `.ci/run` | the CI entry point |

## Build and test

Tools: Verilator 5.052, Icarus Verilog 13, Yosys 0.69 with `read_slang`, slang,
verible-verilog-format, SymbiYosys with yices and bitwuzla, Python 3 with the packages pinned in
`model/requirements.txt` (`make setup` installs them), and `PDK_ROOT` naming an IHP SG13G2
installation (the elaboration reads the SRAM macros' Liberty views for their port lists). The
release targets also need the OpenROAD flow scripts in `FLOW_HOME`.

The test command, which CI runs:

    make lint test elab coverage formal mutants

Each target covers every block:

- `make lint`: Verilator `-Wall` and slang on the engine's two builds, on `sdf_top`, `env_top`,
  `bea_top`, `lsc_top` and `lsc_usp_pair`, verible format check. Waivers are listed with their
  reasons in the Makefile and next to each inline `lint_off`.
- `make test`: the models' pytest suites; every unit test of every block (seeds 1 and 2,
  random initial state, assertions on); every engine top-level test on both builds, the
  constrained-random program tests, a set under Icarus and the byte comparison of the trimmed
  and all-ones runs; the companion blocks' top-level tests (Verilator with the bound checkers,
  some also under Icarus with their records compared), the band-energy alarm's system tests
  with the engine, the engine scenarios through the lockstep pair and its fault campaign.
- `make elab`: Yosys elaboration of both engine builds and of every companion top (no latch,
  no combinational loop, no undriven or multiply driven net) and the cell counts.
- `make coverage`: every unit and top test rebuilt with Verilator coverage; line and branch
  figures over `rtl/*.v` and over each companion block's `rtl/<block>/*.v`, each with its
  exclusions and reasons, and the cover points of the test plans.
- `make formal`: SymbiYosys proofs in `formal/` and their concurrent-SVA twins in Verilator.
- `make mutants`: the deliberate one-line test faults of `tests/mutants/mutants.tsv`, each
  applied to a copy under `build/mutants/` and run against its test.
- `make unit-<name>`, `make top-run/<mask>/<test>`, `make rand-tests`, `make sdf-top-tests`,
  `make env-tests`, `make bea-tests`, `make bea-sys-tests`, `make lsc-tests`,
  `make lsc-campaign`: parts of the above.

Release targets, not part of CI:

- `make pnr` (`PNR_CORES` sets its cores): the OpenROAD flow on the engine, with an extra hold
  margin at the SRAM macros' inputs only, repaired after global route (`flow/hold_macro.tcl`)
  so that detailed route routes the delay cells in its one pass, then the sign-off check `make
  pnr-report` (also alone on an existing run): it fails on a missing report or section, an
  unrouted net, a router DRC violation, a port without its external delay, or negative setup or
  hold slack at the slow (1.08 V) or fast (1.32 V) corner, over all paths and over the paths
  from the inputs and to the outputs apart, and prints the figures below. The ports carry a
  maximum delay of 30 % of the period and a minimum of 0 ns at the inputs and -0.35 ns at the
  outputs (`flow/constraint.sdc`, each with its reason), so hold at every port path is checked
  and repaired with no credit from outside.
- `make sdf-pnr`, `make sdf-pnr-report`: the same flow and sign-off check for `sdf_top`
  (`flow/sdf/`); `make sdf-gl-test`, `make sdf-gl-xreset`: the front end's synthesized netlist
  under Icarus with the IHP cell models, the top-level test `reset_mid` judged by the model's
  scoreboard, and reset from unknown state with every output known (`tb/sdf/gl/`).
- `make gl-test`, `make gl-xreset`: the flow's synthesized netlist of the engine under Icarus
  with the IHP cell models (no timing) and the project's models of the two SRAM macros
  (`tb/gl/`). `gl-test` runs the top-level test `dct_main` with 6 ticks, self-checked against
  the reference model's case files; `gl-xreset` starts from unknown state, holds reset for 6
  cycles and checks every status, result and AXI handshake output and every AXI address,
  length and control field for X or Z in each cycle from the second reset cycle to 48 cycles
  after release, with enable low. Without a netlist from `make pnr` they run the flow's
  synthesis step first.
- `make sta-pre`: the engine's trimmed build synthesized by Yosys to IHP SG13G2 cells and timed
  by OpenSTA at the slow corner before placement (data pins only): the worst path and the
  worst stage-D paths.
- `make sdf-synth`, `make sdf-sta`, and likewise `env-synth`/`env-sta`, `bea-synth`/`bea-sta`,
  `lsc-synth`/`lsc-sta`: the flow's synthesis of a companion top, its cell count, and its worst
  setup slack at the slow corner before placement (data pins only).

`.ci/run` installs what the checks use and runs the test command from a fresh clone.

## Release 1.0 of the engine

The engine is complete for release 1.0 and does not grow after it:

- the trimmed interconnect (two link masks, bit-identical results), the register file with its
  rotating region (specification 4.10), two MACs, the ALU, hardware loops;
- fixed-latency frame timing with double-buffered banks, overrun and bad-frame handling;
- the AXI4 master for program load, frame fetch and spectrum drain, with read bursts that end
  at RLAST so that no faulty slave can hold the engine in STOPPING unless it never ends a burst
  (known issues);
- load-time validation with the error codes of specification section 8;
- two programs as instruction-field tables: the 32-point DCT-II and the 16-tap FIR as a
  rotating delay-line loop (specification section 12).

What runs and passes, each with the make target that shows it:

- Both programs bit-exact against the reference model at the top level on both builds, with
  the interval identical in every frame and equal to the model's L (`make top-tests`): the DCT
  on eight channels (72 frames) under a slave with up to 8 wait cycles per beat, 16 cycles
  before the first beat and random ready; all inputs at -1.0; one channel; the FIR on eight
  channels with saturating frames, `result_sat` and `status_sat`; the DCT, the FIR and the DCT
  again loaded in one simulation by enable falls and rises, each load held by the bound
  checkers to its own program's L (`dct_fir_reload`).
- 65 constrained-random legal and illegal programs (111 runs on the two builds, fixed seeds):
  every ALU op and addressing mode, MAC modes, product sources, pointer modes and shifts, all
  read ports and every link of the all-ones build, nested loops with counts 1 and 1,024, the
  rotating region at every size class; each output bank compared word by word with the
  instruction-set simulator, each interval equal to its L; one-field mutations of legal
  programs into every error class rejected with the packer's code and index (`make
  rand-tests`, part of `make test`).
- Error handling at the top level (`make top-tests`): a tick one cycle early (dropped, overrun,
  schedule unchanged) and missing ticks; a tick in the first ARMED cycle under the slowest slave
  the budget covers (frame 0 bad as specified, no AR for its cancelled fetch, the frame-1 AR at
  T+2 and its last beat at T+154, every later frame good and bit-exact: `dct_arm_tick`); the last read beat exactly at the budget (good) and one
  cycle over (bad, zero result, on time, next frame good); SLVERR, DECERR, EXOKAY, wrong RID and
  RLAST faults on fetches, an early RLAST that ends a fetch burst (also the one in flight when
  enable falls: STOPPING ends, the next enable loads and runs); stray R beats
  (`status_rd_fault`); SLVERR on a spectrum write, a late spectrum drain and a dropped third
  drain request (`status_wr_err`, the memory holding the predicted spectra word by word); an
  illegal link and an illegal rotation step in the last program word, a register and a unit out
  of range, a bad header, END missing, a bus error during load and bad configuration pins, each
  with the error code and index the model's packer predicts; reset mid-frame and mid-burst;
  enable fall and re-rise with a reload.
- The trimmed and all-ones builds write identical spectra with identical intervals, compared
  byte for byte; Icarus 13 runs the main DCT test and five more with the same result
  (`make top-tests`).
- Unit tests of every unit with seeded random and directed cases, bad input, reset in
  operation and bound checkers (`make test`); the reference model's pytest suite (`make
  model-test`).
- The key property, `result_valid` exactly L cycles after an accepted tick whatever the AXI
  inputs do, proved by SymbiYosys over the program class of the known issues and checked as
  concurrent SVA in every top-level Verilator run (`make formal`, `make top-tests`).

Measured figures (targets are the requirements'):

| figure | measured | target | make target |
|---|---|---|---|
| tick to `result_valid`, DCT | 559 cycles (551 executed instructions + 8; 7.0 us at 80 MHz) | <= 600 cycles | `make top-tests`, `make model-test` |
| tick to `result_valid`, FIR | 283 cycles (275 + 8; 3.5 us at 80 MHz) | <= 320 cycles | `make top-tests`, `make model-test` |
| spread of that interval over all frames, worst allowed slave | 0 cycles | 0 | `make top-tests` |
| DCT model against `scipy.fft.dct(x, type=2)/64` | max 1.469 LSB | <= 2 LSB | `make model-test` |
| DCT program on the instruction-set simulator against `scipy.fft.dct(x, type=2)/64` | max 1.219 LSB | <= 2 LSB | `make model-test` |
| FIR program on the instruction-set simulator against `scipy.signal.lfilter` with floor and sat16 | bit-exact, 624 frames (65 saturating) | bit-exact | `make model-test` |
| links used: DCT / FIR / trimmed mask (their union) | `0x1_1102_0101` / `0x1_1102_0401` / `0x1_1102_0501` (7 links) | union, each program a strict subset | `make model-test` |
| Yosys generic cells, trimmed / all-ones build | 20,426 / 22,238 | reported, no threshold | `make elab` |
| `usp_xbar_rd` cells, trimmed / all-ones | 55 / 725 | reported | `make elab` |
| `usp_xbar_wr` cells, trimmed / all-ones | 6 / 258 | reported | `make elab` |
| `usp_rot` cells (same in both builds) | 640 | reported | `make elab` |
| RTL line / branch coverage over `rtl/*.v`, unit, top and random runs (17 points excluded, each with its reason) | 100 % / 100 %: 126 of 126 lines, 248 of 248 branches | 90 % | `make coverage` |
| test-plan cover points hit (rotating region included) | 138 of 138 | all | `make coverage` |
| control properties proved by SymbiYosys (each also run as SVA in Verilator) | 31 | key properties | `make formal` |
| one-line RTL mutants killed (15 control, 15 datapath) | 29 of 30, 1 waived | survivors <= 2 waived | `make mutants` |
| 80 MHz, slow corner, before placement (data pins), trimmed build: worst path / stage D to the operand registers / stage D to the register file | -0.030 ns (the loader's burst-address adder behind the page-room compare) / +6.270 ns / +5.184 ns | >= 0 | `make sta-pre` |
| layout of the current RTL (trimmed build), 80 MHz on IHP SG13G2, after detailed route, extracted, slow corner (1.08 V) | setup +0.106 ns (`m_axi_rdata` to the loader through six hold delay cells), hold +0.539 ns | >= 0 | `make pnr`, `make pnr-report` (not part of CI) |
| the same, fast corner (1.32 V) | setup +5.146 ns, hold +0.047 ns (a flop to the output `m_axi_araddr`) | >= 0 | `make pnr`, `make pnr-report` |
| the same, paths from the inputs (minimum input delay 0 ns): slow / fast | setup +0.106 / +5.146 ns, hold +1.386 / +0.341 ns | >= 0 | `make pnr`, `make pnr-report` |
| the same, paths to the outputs (minimum output delay -0.35 ns): slow / fast | setup +5.783 / +7.343 ns, hold +0.809 / +0.047 ns | >= 0 | `make pnr`, `make pnr-report` |
| routing | every net routed, 0 router DRC violations, 0 antenna violations (101 diodes); 36,398 cells + 5 macros, 58 % utilization, 1.80 x 1.30 mm | clean | `make pnr`, `make pnr-report` |
| hold repair | 4,627 delay cells at clock-tree synthesis (4,349 endpoints, among them every input path and the macro inputs), 16 after global route, 17 more at the macro inputs (`flow/hold_macro.tcl`: estimated worst hold at the 259 macro inputs +0.101 ns before, +0.499 ns after; extracted after route +0.302 ns, `flow/hold_gap.tcl`) | >= 0 | `make pnr` (`4_1_cts.log`, `5_1_grt.log`) |
| synthesized netlist, top-level DCT test, 6 ticks (Icarus, cell models without timing) | 6 of 6 spectra bit-exact, 203 checks | pass | `make gl-test` |
| synthesized netlist, reset from unknown state, 6 reset and 48 idle cycles | no unknown bit in 1,802 output checks | 0 | `make gl-xreset` |

## Sigma-delta front end

Release 1.1 (specification version 2): fixed data-filter latency, staged live updates of
offset, shift, thresholds and hysteresis, the comparator event filter, Manchester-coded
modulator input, and the specification's gaps on clock-setting changes and reset release
closed. What runs and passes, each with the make target that shows it:

- Unit benches of all twelve units against references written in the benches from the
  specification (boxcar convolution, hysteresis, vote and supervision rules, a reference
  Manchester decoder, queue model, register tables with the staged sets), directed and random,
  with bad settings, reset in operation and random initial state (`make test`).
- Top-level tests (`make sdf-top-tests`, part of `make test`): eight modulators with their own
  clock mode (internal, external, Manchester), rate and phase; every stream sample, FIFO drop,
  live flag, status bit and interrupt edge recomputed by the model from the run record and
  compared edge by edge; all eight channels at clk/4 with ratio 4 and order 4 at once (no bit,
  no sample lost); live threshold and offset writes at random times; glitchy comparator
  streams through the event filter; Manchester at clk/8 on all eight channels and decode
  errors; clock-setting changes; reset release; reset during an APB transfer; the random runs
  with the synchronizer wrapper's metastability model on; ratio 256 order 4 with saturation;
  sync alignment; clock loss; stuck data; FIFO overflow; illegal APB accesses. Six runs also
  under Icarus 13, their records identical to Verilator's.
- The model against `scipy.signal.lfilter` with the boxcar kernel raised to the order, orders
  1..4 and ratios 4 to 256, including the full-scale +2^32 window (`make model-test`).

| figure | measured | target | make target |
|---|---|---|---|
| data-filter latency, every FIFO write of every test | 20 cycles after the window's last bit in every one (10,983 writes in the eight-channel clk/4 run); any other value fails the run | one fixed value, stated (specification 5.4: 20) | `make sdf-top-tests` |
| samples delivered, eight channels at clk/4, ratio 4, order 4 | 10,983 bit-exact, 0 dropped | none lost | `make sdf-top-tests` |
| comparator trip latency, every trip measured | at the specification's edge: 7 cycles without the event filter, 8 with it; 472 trips through the vote, 58 clean-step trips against the trip-latency formula | formula of the specification, 6.4 | `make sdf-top-tests` |
| Manchester input, all eight channels at clk/8 | 9,999 kbit/s on the slowest channel (80 Mbit/s in all), no decode error; 32 injected decode errors each flagged at its specified edge | clk/8 | `make sdf-top-tests` |
| synthesized netlist of release 1.1, top-level test `reset_mid` (Icarus, IHP cell models without timing) | 1,283 samples, 96 trips, every fixed latency 20, judged by the model's scoreboard | pass | `make sdf-gl-test` (not part of CI) |
| synthesized netlist, reset from unknown state | no unknown or wrong bit in 495 output checks | 0 | `make sdf-gl-xreset` (not part of CI) |
| Yosys generic cells, `sdf_top` flat | 61,375 | reported | `make elab` |
| cells after the flow's synthesis (IHP SG13G2) | 154,975, of them 81,771 buffers, 9,547 flops | reported | `make sdf-synth` |
| worst setup slack at 80 MHz, slow corner, before placement, data pins | +2.009 ns | >= 0 | `make sdf-sta` |
| RTL line / branch coverage over `rtl/sdf/*.v`, unit and top runs (no exclusions) | 100 % / 99.5 %: 86 of 86 lines, 211 of 212 branches (the miss: the metastability model's guard for seed 0); 17 of 17 new cover points | 90 % | `make coverage` |
| proofs: FIFO never drops silently and loses, duplicates or reorders nothing; APB rules; comparator hysteresis; comb schedule; no mixed old and new set ever in force (each also run as SVA in Verilator) | 5 of 5 | key properties | `make formal` |
| one-line RTL mutants of the front end (8 control, 7 datapath) | 14 killed, 1 proved equivalent | survivors <= 2 waived | `make mutants` |

## Envelope demodulator

What runs and passes, each with the make target that shows it:

- Unit benches of all thirteen units against references written from the specification
  (`make env-tests`, part of `make test`), directed and random, bad input, reset in operation,
  random initial state; the register bank's bench also breaks transfers off after their setup
  phase, starts access phases without one and holds a setup phase for two cycles.
- Top-level tests (`make env-tests`): per-channel sources (sine, impact-train-modulated
  resonance, noise, full-scale steps, random gaps), random back-pressure, random legal and
  illegal APB accesses, coefficient reloads, reset in operation; every output bit-exact
  against the model, every output's latency measured; two tests also under Icarus 13 with the
  same outputs per channel.
- The model against `scipy.signal.sosfilt` and `scipy.signal.hilbert` (float64) within the
  bounds the specification derives, and the end-to-end defect-line check (`make model-test`).

| figure | measured | target | make target |
|---|---|---|---|
| cycles per input sample, all 45 configurations | equal to the specification's table in every one; worst 44 (four band-pass sections, analytic magnitude, two low-pass sections) | <= 50 (eight channels at 200 kS/s on 80 MHz) | `make env-tests` |
| latency from an input sample to the output it completes, from an idle block | T + 5 in every configuration (8 to 49 cycles) | fixed per configuration, as specified | `make env-tests` |
| eight channels at 200 kS/s in the worst configuration, staggered and in bursts of eight | 12,000 input samples each, none lost, input ready never low; 8,640 over all 45 configurations, none lost | none lost | `make env-tests` |
| output against `scipy.signal.sosfilt`, 4 band-pass, 2 low-pass, D 8 | 1.64 LSB (rectifier), 3.2 LSB (square law) | 13.2, 29.0 LSB (specification 9.4) | `make model-test` |
| analytic branch against `scipy.signal.hilbert` | 1,126 Q19 units at 25 kHz, 260 at 60 kHz | 1,159, 288 | `make model-test` |
| largest envelope line, 710 Hz defect on a 5 kHz resonance with noise | 705.6 Hz in all three demodulator modes (RTL output, 50 Hz bins) | the defect frequency | `make env-tests` |
| Yosys generic cells, `env_top` flat | 54,002 | reported | `make elab` |
| cells after the flow's synthesis | 114,733, of them 11,716 flops | reported | `make env-synth` |
| worst setup slack at 80 MHz, slow corner, before placement, data pins | +0.412 ns | >= 0 | `make env-sta` |
| RTL line / branch coverage over `rtl/env/*.v` (no exclusions) | 100 % / 100 %: 99 of 99 lines, 186 of 186 branches | 90 % | `make coverage` |
| proofs (FIFO never drops silently, APB rules, no sample of a channel started before the previous one has written its state), each with its SVA twin | 3 of 3 | key properties | `make formal` |
| one-line RTL mutants (5 control, 5 datapath) | 7 killed, 3 proved equivalent | survivors <= 2 waived | `make mutants` |

## Band-energy alarm

What runs and passes, each with the make target that shows it:

- Unit benches of all ten units against references written from the specification, top-level
  tests (directed: thresholds exactly at set and clear, debounce runs broken one frame short,
  bad frames inside a run, overlapping bands, -32768 in every bin, tap bursts with bad
  responses, overlaps and stray B, bursts cut without their B at every beat count; random on
  fixed seeds; reset in operation; random APB accesses), three of them also under Icarus 13
  with identical records (`make bea-tests`, part of `make test`).
- System tests (`make bea-sys-tests`): the engine's trimmed build with its memory, sensor and
  tick models running the DCT and the FIR programs, the alarm on its AXI4 write channels, three
  failing spectrum writes per engine run; every spectrum equals the engine model's and every
  energy, average, level, pin and interrupt edge equals the alarm model's. In `sys_eng_reset`
  the engine and its memory are reset after the fifth W beat of a drain while the alarm runs
  on: the cut drain is not decided, the next is decided bad, and every later spectrum is
  decided 10 cycles after its B.
- The model's energies against NumPy int64 sums of squares (`make model-test`).

| figure | measured | target | make target |
|---|---|---|---|
| decision latency, every processed spectrum (909 top-level, 107 system) | 9 cycles after the last bin on the stream, 10 after the B handshake on the tap | fixed, as specified | `make bea-tests` |
| tap throughput, back-to-back 16-beat bursts of all eight channels | 96 bursts, 1,536 beats, each burst's 16 beats on consecutive cycles (two bins per cycle), energies exact | none lost | `make bea-tests` |
| Yosys generic cells, `bea_top` flat | 117,302 | reported | `make elab` |
| cells after the flow's synthesis | 244,145, of them 133,176 buffers, 22,703 flops, 3.01 mm2 | reported | `make bea-synth` |
| worst setup slack at 80 MHz, slow corner, before placement, data pins | +2.050 ns | >= 0 | `make bea-sta` |
| RTL line / branch coverage over `rtl/bea/*.v` (no exclusions) | 98.4 % / 99.4 %: 60 of 61 lines, 167 of 168 branches; 19 of 19 cover points | 90 % | `make coverage` |
| proofs (level hysteresis and debounce, the tap never loses a beat, APB rules), each with its SVA twin | 3 of 3 | key properties | `make formal` |
| one-line RTL mutants (5 control, 5 datapath) | 9 killed, 1 proved equivalent | survivors <= 2 waived | `make mutants` |

## Lockstep comparator

What runs and passes, each with the make target that shows it:

- Unit benches of all eight units and 29 tests of `lsc_top` alone over seven builds (DELAY 0
  to 4, a 32-group build with a 256-bit group, a fault-injection build), every pin compared
  with a reference model every cycle, random single and multi-group mismatches, self-test with
  and without a simultaneous real mismatch, reset in operation, random and broken APB
  transfers (`make lsc-tests`, part of `make test`).
- All 25 engine top-level scenarios run through `lsc_usp_pair` (two engines, the shadow 2
  cycles behind): each passes its own engine checks, the comparator stays quiet, and the
  bench's own full-width comparison finds no difference in 351,106 samples (`make lsc-tests`).

| figure | measured | target | make target |
|---|---|---|---|
| detection latency, 665 isolated mismatches | every one at the error pair and `lsc_fatal` one edge after the shadow sample (DELAY + 1 after a main-side difference) | fixed, as specified (section 5) | `make lsc-tests` |
| single faults on comparator-internal lines of the test plan (stuck-at 0, stuck-at 1, one-cycle flip) | 5,050 of 5,050 detected (mismatch, fault, code violation or self-test fail), none silent | all | `make lsc-tests` |
| fault campaign on `lsc_usp_pair`: single-bit flips at random cycles in either engine (register file, accumulators, sequencer, controller, bus masters), DCT and FIR | 560 flips: 190 detected, 370 masked (no output of the flipped engine ever differed), 0 undetected; 190 of 190 non-masked detected | 100 % of non-masked | `make lsc-campaign` |
| campaign latency from the flipped engine's first differing output | 2 cycles for all 105 shadow flips, 4 (DELAY + 2) for all 85 main flips | fixed | `make lsc-campaign` |
| Yosys generic cells, `lsc_top` / `lsc_usp_pair` | 3,268 / 43,219 (SRAM macros as black boxes) | reported | `make elab` |
| cells after the flow's synthesis, `lsc_top` at the pair's width (181 bits, 7 groups) | 3,002, of them 168 buffers, 637 flops | reported | `make lsc-synth` |
| worst setup slack at 80 MHz, slow corner, before placement, data pins | +6.282 ns | >= 0 | `make lsc-sta` |
| RTL line / branch coverage over `rtl/lsc/*.v` (no exclusions) | 100 % / 100 %: 17 of 17 lines, 52 of 52 branches; 14 of 14 cover points | 90 % | `make coverage` |
| proofs (a mismatch reaches fatal within the stated latency, the error pair is complementary unless a tree fault, the self-test never raises fatal for its own injections, the whole block with its register bank), each with its SVA twin | 4 of 4 | key properties | `make formal` |
| one-line RTL mutants (5 control, 5 datapath) | 10 of 10 killed | survivors <= 2 waived | `make mutants` |

CI (`.ci/run`) runs `make lint test elab coverage formal mutants`.

## Known issues

Each line: what, and why.

- CI takes longer than the half hour it aims at: its last run, `.ci/run` from a fresh clone
  with an empty HOME on 8 cores with nothing else running, took 64 minutes and closed with
  1,435 passed and 0 failed. The six targets run one after the other and most blocks' seeded
  runs use two to four jobs each.
- Mutant C05 (`tests/mutants/mutants.tsv`) is waived: setting the loop-valid bit on a start
  pulse cannot change any program the loader accepts, since every accepted loop ends before END.
- A slave that never sends the remaining beats of a read burst it has not ended (no RLAST,
  fewer than ARLEN + 1 beats) leaves that burst outstanding: frames keep their schedule and come
  out bad, but STOPPING waits for the burst until reset. AXI gives a master no way to cancel a
  burst.
- The formal proof that the loop stack never overflows (S4 in `formal/seq_stack.sby`) covers
  programs of up to 24 instructions; simulation covers longer ones.
- The formal latency proof (F1..F4, `formal/latency*.sby`) covers programs of up to 512
  instructions with no loop or one loop: any count 1..1,024 with a body of 3..7, 16 or 32
  instructions, and bodies up to 509 with counts 1..8. Nested loops and other count and body
  pairs are covered by simulation only: with both free at full width the induction step did
  not finish in ten minutes.
- Coverage is Verilator line and branch coverage; continuous assignments, toggles and
  expressions are not measured.
- Icarus runs the top-level bench without the bound checkers (its `bind` and concurrent
  assertion support is partial); the Verilator builds run them.
- In Verilator a flop with an asynchronous reset that is already low at time zero sees no reset
  edge until the first clock; the top-level bench enables the AXI checker after that edge.
- Engine layout: the slow-corner setup slack is +0.106 ns, on a path from `m_axi_rdata` into
  the loader. With a minimum input delay of 0 ns, hold repair puts delay cells on the input
  paths (six on that one); they are sized for hold at the fast corner and are about twice as
  slow at the slow corner, which takes most of the setup margin that path had (the previous
  layout, with one delay for both checks, had +1.968 ns). A register on the read data before
  the loader would give it back; the engine does not grow after release 1.0, so it is not
  done. The fast-corner hold slack is +0.047 ns, on a flop-to-output path, inside the flow's
  0.1 ns repair margin but thin. The extracted hold at the macro inputs came out below the
  global-route estimate in the last two layouts (+0.302 ns against +0.499 ns in this one),
  which the 0.4 ns macro-only margin of `flow/hold_macro.tcl` covers in these runs, not by
  construction. Routing uses Metal2 and Metal3 almost alone, and a full layout takes about two
  and a half hours on this machine under load.
- Engine before placement: the slow-corner setup target of >= 0 is missed by 0.030 ns
  (`make sta-pre`) on the loader's burst-address adder, whose next word address waits in the
  same cycle for the burst length from the 4 KB page-room compare. The signed-off layout meets
  setup and hold at both corners (`make pnr-report`).
- Sigma-delta front end layout: not signed off. `make sdf-pnr` ran on the release 1.0 RTL and
  was stopped in detailed route (first pass 52,535 violations, the second under way) when the
  run's processes were ended; its last figures are the global-route estimate, setup +1.69 ns
  (slow) and hold +0.10 ns (fast), 65,440 nets routed. The release 1.1 RTL has not been laid
  out. The hold repair at clock-tree synthesis inserted 7,212 buffers, since the SDC's 0.25 ns
  clock uncertainty applies to hold as well. The flow's synthesis buffers (81,771 of 154,975
  cells in `make sdf-synth`) come from the mapping script's buffering pass, not from the RTL;
  `REMOVE_ABC_BUFFERS` in `flow/sdf/config.mk` removes them at floorplan, and the layout's
  resizer buffers again where timing needs it. Those figures are of the old constraint file;
  `flow/sdf/constraint.sdc` now carries minimum port delays (0 ns in, -0.35 ns out) and bounds
  each modulator clock and data pin's path to its first synchronizer flop to 0 .. 2.5 ns
  beyond the input delay (a 2 ns data hold assumed of the modulator, specification 4.2); no
  layout has yet shown that window met after clock-tree synthesis and hold repair. Before
  placement, with ideal clocks, the port paths miss hold by 0.229 ns from the inputs and
  0.470 ns to the outputs (`make sdf-sta`), as in every block: hold is repaired in layout.
- Sigma-delta front end: modulator clocks outside the limits of specification 4.2 are not
  tested; there a new snapshot can overwrite one still waiting for the comb, so samples are
  lost or wrong and the fixed latency is not held, with no status bit (specification 4.2).
- Sigma-delta front end: structural settings (order, ratio, clock mode, sample delay,
  polarity, event filter, supervision) still change only while the channel is stopped; a
  staged live set stays pending with no end while no filter boundary comes (no first sync, a
  lost modulator clock, a Manchester decoder that never locks): software reads PEND and may
  stop the channel, which commits it (specification 5.5, 6.5).
- Sigma-delta front end: Manchester mode needs the nominal bit period programmed (MPER); it
  tolerates 7..9 cycles at 8 and about +-20 % from 32 on, and loses the bits before it locks
  after an enable or a decode error.
- Sigma-delta front end: the metastability check of the random top tests bounds each lag to one
  edge but does not replay the model's draws; the trip-latency formula with the event filter is
  checked on clean steps with full-scale thresholds (other trips edge by edge against the
  model).
- Sigma-delta front end: the comb's 8 x 4 x 33-bit history is a flop array inside `sdf_comb`
  with four read and four write ports, not behind a storage wrapper.
- Sigma-delta front end and envelope demodulator: the register banks check a write in its
  setup phase but take PWDATA and PSTRB from the access phase, so a master that breaks APB's
  stability rule can store a value that was never checked; the bound APB checkers assert the
  rule.
- Envelope demodulator: the 31-tap Hilbert FIR is within 2 % only from 0.05 to 0.45 of the
  sample rate (gain 0.59 at 0.02); for a resonance below that the analytic magnitude is scaled
  down and carries a ripple at twice the resonance that the low-pass must remove
  (specification 5.4, 9.4). Coefficients must be scaled per section (specification 5.2); the
  coefficient store has no reset and must be written before a channel uses its profile; the
  input FIRST flag is ignored, so a restart of the source does not restart the channel.
- Envelope demodulator: its test plan's cover points are scoreboard figures that each top run
  must reach (a run that misses one fails); it has no cover properties, so `make coverage`
  reports line and branch figures only for `rtl/env/*.v`. STATUS, IRQ_SUM and `env_irq` are
  checked within a window of a few edges after each event, not at the exact edge; the FIFO proof covers sample order, its
  Verilator twin does not (the unit tests check order against reference queues).
- Band-energy alarm: the tap follows the engine's write pattern only: an AW before the previous
  burst's B (counted as an overlap) abandons that burst, which the engine leaves only when a
  reset cuts its drain, and is itself decided bad, so each burst left without its B costs two
  spectra; W beats before AWVALID give a short, bad burst; the bin stream pauses one cycle
  after every B on the tap; thresholds have no reset and must be written before a channel is
  enabled.
- Band-energy alarm: not tested: counter saturation and wrap (65,536 events), EN changing
  between a spectrum's end and its decision, a protocol error on a dropped stream spectrum at
  the top level.
- Companion tops (`env_top`, `bea_top`, `lsc_top`, `lsc_usp_pair`) are wiring and have no unit
  bench of their own; their top-level tests cover them.
- Lockstep comparator: `lsc_fatal` is a single line and the diagnostic registers (STATUS,
  GSTICKY, FIRST_*, CYCLE) are single copies; the fault-check gates after the trees'
  disagreement OR stuck at "no fault" are latent (they hide only a second fault); the RTL does
  not check its parameters. After a divergence a held engine output (W data between bursts)
  keeps the pair reporting until it is next loaded.
- Lockstep comparator: Verilator's line coverage counts no continuous assignments, so
  `rtl/lsc/*.v` has only 17 line and 52 branch points (`lsc_cmp.v` and `lsc_top.v` none); the
  comparator's combinational logic is exercised by the 5,050 injected faults and the proofs.
  The engine's own bound checkers are not compiled into the pair runs; the comparator's fault
  injection runs at DELAY 2 only; CYCLE reads are checked to within one sample.
- Companion blocks: the envelope demodulator, the band-energy alarm and the lockstep
  comparator have been synthesized and timed before placement only; none has a layout run.
  Their constraint files carry the same minimum port delays as the engine's; before placement,
  with ideal clocks, their port paths miss hold at the fast corner by up to 0.229 ns from the
  inputs and 0.470 ns to the outputs (`make env-sta`, `bea-sta`, `lsc-sta`), which only a
  layout's hold repair can show closed.
  The alarm's slack before placement is +2.050 ns; its worst paths start at the two token
  channel flops, each with 161 loads and no buffer (the synthesis buffers no flop output), while
  its storage selects drive one word or column each; the demodulator's critical paths carry
  about 3 ns of fan-out buffering.
  Both synthesized counts are dominated by the buffers that the flow's mapping script puts on
  every net of fan-out above about three, here mostly the wide flop-storage read ports (the
  alarm: 133,176 of 244,145 cells, 3.01 mm2).
- The elaboration scripts (`flow/elab.tcl` and each block's) write their reports to
  `build/elab` whatever `BUILD` is set to, so `make BUILD=<dir> elab` reports outside `<dir>`;
  CI uses the default `build`.
- Timestamp unit (prefix `tsu_`: a 64-bit local time advanced by a fractional addend and
  disciplined to the fieldbus sync, frame tick generation, event latches): not built; it is
  planned after the band-energy alarm and the lockstep comparator, and no RTL, specification
  or tests exist yet.
