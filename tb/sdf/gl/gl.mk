# Gate-level checks of the flow's synthesized netlist of sdf_top (included by the Makefile).
# Icarus 13 with the IHP SG13G2 cell models (no timing); the netlist is make sdf-synth's, which
# is synthesized again whenever the RTL or the flow settings change.
#  sdf-gl-test:   one top-level test of tb/sdf/top/tests.txt, judged by the model's scoreboard.
#  sdf-gl-xreset: reset from unknown state, every output known from the second reset cycle on.

SDF_GL_BUILD   := $(BUILD)/sdf_gl
SDF_GL_SOURCE  := $(BUILD)/sdf_synth/results/ihp-sg13g2/sdf_top/base/1_2_yosys.v
SDF_GL_NETLIST := $(SDF_GL_BUILD)/sdf_gl_netlist.v
SDF_GL_CELLS   := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
SDF_GL_LIBS    := $(SDF_GL_CELLS)/sg13g2_stdcell.v $(SDF_GL_CELLS)/sg13g2_udp.v
SDF_GL_IVL     := $(IVERILOG) -g2012 -gno-specify
SDF_GL_TEST    ?= reset_mid
SDF_GL_TB      := tb/sdf/top/sdf_tb_src.sv tb/sdf/top/sdf_tb_cap.sv tb/sdf/top/sdf_tb_sink.sv \
                  tb/sdf/top/sdf_tb_apb.sv tb/sdf/top/tb_sdf_top.sv
SDF_GL_TB_DEPS := $(SDF_GL_TB) tb/sdf/top/tb_sdf_scenarios.svh tb/sdf/top/tests.txt

.PHONY: sdf-gl-test sdf-gl-xreset sdf-gl-netlist

sdf-gl-netlist: $(SDF_GL_NETLIST)

# The netlist's module becomes sdf_gl_netlist; tb/sdf/gl/sdf_gl_top.v stands in for sdf_top.
$(SDF_GL_NETLIST): $(SDF_GL_SOURCE) tb/sdf/gl/gl.mk
	@mkdir -p $(SDF_GL_BUILD)
	@grep -c '^module sdf_top(' $< > /dev/null \
	    || { echo "sdf-gl: no module sdf_top in $<"; exit 1; }
	@sed -e 's/^module sdf_top(/module sdf_gl_netlist(/' $< > $@

$(SDF_GL_BUILD)/top.vvp: $(SDF_GL_NETLIST) tb/sdf/gl/sdf_gl_top.v $(SDF_GL_TB_DEPS) tb/sdf/gl/gl.mk
	@echo "== iverilog tb_sdf_top on the gate-level netlist"
	@$(SDF_GL_IVL) -o $@ -I tb/sdf/top -I rtl/sdf/include -s tb_sdf_top $(SDF_GL_TB) \
	    tb/sdf/gl/sdf_gl_top.v $(SDF_GL_NETLIST) $(SDF_GL_LIBS) > $(SDF_GL_BUILD)/top.build.log 2>&1 \
	    || { grep -v 'sorry: ifnone' $(SDF_GL_BUILD)/top.build.log | tail -30; \
	         echo "sdf-gl-test: BUILD FAIL"; exit 1; }

$(SDF_GL_BUILD)/xreset.vvp: $(SDF_GL_NETLIST) tb/sdf/gl/sdf_gl_top.v tb/sdf/gl/tb_sdf_gl_xreset.sv \
    tb/sdf/gl/gl.mk
	@echo "== iverilog tb_sdf_gl_xreset on the gate-level netlist"
	@$(SDF_GL_IVL) -o $@ -s tb_sdf_gl_xreset tb/sdf/gl/tb_sdf_gl_xreset.sv tb/sdf/gl/sdf_gl_top.v \
	    $(SDF_GL_NETLIST) $(SDF_GL_LIBS) > $(SDF_GL_BUILD)/xreset.build.log 2>&1 \
	    || { grep -v 'sorry: ifnone' $(SDF_GL_BUILD)/xreset.build.log | tail -30; \
	         echo "sdf-gl-xreset: BUILD FAIL"; exit 1; }

# The test's own line of tb/sdf/top/tests.txt (plusargs and figures), run and judged as
# sdf-top-run does: the bench ends with "SIM DONE", then the scoreboard prints "TEST PASSED".
sdf-gl-test: $(SDF_GL_BUILD)/top.vvp | sdf-top-cases
	@t=$(SDF_GL_TEST); $(sdf_parse); \
	test -n "$$c" || { echo "sdf-gl-test: $$t is not in $(SDF_LIST)"; exit 1; }; \
	log=$(SDF_GL_BUILD)/$$t.log; rec=$(SDF_GL_BUILD)/$$t.rec; chk=$(SDF_GL_BUILD)/$$t.check; \
	rm -f $$rec $$chk; \
	$(VVP) -n $(SDF_GL_BUILD)/top.vvp +test=$$t +case=$(SDF_BUILD)/cases/$$c +record=$$rec $$args \
	    > $$log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q "SIM DONE" $$log; then \
	  $(PYTHON) model/sdf/sdf_check.py $$rec --test $$t $$figs > $$chk 2>&1; rc=$$?; \
	else rc=1; tail -20 $$log; fi; \
	if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$chk 2>/dev/null; then \
	  tail -12 $$chk 2>/dev/null; echo "sdf-gl-test $$t: FAIL"; \
	  if $(call is_known,sdf-gl-test); then echo "sdf-gl-test $$t: KNOWN FAIL"; exit 0; fi; \
	  exit 1; fi; \
	echo "sdf-gl-test $$t ($(SDF_GL_SOURCE)): $$(grep 'TEST PASSED' $$chk)"

sdf-gl-xreset: $(SDF_GL_BUILD)/xreset.vvp
	@log=$(SDF_GL_BUILD)/xreset.log; \
	$(VVP) -n $(SDF_GL_BUILD)/xreset.vvp > $$log 2>&1; rc=$$?; \
	if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$log; then \
	  tail -30 $$log; echo "sdf-gl-xreset: FAIL (rc=$$rc)"; \
	  if $(call is_known,sdf-gl-xreset); then echo "sdf-gl-xreset: KNOWN FAIL"; exit 0; fi; \
	  exit 1; fi; \
	echo "sdf-gl-xreset ($(SDF_GL_SOURCE)): $$(grep 'TEST PASSED' $$log)"
