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

    make lint test elab

- `make lint`: Verilator `-Wall` and slang on both builds, verible format check. Waivers are
  listed with their reasons in the Makefile and next to each inline `lint_off`.
- `make test`: the model's pytest suite, every unit test (seeds 1 and 2, random initial
  state, assertions on), every top-level test on both builds, the main DCT test under Icarus,
  and the byte comparison of the trimmed and all-ones runs.
- `make elab`: Yosys elaboration of both builds (no latch, no combinational loop, no undriven
  or multiply driven net) and the cell-count report.
- `make unit-<name>`, `make top-run/<mask>/<test>`: one test.
- `make pnr`: the OpenROAD flow (release only, not part of CI).

`.ci/run` installs what the checks use and runs the test command from a fresh clone.

## Status

FIGURES_AND_STATUS

## Known issues

KNOWN_ISSUES
