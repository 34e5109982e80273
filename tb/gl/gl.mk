# Gate-level checks of the flow's synthesized netlist of usp_top (included by the Makefile).
# Icarus 13 with the IHP SG13G2 cell models (no timing) and the project's SRAM macro models.
#  gl-test:   the top-level DCT test, bit-exact against the reference model's case files.
#  gl-xreset: reset from unknown state, every control output known after reset.
# The netlist comes from a make pnr run, or from the flow's synthesis step alone if missing.

GL_BUILD    := $(BUILD)/gl
GL_NETLIST  ?= $(PNR_RUN)/results/ihp-sg13g2/usp_top/base/1_2_yosys.v
GL_CELLS    := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GL_MODELS   := tb/gl/usp_gl_sram_core.v tb/gl/RM_IHPSG13_1P_1024x16_c2_bm_bist.v \
               tb/gl/RM_IHPSG13_1P_512x64_c2_bm_bist.v
GL_TICKS    ?= 6
GL_TEST     := dct_main
GL_IVL      := $(IVERILOG) -g2012 -gno-specify
GL_LIBS     := $(GL_CELLS)/sg13g2_stdcell.v $(GL_CELLS)/sg13g2_udp.v

.PHONY: gl-test gl-xreset gl-netlist

gl-netlist: $(GL_NETLIST)

# The netlist is remade whenever an RTL file of the trimmed list, an include file or a flow
# setting is newer. The flow's synthesis does not follow include files or flow settings on
# its own, so its results are removed first.
GL_SYNTH_DIR := $(PNR_RUN)/results/ihp-sg13g2/usp_top/base
GL_RTL       := rtl/usp_trimmed.f $(shell grep '^rtl/' rtl/usp_trimmed.f) \
                $(wildcard rtl/include/*.vh rtl/include/trimmed/*.vh)
GL_FLOW      := flow/config.mk flow/constraint.sdc

$(GL_NETLIST): $(GL_RTL) $(GL_FLOW)
	@test -n "$(FLOW_HOME)" || { echo "gl: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_RUN)
	rm -f $(GL_SYNTH_DIR)/1_*
	$(MAKE) -C $(PNR_RUN) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/config.mk \
	    REPO_ROOT=$(CURDIR) NUM_CORES=$(PNR_CORES) WORK_HOME=$(CURDIR)/$(PNR_RUN) synth
	@test -s $@ || { echo "gl: the flow wrote no netlist $@"; exit 1; }

# The testbench files carry no timescale; the cell models set 1ns/10ps.
$(GL_BUILD)/top.vvp: $(GL_NETLIST) $(GL_MODELS) $(TOP_TB_FILES) tb/gl/gl.mk
	@mkdir -p $(GL_BUILD)
	@echo "== iverilog tb_top on the gate-level netlist"
	@$(GL_IVL) -o $@ -I tb/top -I rtl/include -s tb_top tb/gl/usp_gl_timescale.v \
	    $(TOP_TB_FILES) $(GL_NETLIST) $(GL_MODELS) $(GL_LIBS) > $(GL_BUILD)/top.build.log 2>&1 \
	    || { grep -v 'sorry: ifnone' $(GL_BUILD)/top.build.log | tail -30; \
	         echo "gl-test: BUILD FAIL"; exit 1; }

$(GL_BUILD)/xreset.vvp: $(GL_NETLIST) $(GL_MODELS) tb/gl/tb_gl_xreset.sv tb/gl/gl.mk
	@mkdir -p $(GL_BUILD)
	@echo "== iverilog tb_gl_xreset on the gate-level netlist"
	@$(GL_IVL) -o $@ -s tb_gl_xreset tb/gl/usp_gl_timescale.v tb/gl/tb_gl_xreset.sv \
	    $(GL_NETLIST) $(GL_MODELS) $(GL_LIBS) > $(GL_BUILD)/xreset.build.log 2>&1 \
	    || { grep -v 'sorry: ifnone' $(GL_BUILD)/xreset.build.log | tail -30; \
	         echo "gl-xreset: BUILD FAIL"; exit 1; }

# The test's own line of tb/top/tests.txt with fewer ticks (the first +ticks wins).
gl-test: $(GL_BUILD)/top.vvp | top-cases
	@t=$(GL_TEST); $(top_parse); log=$(GL_BUILD)/$$t.log; \
	$(VVP) -n $(GL_BUILD)/top.vvp +test=$$t +case=$(BUILD)/cases/$$c +ticks=$(GL_TICKS) \
	    $$args > $$log 2>&1; rc=$$?; \
	if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$log; then \
	  tail -30 $$log; echo "gl-test $$t: FAIL (rc=$$rc)"; exit 1; fi; \
	echo "gl-test $$t ($(GL_TICKS) ticks, $(GL_NETLIST)): $$(grep 'TEST PASSED' $$log)"

gl-xreset: $(GL_BUILD)/xreset.vvp
	@log=$(GL_BUILD)/xreset.log; \
	$(VVP) -n $(GL_BUILD)/xreset.vvp > $$log 2>&1; rc=$$?; \
	if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$log; then \
	  tail -30 $$log; echo "gl-xreset: FAIL (rc=$$rc)"; exit 1; fi; \
	echo "gl-xreset ($(GL_NETLIST)): $$(grep 'TEST PASSED' $$log)"
