# ubiety-spectra

A statically scheduled VLIW datapath with trimmed interconnect that turns 32-sample vibration
frames into 32-point DCT-II spectra, or, with a second program, 16-tap FIR low-pass frames,
for the condition-monitoring option of industrial drives. Every frame finishes a fixed number
of cycles after its `frame_tick`, whatever the bus does; an AXI4 master loads the program and
moves frames and spectra through double-buffered banks.

- Register file 32 x 16 with 4 read and 3 write ports; two crossbars whose absent links
  (`LINK_MASK`) lose their mux inputs; two MACs with their own coefficient memories and 40-bit
  accumulators; one ALU with frame-bank load and store; hardware loops only.
- Verilog-2005 RTL, SystemVerilog testbenches and bound checkers (Verilator 5.052, Icarus 13),
  a bit-true NumPy reference model with SciPy as the independent check.
- Target: IHP SG13G2, one 80 MHz clock.

The specification is [doc/spec.rst](doc/spec.rst); the test plan is
[doc/testplan.rst](doc/testplan.rst).

## Repository

| path | content |
|---|---|
| `rtl/` | one module per file; `usp_trimmed.f` and `usp_full.f` are the file lists of the trimmed and all-ones builds |
| `rtl/include/` | `usp_defs.vh` (shared localparams), `trimmed/` and `full/usp_link_mask.vh`, per-unit state encodings |
| `model/` | instruction-set simulator, image packer and validator, math models, case generator, pytest suite |
| `tests/cases/` | the DCT and FIR instruction-field tables, coefficient tables and the FIR design script |
| `tb/unit/`, `tb/top/`, `tb/checkers/` | unit testbenches, the top-level environment, bound checkers |
| `flow/` | elaboration script, cell-count report, OpenROAD settings (`config.mk`, SDC) |
| `.ci/run` | the CI entry point |

## Build and test

Tools: Verilator 5.052, Icarus Verilog 13, Yosys 0.69 with `read_slang`, slang,
verible-verilog-format, Python 3 with the packages pinned in `model/requirements.txt`
(`make setup` installs them), and `PDK_ROOT` naming an IHP SG13G2 installation (the elaboration
reads the SRAM macros' Liberty views for their port lists).

The test command, which CI runs:

    make lint test elab coverage formal mutants

- `make lint`: Verilator `-Wall` and slang on both builds, verible format check. Waivers are
  listed with their reasons in the Makefile and next to each inline `lint_off`.
- `make test`: the model's pytest suite, every unit test (seeds 1 and 2, random initial
  state, assertions on), every top-level test on both builds, the main DCT test under Icarus,
  and the byte comparison of the trimmed and all-ones runs.
- `make elab`: Yosys elaboration of both builds (no latch, no combinational loop, no undriven
  or multiply driven net) and the cell-count report.
- `make coverage`: every unit and top test rebuilt with Verilator coverage; line and branch
  figures over `rtl/*.v` with the exclusions of `tb/coverage_exclusions.txt`, and the cover
  points of the test plan.
- `make formal`: SymbiYosys proofs in `formal/` and their concurrent-SVA twins in Verilator.
- `make mutants`: the deliberate one-line faults of `tests/mutants/mutants.tsv`, each applied to
  a copy under `build/mutants/` and run against its test.
- `make unit-<name>`, `make top-run/<mask>/<test>`: one test.
- `make pnr`: the OpenROAD flow (release only, not part of CI; `PNR_CORES` sets its cores),
  with a hold repair on the routed and extracted design that routes the nets it touched again,
  then the sign-off check `make pnr-report` (also alone on an existing run): it fails on a
  missing report or section, an unrouted net, a router DRC violation, or negative setup or
  hold slack at the slow (1.08 V) or fast (1.32 V) corner, and prints the figures below.
- `make gl-test`, `make gl-xreset` (release only, not part of CI): the flow's synthesized
  netlist under Icarus with the IHP cell models (no timing) and the project's models of the
  two SRAM macros (`tb/gl/`). `gl-test` runs the top-level test `dct_main` with 6 ticks,
  self-checked against the reference model's case files; `gl-xreset` starts from unknown
  state, holds reset for 6 cycles and checks every status, result and AXI handshake output
  and every AXI address, length and control field for X or Z in each cycle from the second
  reset cycle to 48 cycles after release, with enable low. Without a netlist from `make pnr`
  they run the flow's synthesis step first.

`.ci/run` installs what the checks use and runs the test command from a fresh clone.

## Status

What runs and passes in this repository, each with the make target that shows it:

- Both programs, bit-exact against the reference model at the top level on both builds, with
  the interval identical in every frame (`make top-tests`): 32-point DCT-II on eight channels
  (72 frames) under a slave with up to 8 wait cycles per beat, 16 cycles before the first beat
  and random ready; all inputs at -1.0; one channel; the FIR on eight channels with saturating
  frames and `result_sat`.
- Error handling at the top level (`make top-tests`): a tick one cycle early (dropped, overrun,
  schedule unchanged) and missing ticks; the last read beat exactly at the budget (good) and one
  cycle over (bad, zero result, on time, next frame good); SLVERR, DECERR, EXOKAY, wrong RID and
  RLAST faults on fetches, an early RLAST that ends a fetch burst (also the one in flight when
  enable falls: STOPPING ends); stray R beats (`status_rd_fault`); SLVERR on a spectrum write, a
  late spectrum drain and a dropped third drain request (`status_wr_err`, the memory holding the
  predicted spectra word by word); an illegal link and an illegal rotation step in the last
  program word, a register and a unit out of range, a bad header, END missing, a bus error during
  load and bad configuration pins, each with the error code and index the model's packer
  predicts; reset mid-frame and mid-burst; enable fall and re-rise with a reload.
- The trimmed and all-ones builds write identical spectra with identical intervals, compared
  byte for byte; Icarus 13 runs the main DCT test and four more with the same result
  (`make top-tests`).
- Unit tests of every unit with seeded random and directed cases, bad input, reset in
  operation and bound checkers (`make test`); the reference model's pytest suite (`make
  model-test`).

Measured figures (targets are the requirements'):

| figure | measured | target | make target |
|---|---|---|---|
| tick to `result_valid`, DCT and FIR | 559 cycles (7.0 us at 80 MHz) | <= 600 cycles | `make top-tests`, `make model-test` |
| spread of that interval over all frames | 0 cycles | 0 | `make top-tests` |
| DCT model against `scipy.fft.dct(x, type=2)/64` | max 1.469 LSB over 40,018 frames | <= 2 LSB | `make model-test` |
| ISS of the DCT program against the DCT model | bit-exact, 2,018 frames | bit-exact | `make model-test` |
| Yosys generic cells, trimmed / all-ones build | 20,739 / 24,211 | reported, no threshold | `make elab` |
| `usp_xbar_rd` cells, trimmed / all-ones | 6 / 725 | reported | `make elab` |
| `usp_xbar_wr` cells, trimmed / all-ones | 6 / 258 | reported | `make elab` |
| RTL line / branch coverage over `rtl/*.v`, unit, top and random runs (17 points excluded, each with its reason) | 100 % / 100 %: 127 of 127 lines, 248 of 248 branches (93.4 % / 96.9 % before exclusions) | 90 % | `make coverage` |
| test-plan cover points hit (rotating region included) | 138 of 138 | all | `make coverage` |
| control properties proved by SymbiYosys (each also run as SVA in Verilator) | 28 | key properties | `make formal` |
| one-line RTL mutants killed (15 control, 15 datapath) | 29 of 30, 1 waived | survivors <= 2 waived | `make mutants` |
| 80 MHz on IHP SG13G2, setup, after global route, slow / fast corner | worst slack +1.20 ns / +5.78 ns | >= 0 | `make pnr` (not part of CI; `5_global_route.rpt`) |
| 80 MHz, hold, after detailed route, slow / fast | -0.21 ns (7 endpoints) / -0.19 ns (32 endpoints), all at SRAM macro inputs | >= 0 | `make pnr` (routed database, extracted with the platform's RC rules) |
| routing | every net routed, 0 router DRC violations, 34,276 cells + 5 macros on 1.8 x 1.3 mm | clean | `make pnr` |
| synthesized netlist, top-level DCT test, 6 ticks (Icarus, cell models without timing) | 6 of 6 spectra bit-exact, 203 checks | pass | `make gl-test` |
| synthesized netlist, reset from unknown state, 6 reset and 48 idle cycles | no unknown bit in 1,802 output checks | 0 | `make gl-xreset` |

The 559 cycles are 551 executed instructions plus the fixed 8 of the pipeline (specification
section 9); both programs use the same schedule (specification section 12).

The coverage, cover-point and mutant rows were measured with the rotating register region, the
RLAST-ended read bursts and the stray-beat fault in the RTL (`make coverage`, `make mutants`;
also `make rand-tests` and `make lint`). The other rows date from before those changes: `make
formal`, `make elab`, `make model-test`, the Icarus runs of `make top-tests` and `make pnr` were
not re-run with them.

CI (`.ci/run`) runs `make lint test elab coverage formal mutants`.

## Known issues

Each line: what, and why.

- Mutant C05 (`tests/mutants/mutants.tsv`) is waived: setting the loop-valid bit on a start
  pulse cannot change any program the loader accepts, since every accepted loop ends before END.
- A slave that never sends the remaining beats of a read burst it has not ended (no RLAST,
  fewer than ARLEN + 1 beats) leaves that burst outstanding: frames keep their schedule and come
  out bad, but STOPPING waits for the burst until reset. AXI gives a master no way to cancel a
  burst.
- The FIR program spends half of its 1,024 products on zero coefficients (banded matrix form);
  a shorter 16-tap schedule needs per-output register addressing that this ISA does not have
  without a generated straight-line program.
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
- Hold at 80 MHz is missed after detailed route by 0.21 ns (slow) and 0.19 ns (fast) at the
  SRAM macros' data and address inputs (large hold requirements, about 0.4 ns lost from the
  global-route estimate to extraction); setup is met with +1.7 ns. Best figure from the run
  with `HOLD_SLACK_MARGIN = 0.1`; reruns from CTS with margins 0.5 and 0.35 stopped in CTS at
  the resizer's buffer limit (RSZ-0060) with one IMEM data input still at -0.116 ns. Next
  step: a post-route hold repair with incremental re-route. `make pnr` is not part of CI.
