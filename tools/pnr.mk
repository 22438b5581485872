# ============================================================================
# pnr.mk
# Unit synthesis, router flow and equivalence commands
# ============================================================================

FLOW_HOME    ?= /opt/orfs/flow
PNR_CORES    ?= 4
PNR_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# ----------------------------------------------------------------------------
# synthesis and layout of one unit: $(1) unit, $(2) top parameters,
# $(3) file list, $(4) libraries, $(5) output folder. The netlists sit one
# folder below the job file because the equivalence checker refuses inputs in
# its working folder.
# ----------------------------------------------------------------------------
define pnr_layout
	rm -rf $(5)
	mkdir -p $(5)/eq
	$(GATESYN) --top vmt_$(1) $(foreach p,$(2),-G $(p)) $(foreach l,$(4),--lib $(l)) \
	  $(foreach c,$(PNR_DONT_USE),--dont-use '$(c)') --sdc syn/vmt_top.sdc \
	  --same-polarity --stages $(5)/eq/stages --threads $(PNR_CORES) \
	  -o $(5)/eq/synth.v -f $(3) > $(5)/synth.log 2>&1 || (tail -20 $(5)/synth.log; exit 1)
	$(GATESYN) ref --top vmt_$(1) $(foreach p,$(2),-G $(p)) $(foreach l,$(4),--lib $(l)) \
	  --findings $(5)/eq/ref.found -o $(5)/eq/ref.v -f $(3) > $(5)/ref.log 2>&1 \
	  || (tail -20 $(5)/ref.log; exit 1)
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/$(5)/flow PNR_TOP=vmt_$(1) PNR_UNIT=$(1) \
	  PNR_NETLIST=$(CURDIR)/$(5)/eq/synth.v OPENROAD_EXE=$(LAYPNR) \
	  PRE_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_clocks.tcl \
	  POST_DETAIL_ROUTE_TCL=$(CURDIR)/tools/pnr_wiring.tcl NUM_CORES=$(PNR_CORES) \
	  finish > $(5)/flow.log 2>&1 || (tail -20 $(5)/flow.log; exit 1)
endef

# ----------------------------------------------------------------------------
# equivalence of the routed netlist: $(1) unit, $(2) libraries,
# $(3) output folder
# ----------------------------------------------------------------------------
define pnr_equivalence
	cp $(3)/flow/results/asap7/$(1)/base/6_final.v $(3)/eq/routed.v
	sed -e 's|@TOP@|vmt_$(1)|' \
	  -e "s|@LIBS@|$(foreach l,$(2),'$(l)',)|" -e 's|, *\]|]|' \
	  tools/pnr_eq.yaml > $(3)/eq.yaml
	rm -f $(3)/eq.rc
	cd $(3) && $(EQCHECK) --config eq.yaml > eq.out 2>&1; echo $$? > eq.rc
	$(PYTHON) tools/check_pnr.py $(dir $(3)) $(1)
endef
