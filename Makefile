# ============================================================================
# Makefile
# Lint, test, elaboration, synthesis and mutant runs
# ============================================================================

include tools/tools.mk

BUILD      := build
TOP        := vmt_top
RTL_F      := rtl/vmt_top.f
MACROS     := $(sort $(wildcard dv/macros/*.sv))
CHECKERS   := $(sort $(filter-out dv/checkers/vmt_cal_% dv/checkers/vmt_pix_%,$(wildcard dv/checkers/*.sv)))
RTL_SRCS   := $(shell cat $(RTL_F))
SEED       ?= 1
ROOT       := $(CURDIR)
PYPATH     := $(ROOT)/dv/model:$(ROOT)/dv/tb:$(ROOT)/dv/unit

# cases of a cocotb module, for modules that run one case per job
test_cases  = $(shell sed -n '/^@cocotb.test/{n;s/^async def \(test_[A-Za-z0-9_]*\).*/\1/p;}' $(1))

# seconds of a job that runs no simulator, kept in its folder as job.seconds
job_start   = @mkdir -p $(1) && date +%s > $(1)/job.start
job_end     = @echo $$(( $$(date +%s) - $$(cat $(1)/job.start) )) > $(1)/job.seconds

.PHONY: all ci ci-times lint test elab formal coverage test-model test-unit test-top synth mutants clean

all: ci

# The longest jobs come first, so that make -j starts them early: the long
# cases of every block, the formal proofs, the coverage builds, the other
# tests, the mutants and last lint and elaboration. The file lists are made
# before the rest, because make passes over a job whose input is still being
# made and comes back to it only after every later job has started. The long
# cases are named by variables further down, hence the second expansion.
.SECONDEXPANSION:
ci: $(BUILD)/sim/top.f $(BUILD)/cal/sim/top.f $(BUILD)/pix/sim/top.f .WAIT \
    $$(PIX_CASES) $$(TOP_LONG) $$(CAL_CASES) formal coverage cal-coverage test cal-test mutants cal-mutants \
    lint elab cal-ci pix-ci

# ============================================================================
# Lint
# ============================================================================
lint: $(BUILD)/lint/done

$(BUILD)/lint/done: $(RTL_SRCS) $(MACROS) $(CHECKERS)
	$(call job_start,$(BUILD)/lint)
	for f in $(RTL_SRCS) $(MACROS) $(CHECKERS); do verible-verilog-format --verify $$f || exit 1; done
	verilator --lint-only -Wall --top-module $(TOP) $(RTL_SRCS) $(MACROS)
	slang --quiet --top $(TOP) $(RTL_SRCS) $(MACROS)
	verilator --lint-only -Wall --top-module $(TOP) \
	  $(RTL_SRCS) $(MACROS) $(CHECKERS)
	slang --quiet --top $(TOP) $(RTL_SRCS) $(MACROS) $(CHECKERS)
	$(call job_end,$(BUILD)/lint)
	@touch $@

# ============================================================================
# Elaboration checks
# ============================================================================
elab:
	$(call job_start,$(BUILD)/elab)
	$(call gatesyn_elab,$(TOP),$(RTL_F),$(MACROS))
	$(call job_end,$(BUILD)/elab)

# ============================================================================
# Simulation
# ============================================================================
$(BUILD)/sim/top.f: $(RTL_F) $(RTL_SRCS) $(MACROS) $(CHECKERS)
	@mkdir -p $(dir $@)
	cat $(RTL_F) > $@
	for f in $(MACROS) $(CHECKERS); do echo $$f >> $@; done

UNIT_BENCHES := ident track gather counter
TOP_TESTS    := $(basename $(notdir $(sort $(wildcard dv/tb/test_top_*.py))))
TOP_SPLIT    := test_top_targets test_top_recovery test_top_review
TOP_CASES    := $(foreach t,$(TOP_SPLIT),$(foreach c,$(call test_cases,dv/tb/$(t).py),$(BUILD)/top/$(t)/$(c)/results.xml))
TOP_MODULES  := $(foreach t,$(filter-out $(TOP_SPLIT),$(TOP_TESTS)),$(BUILD)/top/$(t)/results.xml)

# longest first: the target runs, the modules of several cases, the other cases
TOP_LONG     := $(filter $(BUILD)/top/test_top_targets/%,$(TOP_CASES))
TOP_RESULTS  := $(TOP_LONG) $(TOP_MODULES) $(filter-out $(TOP_LONG),$(TOP_CASES))

test: test-model test-unit test-top
	$(PYTHON) dv/check_results.py \
	  $(foreach u,$(UNIT_BENCHES),$(BUILD)/unit/$(u)/results.xml) $(TOP_RESULTS)

test-model:
	$(call job_start,$(BUILD)/model)
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model
	$(call job_end,$(BUILD)/model)

test-unit: $(foreach u,$(UNIT_BENCHES),$(BUILD)/unit/$(u)/results.xml)

$(BUILD)/unit/ident/results.xml: dv/unit/ident/files.f $(RTL_SRCS) dv/unit/ident/*.py dv/model/*.py
	$(call cocotb_run,$(BUILD)/unit/ident,dv/unit/ident/files.f,vmt_ident,test_ident,$(ROOT)/dv/unit/ident:$(PYPATH),$(SEED))

$(BUILD)/unit/track/results.xml: dv/unit/track/files.f $(RTL_SRCS) dv/unit/track/*.py dv/model/*.py
	$(call cocotb_run,$(BUILD)/unit/track,dv/unit/track/files.f,vmt_track_pool,test_track_pool,$(ROOT)/dv/unit/track:$(PYPATH),$(SEED))

$(BUILD)/unit/gather/results.xml: dv/unit/gather/files.f $(RTL_SRCS) dv/unit/gather/*.py dv/model/*.py
	$(call cocotb_run,$(BUILD)/unit/gather,dv/unit/gather/files.f,vmt_gather,test_gather,$(ROOT)/dv/unit/gather:$(PYPATH),$(SEED))

$(BUILD)/unit/counter/results.xml: dv/unit/counter/files.f $(RTL_SRCS) dv/unit/counter/*.py dv/unit/vmt_bench.py
	$(call cocotb_run,$(BUILD)/unit/counter,dv/unit/counter/files.f,vmt_regs_counter,test_counter,$(ROOT)/dv/unit/counter:$(PYPATH),$(SEED))

test-top: $(TOP_RESULTS)

$(BUILD)/top/%/results.xml: dv/tb/%.py $(BUILD)/sim/top.f $(wildcard dv/tb/*.py) $(wildcard dv/model/*.py)
	$(call cocotb_run,$(BUILD)/top/$*,$(BUILD)/sim/top.f,$(TOP),$*,$(PYPATH),$(SEED))

# one case of a long module, in a folder named after the case
$(TOP_CASES): export COCOTB_TEST_FILTER = [.]$(notdir $(@D))$$
$(TOP_CASES): $(BUILD)/top/%/results.xml: $(BUILD)/sim/top.f $(wildcard dv/tb/*.py) $(wildcard dv/model/*.py)
	$(call cocotb_run,$(BUILD)/top/$*,$(BUILD)/sim/top.f,$(TOP),$(notdir $(patsubst %/,%,$(dir $*))),$(PYPATH),$(SEED))

clean:
	rm -rf $(BUILD)

# seconds of every job found in the build folder, longest first
ci-times:
	@$(PYTHON) dv/check_results.py --times $(BUILD)

# ============================================================================
# Synthesis at the slow corner
# ============================================================================
FLOW_HOME   ?= /opt/orfs/flow
ASAP7_LIB   := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS   := $(addprefix $(ASAP7_LIB)/,\
                 asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                 asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                 fakeram7_256x32.lib fakeram7_128x64.lib fakeram7_256x256.lib \
                 fakeram7_64x256.lib fakeram7_2048x39.lib)
PERIOD_PS   := 2500

synth:
	@mkdir -p $(BUILD)/synth
	$(call synth_run,$(TOP),$(RTL_F),syn/vmt_top.sdc,$(BUILD)/synth,$(SLOW_LIBS),$(PERIOD_PS),syn/slack_waivers.txt)

# ============================================================================
# Mutants
# ============================================================================
# Every mutant is a job of its own, so that make's job slots bound the
# simulations, and the report reads every outcome.
MUTANT_IDS  := $(shell awk -F'\t' '/^M[0-9]/ {print $$1}' dv/mutants/mutants.tsv)
MUTANT_DEPS := dv/mutants/run.py $(RTL_SRCS) $(MACROS) $(CHECKERS) \
               $(wildcard dv/tb/*.py dv/unit/*.py dv/unit/*/*.py dv/model/*.py)

mutants: $(foreach m,$(MUTANT_IDS),$(BUILD)/mutants/$(m).outcome)
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --report

$(BUILD)/mutants/%.outcome: dv/mutants/mutants.tsv $(MUTANT_DEPS)
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --ids $*

# ============================================================================
# Formal proof of the decision ring at four slots
# ============================================================================
formal:
	$(call job_start,$(BUILD)/formal)
	sby -f --prefix $(BUILD)/formal/vmt_decision formal/vmt_decision.sby
	sby -f --prefix $(BUILD)/formal/M19 formal/mutants/M19_equiv.sby
	sby -f --prefix $(BUILD)/formal/M33 formal/mutants/M33_equiv.sby
	$(call job_end,$(BUILD)/formal)

# ============================================================================
# Line and branch coverage under Verilator
# ============================================================================
coverage: $(BUILD)/sim/top.f
	VMT_XINGS=2000 BUILD=$(BUILD) dv/coverage.sh $(BUILD)/sim/top.f

# ============================================================================
# Gate-level simulation of the synthesized netlist
# ============================================================================
GL_NETLIST  := $(BUILD)/synth/$(TOP).v
GL_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS    := $(sort $(wildcard $(GL_CELL_DIR)/*RVT*.v)) $(GL_CELL_DIR)/empty.v

.PHONY: gl gl-top gl-reset

gl: gl-top gl-reset

$(GL_NETLIST): $(RTL_SRCS)
	@echo "$@ is missing or older than the RTL: run make synth first"; exit 1

$(BUILD)/gl/netlist.f: $(GL_NETLIST) $(MACROS)
	@mkdir -p $(dir $@)
	printf '%s\n' $(GL_CELLS) $(GL_NETLIST) $(MACROS) > $@

gl-top: $(BUILD)/gl/netlist.f
	$(call gl_cocotb_run,$(BUILD)/gl/top,$(BUILD)/gl/netlist.f,$(TOP),test_gl_top,$(ROOT)/dv/gl:$(PYPATH),$(SEED))
	$(PYTHON) dv/check_results.py $(BUILD)/gl/top/results.xml

gl-reset: $(BUILD)/gl/netlist.f dv/gl/vmt_gl_reset_tb.sv
	$(call gl_sim_run,$(BUILD)/gl/reset,$(BUILD)/gl/netlist.f,dv/gl/vmt_gl_reset_tb.sv,vmt_gl_reset_tb)
	@grep "^reset check:" $(BUILD)/gl/reset/sim.log

# ============================================================================
# Layout and equivalence, unit by unit
# ============================================================================
include tools/pnr.mk

PNR_UNITS             := regs spy decision track_pool gather align dispatch ident
PNR_PARAMS_track_pool := ENGINES=2
PNR_PARTS_align       := lane_fifo

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-eq-,$(PNR_UNITS))

# Units run one after another, so that a single layout holds the cores.
pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; done; \
	$(PYTHON) tools/check_pnr.py $(BUILD)/pnr $(PNR_UNITS) || status=1; exit $$status

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	$(call pnr_layout,$*,$(PNR_PARAMS_$*),$(RTL_F),$(SLOW_LIBS),$(BUILD)/pnr/$*,$(PNR_PARTS_$*))
	$(call pnr_equivalence,$*,$(SLOW_LIBS),$(BUILD)/pnr/$*,$(PNR_PARTS_$*))

# Proves an existing layout again, for example after a change of the job.
$(addprefix pnr-eq-,$(PNR_UNITS)): pnr-eq-%:
	$(call pnr_equivalence,$*,$(SLOW_LIBS),$(BUILD)/pnr/$*,$(PNR_PARTS_$*))

# ============================================================================
# Calorimeter trigger
# ============================================================================
CAL_TOP      := vmt_cal_top
CAL_RTL_F    := rtl/cal/vmt_cal_top.f
CAL_RTL_SRCS := $(shell cat $(CAL_RTL_F))
CAL_CHECKERS := $(sort $(wildcard dv/checkers/vmt_cal_*.sv))
CAL_PYPATH   := $(ROOT)/dv/cal/model:$(ROOT)/dv/cal/tb
CAL_KNOWN    := dv/cal/known_issues.txt
CAL_UNITS    := $(sort $(notdir $(wildcard dv/cal/unit/*)))
CAL_TESTS    := $(basename $(notdir $(sort $(wildcard dv/cal/tb/test_cal_*.py))))
CAL_SPLIT    := test_cal_targets test_cal_recovery
CAL_RUNS     := $(foreach t,$(CAL_SPLIT),$(foreach c,$(call test_cases,dv/cal/tb/$(t).py),$(BUILD)/cal/top/$(t)/$(c)/results.xml))

# the runs of 20,000 crossings first, so that make -j starts them early
CAL_LONG     := $(filter %/test_targets_l64/results.xml %/test_targets_l200/results.xml \
                  %/test_target_recovery/results.xml,$(CAL_RUNS))
CAL_CASES    := $(CAL_LONG) $(filter-out $(CAL_LONG),$(CAL_RUNS))
CAL_RESULTS  := $(CAL_CASES) \
                $(foreach t,$(filter-out $(CAL_SPLIT),$(CAL_TESTS)),$(BUILD)/cal/top/$(t)/results.xml) \
                $(foreach u,$(CAL_UNITS),$(BUILD)/cal/unit/$(u)/results.xml) \
                $(BUILD)/cal/unit/sort_jet/results.xml

.PHONY: cal-ci cal-lint cal-test cal-test-model cal-elab cal-formal cal-synth cal-mutants cal-coverage

# As in ci, the file list first and the long cases next, because make passes
# over a job whose input is still being made until every later job has started.
cal-ci: $(BUILD)/cal/sim/top.f .WAIT $(CAL_CASES) cal-coverage cal-test cal-mutants cal-formal \
        cal-lint cal-elab

cal-lint: $(BUILD)/cal/lint/done

$(BUILD)/cal/lint/done: $(CAL_RTL_SRCS) $(MACROS) $(CAL_CHECKERS)
	$(call job_start,$(BUILD)/cal/lint)
	for f in $(filter rtl/cal/%,$(CAL_RTL_SRCS)) $(CAL_CHECKERS); do \
	  verible-verilog-format --verify $$f || exit 1; done
	verilator --lint-only -Wall --top-module $(CAL_TOP) $(CAL_RTL_SRCS) $(MACROS)
	slang --quiet --top $(CAL_TOP) $(CAL_RTL_SRCS) $(MACROS)
	verilator --lint-only -Wall --top-module $(CAL_TOP) $(CAL_RTL_SRCS) $(MACROS) $(CAL_CHECKERS)
	slang --quiet --top $(CAL_TOP) $(CAL_RTL_SRCS) $(MACROS) $(CAL_CHECKERS)
	$(call job_end,$(BUILD)/cal/lint)
	@touch $@

cal-elab:
	$(call job_start,$(BUILD)/cal/elab)
	$(call gatesyn_elab,$(CAL_TOP),$(CAL_RTL_F),$(MACROS))
	$(call job_end,$(BUILD)/cal/elab)

cal-test-model:
	$(call job_start,$(BUILD)/cal/model)
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/cal/model
	$(call job_end,$(BUILD)/cal/model)

cal-test: cal-test-model $(CAL_RESULTS)
	$(PYTHON) dv/check_results.py --known $(CAL_KNOWN) $(CAL_RESULTS)

$(BUILD)/cal/sim/top.f: $(CAL_RTL_F) $(CAL_RTL_SRCS) $(MACROS) $(CAL_CHECKERS)
	@mkdir -p $(dir $@)
	cat $(CAL_RTL_F) > $@
	for f in $(MACROS) $(CAL_CHECKERS); do echo $$f >> $@; done

.SECONDEXPANSION:
$(BUILD)/cal/unit/%/results.xml: dv/cal/unit/%/files.f $$(wildcard dv/cal/unit/$$*/*.py) $(CAL_RTL_SRCS) $(CAL_CHECKERS)
	$(call cocotb_run,$(BUILD)/cal/unit/$*,dv/cal/unit/$*/files.f,vmt_cal_$*,test_$*,$(ROOT)/dv/cal/unit/$*:$(CAL_PYPATH),$(SEED))

# the sorter again with the jet finder's parameters
$(BUILD)/cal/unit/sort_jet/results.xml: dv/cal/unit/sort/files_jet.f dv/cal/unit/sort/files.f $(wildcard dv/cal/unit/sort/*.py) $(CAL_RTL_SRCS) $(CAL_CHECKERS)
	$(call cocotb_run,$(BUILD)/cal/unit/sort_jet,dv/cal/unit/sort/files_jet.f,vmt_cal_sort,test_sort,$(ROOT)/dv/cal/unit/sort:$(CAL_PYPATH),$(SEED))

$(BUILD)/cal/top/%/results.xml: dv/cal/tb/%.py $(BUILD)/cal/sim/top.f $(wildcard dv/cal/tb/*.py) $(wildcard dv/cal/model/*.py)
	$(call cocotb_run,$(BUILD)/cal/top/$*,$(BUILD)/cal/sim/top.f,$(CAL_TOP),$*,$(CAL_PYPATH),$(SEED))

$(CAL_CASES): export COCOTB_TEST_FILTER = [.]$(notdir $(@D))$$
$(CAL_CASES): $(BUILD)/cal/top/%/results.xml: $(BUILD)/cal/sim/top.f $(wildcard dv/cal/tb/*.py) $(wildcard dv/cal/model/*.py)
	$(call cocotb_run,$(BUILD)/cal/top/$*,$(BUILD)/cal/sim/top.f,$(CAL_TOP),$(notdir $(patsubst %/,%,$(dir $*))),$(CAL_PYPATH),$(SEED))

CAL_SYNTH_UNITS := u_align,u_grid,u_egamma,u_jet,u_eg_sort,u_jet_sort,u_sums,u_frame,u_regs,u_spy

cal-coverage: $(BUILD)/cal/sim/top.f
	BLOCK=cal BUILD=$(BUILD) dv/coverage.sh $(BUILD)/cal/sim/top.f

CAL_MUTANT_IDS  := $(shell awk -F'\t' '/^C[0-9]/ {print $$1}' dv/cal/mutants/mutants.tsv)
CAL_MUTANT_DEPS := dv/mutants/run.py $(CAL_RTL_SRCS) $(MACROS) $(CAL_CHECKERS) \
                   $(wildcard dv/cal/tb/*.py dv/cal/unit/*/*.py dv/cal/model/*.py)

cal-mutants: $(foreach m,$(CAL_MUTANT_IDS),$(BUILD)/cal/mutants/$(m).outcome)
	$(PYTHON) dv/mutants/run.py --table dv/cal/mutants/mutants.tsv --build $(BUILD)/cal/mutants --report

$(BUILD)/cal/mutants/%.outcome: dv/cal/mutants/mutants.tsv $(CAL_MUTANT_DEPS)
	$(PYTHON) dv/mutants/run.py --table dv/cal/mutants/mutants.tsv --build $(BUILD)/cal/mutants --ids $*

CAL_PROOFS := $(basename $(notdir $(sort $(wildcard formal/cal/mutants/*.sby))))

cal-formal:
	$(call job_start,$(BUILD)/cal/formal)
	sby -f --prefix $(BUILD)/cal/formal/vmt_cal_frame_fifo formal/cal/vmt_cal_frame_fifo.sby
	sby -f --prefix $(BUILD)/cal/formal/vmt_cal_frame_queue formal/cal/vmt_cal_frame_queue.sby
	sby -f --prefix $(BUILD)/cal/formal/vmt_cal_align formal/cal/vmt_cal_align.sby
	for proof in $(CAL_PROOFS); do \
	  sby -f --prefix $(BUILD)/cal/formal/$$proof formal/cal/mutants/$$proof.sby || exit 1; done
	$(call job_end,$(BUILD)/cal/formal)

cal-synth:
	@mkdir -p $(BUILD)/cal/synth
	$(call synth_run,$(CAL_TOP),$(CAL_RTL_F),syn/vmt_cal_top.sdc,$(BUILD)/cal/synth,$(SLOW_LIBS),$(PERIOD_PS),syn/cal_slack_waivers.txt,$(CAL_SYNTH_UNITS))

# ============================================================================
# Calorimeter layout and equivalence, unit by unit
# ============================================================================
CAL_PNR_UNITS            := regs spy frame sums eg_sort jet_sort egamma jet grid align
CAL_PNR_TOP_eg_sort      := vmt_cal_sort
CAL_PNR_TOP_jet_sort     := vmt_cal_sort
CAL_PNR_PARTS_align      := cal_lane_fifo

# the parameters of u_eg_sort and u_jet_sort in vmt_cal_top
CAL_PNR_PARAMS_eg_sort   := INPUTS=32 KEY_W=10 POS_W=8 DATA_W=2
CAL_PNR_PARAMS_jet_sort  := INPUTS=8 KEY_W=15 POS_W=6 DATA_W=1

# Units with wide lane or window buses take a die of this side in um, with a
# pin place on its edge for every port.
CAL_PNR_DIE_align        := 360
CAL_PNR_DIE_grid         := 230
CAL_PNR_DIE_spy          := 270
CAL_PNR_DIE_egamma       := 120
CAL_PNR_DIE_jet          := 100

cal_pnr_top = $(or $(CAL_PNR_TOP_$(1)),vmt_cal_$(1))

.PHONY: cal-pnr $(addprefix cal-pnr-,$(CAL_PNR_UNITS)) $(addprefix cal-pnr-eq-,$(CAL_PNR_UNITS))

cal-pnr:
	@status=0; for unit in $(CAL_PNR_UNITS); do \
	  $(MAKE) --no-print-directory cal-pnr-$$unit || status=1; done; \
	$(PYTHON) tools/check_pnr.py $(BUILD)/cal/pnr $(CAL_PNR_UNITS) || status=1; exit $$status

$(addprefix cal-pnr-,$(CAL_PNR_UNITS)): cal-pnr-%:
	$(call pnr_layout,$*,$(CAL_PNR_PARAMS_$*),$(CAL_RTL_F),$(SLOW_LIBS),$(BUILD)/cal/pnr/$*,$(CAL_PNR_PARTS_$*),$(call cal_pnr_top,$*),syn/vmt_cal_top.sdc,$(CAL_PNR_DIE_$*))
	$(call pnr_equivalence,$*,$(SLOW_LIBS),$(BUILD)/cal/pnr/$*,$(CAL_PNR_PARTS_$*),$(call cal_pnr_top,$*))

$(addprefix cal-pnr-eq-,$(CAL_PNR_UNITS)): cal-pnr-eq-%:
	$(call pnr_equivalence,$*,$(SLOW_LIBS),$(BUILD)/cal/pnr/$*,$(CAL_PNR_PARTS_$*),$(call cal_pnr_top,$*))

# ============================================================================
# Calorimeter gate-level simulation
# ============================================================================
CAL_GL_NETLIST := $(BUILD)/cal/synth/$(CAL_TOP).v
CAL_GL_PYPATH  := $(ROOT)/dv/cal/gl:$(CAL_PYPATH)

.PHONY: cal-gl cal-gl-top cal-gl-reset

cal-gl: cal-gl-top cal-gl-reset

$(CAL_GL_NETLIST): $(CAL_RTL_SRCS)
	@echo "$@ is missing or older than the RTL: run make cal-synth first"; exit 1

$(BUILD)/cal/gl/netlist.f: $(CAL_GL_NETLIST) $(MACROS)
	@mkdir -p $(dir $@)
	printf '%s\n' $(GL_CELLS) $(CAL_GL_NETLIST) $(MACROS) > $@

cal-gl-top: $(BUILD)/cal/gl/netlist.f
	$(call gl_cocotb_run,$(BUILD)/cal/gl/top,$(BUILD)/cal/gl/netlist.f,$(CAL_TOP),test_cal_gl_top,$(CAL_GL_PYPATH),$(SEED))
	$(PYTHON) dv/check_results.py --known $(CAL_KNOWN) $(BUILD)/cal/gl/top/results.xml

cal-gl-reset: $(BUILD)/cal/gl/netlist.f dv/cal/gl/vmt_cal_gl_reset_tb.sv
	$(call gl_sim_run,$(BUILD)/cal/gl/reset,$(BUILD)/cal/gl/netlist.f,dv/cal/gl/vmt_cal_gl_reset_tb.sv,vmt_cal_gl_reset_tb)
	@grep "^reset check:" $(BUILD)/cal/gl/reset/sim.log

# ============================================================================
# Pixel readout
# ============================================================================
PIX_TOP      := vmt_pix_top
PIX_RTL_F    := rtl/pix/vmt_pix_top.f
PIX_RTL_SRCS := $(shell cat $(PIX_RTL_F))
PIX_CHECKERS := $(sort $(wildcard dv/checkers/vmt_pix_*.sv))
PIX_PYPATH   := $(ROOT)/dv/pix/model:$(ROOT)/dv/pix/tb
PIX_KNOWN    := dv/pix/known_issues.txt
PIX_UNITS    := $(sort $(notdir $(wildcard dv/pix/unit/*)))
PIX_TESTS    := $(basename $(notdir $(sort $(wildcard dv/pix/tb/test_pix_*.py))))
PIX_SPLIT    := $(basename $(notdir $(sort $(wildcard dv/pix/tb/test_pix_targets*.py))))
PIX_CASES    := $(foreach t,$(PIX_SPLIT),$(foreach c,$(call test_cases,dv/pix/tb/$(t).py),$(BUILD)/pix/top/$(t)/$(c)/results.xml))
PIX_RESULTS  := $(PIX_CASES) \
                $(foreach t,$(filter-out $(PIX_SPLIT),$(PIX_TESTS)),$(BUILD)/pix/top/$(t)/results.xml) \
                $(foreach u,$(PIX_UNITS),$(BUILD)/pix/unit/$(u)/results.xml)

.PHONY: pix-ci pix-lint pix-test pix-test-model pix-elab pix-formal pix-synth pix-mutants \
        pix-coverage

# As in cal-ci, the file list first and the long cases next.
pix-ci: $(BUILD)/pix/sim/top.f .WAIT $(PIX_CASES) pix-test pix-mutants pix-formal pix-lint \
        pix-elab

pix-lint: $(BUILD)/pix/lint/done

$(BUILD)/pix/lint/done: $(PIX_RTL_SRCS) $(MACROS) $(PIX_CHECKERS)
	@mkdir -p $(dir $@)
	for f in $(filter rtl/pix/%,$(PIX_RTL_SRCS)) $(PIX_CHECKERS); do \
	  verible-verilog-format --verify $$f || exit 1; done
	verilator --lint-only -Wall --top-module $(PIX_TOP) $(PIX_RTL_SRCS) $(MACROS)
	slang --quiet --top $(PIX_TOP) $(PIX_RTL_SRCS) $(MACROS)
	verilator --lint-only -Wall --top-module $(PIX_TOP) $(PIX_RTL_SRCS) $(MACROS) $(PIX_CHECKERS)
	slang --quiet --top $(PIX_TOP) $(PIX_RTL_SRCS) $(MACROS) $(PIX_CHECKERS)
	@touch $@

pix-elab:
	$(call gatesyn_elab,$(PIX_TOP),$(PIX_RTL_F),$(MACROS))

PIX_PROOFS := $(basename $(notdir $(sort $(wildcard formal/pix/mutants/*.sby))))

pix-formal:
	@mkdir -p $(BUILD)/pix/formal
	sby -f --prefix $(BUILD)/pix/formal/vmt_pix_column_fifo formal/pix/vmt_pix_column_fifo.sby
	sby -f --prefix $(BUILD)/pix/formal/vmt_pix_trigger formal/pix/vmt_pix_trigger.sby
	sby -f --prefix $(BUILD)/pix/formal/vmt_pix_region formal/pix/vmt_pix_region.sby
	for proof in $(PIX_PROOFS); do \
	  sby -f --prefix $(BUILD)/pix/formal/$$proof formal/pix/mutants/$$proof.sby || exit 1; done

pix-test-model:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/pix/model

pix-test: pix-test-model $(PIX_RESULTS)
	$(PYTHON) dv/check_results.py --known $(PIX_KNOWN) $(PIX_RESULTS)

$(BUILD)/pix/sim/top.f: $(PIX_RTL_F) $(PIX_RTL_SRCS) $(MACROS) $(PIX_CHECKERS)
	@mkdir -p $(dir $@)
	cat $(PIX_RTL_F) > $@
	for f in $(MACROS) $(PIX_CHECKERS); do echo $$f >> $@; done

$(BUILD)/pix/unit/%/results.xml: dv/pix/unit/%/files.f $$(wildcard dv/pix/unit/$$*/*.py) $(PIX_RTL_SRCS) $(PIX_CHECKERS)
	$(call cocotb_run,$(BUILD)/pix/unit/$*,dv/pix/unit/$*/files.f,vmt_pix_$*,test_$*,$(ROOT)/dv/pix/unit/$*:$(PIX_PYPATH),$(SEED))

$(BUILD)/pix/top/%/results.xml: dv/pix/tb/%.py $(BUILD)/pix/sim/top.f $(wildcard dv/pix/tb/*.py) $(wildcard dv/pix/model/*.py)
	$(call cocotb_run,$(BUILD)/pix/top/$*,$(BUILD)/pix/sim/top.f,$(PIX_TOP),$*,$(PIX_PYPATH),$(SEED))

$(PIX_CASES): export COCOTB_TEST_FILTER = [.]$(notdir $(@D))$$
$(PIX_CASES): $(BUILD)/pix/top/%/results.xml: $(BUILD)/pix/sim/top.f $(wildcard dv/pix/tb/*.py) $(wildcard dv/pix/model/*.py)
	$(call cocotb_run,$(BUILD)/pix/top/$*,$(BUILD)/pix/sim/top.f,$(PIX_TOP),$(notdir $(patsubst %/,%,$(dir $*))),$(PIX_PYPATH),$(SEED))

PIX_SYNTH_UNITS := u_regs,u_bx,u_trigger,u_builder,g_column[0],g_column[1],g_column[2],g_column[3],g_column[4],g_column[5],g_column[6],g_column[7]

pix-coverage: $(BUILD)/pix/sim/top.f
	BLOCK=pix BUILD=$(BUILD) dv/coverage.sh $(BUILD)/pix/sim/top.f

PIX_MUTANT_IDS  := $(shell awk -F'\t' '/^P[0-9]/ {print $$1}' dv/pix/mutants/mutants.tsv)
PIX_MUTANT_DEPS := dv/mutants/run.py $(PIX_RTL_SRCS) $(MACROS) $(PIX_CHECKERS) \
                   $(wildcard dv/pix/tb/*.py dv/pix/unit/*/*.py dv/pix/model/*.py)

pix-mutants: $(foreach m,$(PIX_MUTANT_IDS),$(BUILD)/pix/mutants/$(m).outcome)
	$(PYTHON) dv/mutants/run.py --table dv/pix/mutants/mutants.tsv --build $(BUILD)/pix/mutants --report

$(BUILD)/pix/mutants/%.outcome: dv/pix/mutants/mutants.tsv $(PIX_MUTANT_DEPS)
	$(PYTHON) dv/mutants/run.py --table dv/pix/mutants/mutants.tsv --build $(BUILD)/pix/mutants --ids $*

pix-synth:
	@mkdir -p $(BUILD)/pix/synth
	$(call synth_run,$(PIX_TOP),$(PIX_RTL_F),syn/vmt_pix_top.sdc,$(BUILD)/pix/synth,$(SLOW_LIBS),$(PERIOD_PS),syn/pix_slack_waivers.txt,$(PIX_SYNTH_UNITS))
