# ============================================================================
# tools.mk
# Commands of the simulator, synthesis and equivalence tools
# ============================================================================

POPPY      ?= poppy
GATESYN    ?= gatesyn
EQCHECK    ?= eqcheck
LAYPNR     ?= /usr/local/bin/laypnr
PYTHON     ?= python3

COCOTB_VPI  = $(shell cocotb-config --lib-name-path vpi icarus)
COCOTB_PY   = $(shell cocotb-config --python-bin)
COCOTB_GPI  = $(shell cocotb-config --libpython);$(shell cocotb-config --pygpi-entry-point)

# ----------------------------------------------------------------------------
# cocotb run: $(1) build dir, $(2) file list, $(3) top, $(4) test module,
# $(5) python path, $(6) seed. The simulator exits non-zero on a failed
# assertion, so its code is kept beside the results, and the run's wall time
# in seconds beside that.
# ----------------------------------------------------------------------------
define cocotb_run
	@mkdir -p $(1)
	@rm -f $(1)/results.xml $(1)/sim.seconds
	start=$$(date +%s); \
	COCOTB_TEST_MODULES=$(4) COCOTB_TOPLEVEL=$(3) COCOTB_RANDOM_SEED=$(6) \
	COCOTB_RESULTS_FILE=$(1)/results.xml PYTHONPATH=$(5) \
	PYGPI_PYTHON_BIN=$(COCOTB_PY) GPI_USERS="$(COCOTB_GPI)" \
	$(POPPY) sim --timescale 1ns/1ps -vpi $(COCOTB_VPI) -f $(2) --top $(3) \
	  --two-state=random:$(6) --two-state-module $(3) > $(1)/sim.log 2>&1; \
	  echo $$? > $(1)/sim.rc; echo $$(( $$(date +%s) - start )) > $(1)/sim.seconds
endef

# ----------------------------------------------------------------------------
# structural checks: no latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------
define gatesyn_elab
	$(GATESYN) lint --top $(1) --rules chip --no-latches $(foreach m,$(3),--ours $(m)) -f $(2)
endef

# ----------------------------------------------------------------------------
# synthesis at the slow corner: $(1) top, $(2) file list, $(3) sdc,
# $(4) output folder, $(5) libraries, $(6) period in ps, $(7) slack waivers,
# $(8) unit instances, comma-separated (the processor's when empty)
# ----------------------------------------------------------------------------
define synth_run
	@mkdir -p $(4)
	$(GATESYN) tools/synth.tcl $(1) $(2) $(3) $(4) $(5) > $(4)/synth.log 2>&1 \
	  || (tail -30 $(4)/synth.log; exit 1)
	$(PYTHON) tools/check_synth.py $(4) $(6) $(7) $(8)
endef

# ----------------------------------------------------------------------------
# gate-level runs: as cocotb_run but started from X, and a plain testbench
# with $(1) build dir, $(2) file list, $(3) testbench, $(4) top. The cell
# models' timing checks are off because the netlist carries no delays.
# ----------------------------------------------------------------------------
define gl_cocotb_run
	@mkdir -p $(1)
	@rm -f $(1)/results.xml
	COCOTB_TEST_MODULES=$(4) COCOTB_TOPLEVEL=$(3) COCOTB_RANDOM_SEED=$(6) \
	COCOTB_RESULTS_FILE=$(1)/results.xml PYTHONPATH=$(5) \
	PYGPI_PYTHON_BIN=$(COCOTB_PY) GPI_USERS="$(COCOTB_GPI)" \
	$(POPPY) sim --timescale 1ns/1ps -nospecify -vpi $(COCOTB_VPI) -f $(2) --top $(3) \
	  > $(1)/sim.log 2>&1; \
	  echo $$? > $(1)/sim.rc
endef

define gl_sim_run
	@mkdir -p $(1)
	$(POPPY) sim --timescale 1ns/1ps -nospecify -f $(2) $(3) --top $(4) \
	  > $(1)/sim.log 2>&1 || (tail -20 $(1)/sim.log; exit 1)
endef
