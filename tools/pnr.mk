# ============================================================================
# pnr.mk
# Unit synthesis, router flow and equivalence commands
# ============================================================================

FLOW_HOME    ?= /opt/orfs/flow
PNR_CORES    ?= 4
PNR_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# ----------------------------------------------------------------------------
# synthesis and layout of one unit: $(1) unit, $(2) top parameters,
# $(3) file list, $(4) libraries, $(5) output folder, $(6) proof parts,
# $(7) top module (vmt_UNIT when empty), $(8) constraints (syn/vmt_top.sdc
# when empty), $(9) side of a square die in um (sized by utilization when
# empty). The netlists sit one folder below the job file because the
# equivalence checker refuses inputs in its working folder.
#
# A part is a module that is synthesized once with the ports of its text, laid
# out as shared copies and proved once on its own. The reference of the unit
# then holds the parts as black boxes.
# ----------------------------------------------------------------------------
pnr_keep  = $(if $(1),$(foreach m,$(1),--keep vmt_$(m)) --keep-ports)
pnr_boxes = $(foreach m,$(1),--blackbox vmt_$(m))
pnr_hook  = $(if $(1),OPENROAD_HIERARCHICAL=1 PRE_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_parts.tcl,PRE_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_clocks.tcl)
pnr_top   = $(or $(2),vmt_$(1))
pnr_sdc   = $(or $(1),syn/vmt_top.sdc)

define pnr_part_ref
	$(GATESYN) ref --top vmt_$(1) $(foreach l,$(2),--lib $(l)) \
	  --findings $(4)/eq/ref_$(1).found -o $(4)/eq/ref_$(1).v -f $(3) > $(4)/ref_$(1).log 2>&1 \
	  || (tail -20 $(4)/ref_$(1).log; exit 1)

endef

define pnr_layout
	rm -rf $(5)
	mkdir -p $(5)/eq
	$(GATESYN) --top $(call pnr_top,$(1),$(7)) $(foreach p,$(2),-G $(p)) $(foreach l,$(4),--lib $(l)) \
	  $(foreach c,$(PNR_DONT_USE),--dont-use '$(c)') --sdc $(call pnr_sdc,$(8)) $(call pnr_keep,$(6)) \
	  --same-polarity --stages $(5)/eq/stages --threads $(PNR_CORES) \
	  -o $(5)/eq/synth.v -f $(3) > $(5)/synth.log 2>&1 || (tail -20 $(5)/synth.log; exit 1)
	$(GATESYN) ref --top $(call pnr_top,$(1),$(7)) $(foreach p,$(2),-G $(p)) $(foreach l,$(4),--lib $(l)) \
	  $(call pnr_boxes,$(6)) --findings $(5)/eq/ref.found -o $(5)/eq/ref.v -f $(3) > $(5)/ref.log 2>&1 \
	  || (tail -20 $(5)/ref.log; exit 1)
	$(foreach m,$(6),$(call pnr_part_ref,$(m),$(4),$(3),$(5)))
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/$(5)/flow PNR_TOP=$(call pnr_top,$(1),$(7)) PNR_UNIT=$(1) \
	  PNR_SDC=$(CURDIR)/$(call pnr_sdc,$(8)) $(if $(9),PNR_DIE_SIDE=$(9)) \
	  PNR_NETLIST=$(CURDIR)/$(5)/eq/synth.v OPENROAD_EXE=$(LAYPNR) $(call pnr_hook,$(6)) \
	  POST_CTS_TCL=$(CURDIR)/tools/pnr_hold.tcl POST_DETAIL_ROUTE_TCL=$(CURDIR)/tools/pnr_wiring.tcl \
	  NUM_CORES=$(PNR_CORES) \
	  finish > $(5)/flow.log 2>&1 || (tail -20 $(5)/flow.log; exit 1)
endef

# ----------------------------------------------------------------------------
# equivalence of the routed netlist: $(1) unit, $(2) libraries,
# $(3) output folder, $(4) proof parts, $(5) top module (vmt_UNIT when
# empty). With parts, the unit job reads the routed netlist without the
# modules of the parts, which its reference holds as boxes, and each part has
# a job of its own on the same routed netlist.
# ----------------------------------------------------------------------------
pnr_eq_libs = $(foreach l,$(1),'$(l)',)

define pnr_part_job
	sed -e 's|@TOP@|vmt_$(1)|' -e "s|@LIBS@|$(call pnr_eq_libs,$(2))|" -e 's|, *\]|]|' \
	  -e 's|eq/ref\.v|eq/ref_$(1).v|g' -e 's|eq/report\.json|eq/report_$(1).json|' \
	  -e 's|eq/eq\.log|eq/eq_$(1).log|' tools/pnr_eq.yaml > $(3)/eq_$(1).yaml
	cd $(3) && $(EQCHECK) --config eq_$(1).yaml > eq_$(1).out 2>&1; echo $$? > eq_$(1).rc

endef

define pnr_equivalence
	cp $(3)/flow/results/asap7/$(1)/base/6_final.v $(3)/eq/routed.v
	$(if $(4),awk '$(foreach m,$(4),/^module vmt_$(m) /{skip=1} )!skip{print} skip&&/^endmodule/{skip=0}' \
	  $(3)/eq/routed.v > $(3)/eq/routed_top.v)
	sed -e 's|@TOP@|$(call pnr_top,$(1),$(5))|' -e "s|@LIBS@|$(call pnr_eq_libs,$(2))|" -e 's|, *\]|]|' \
	  $(if $(4),-e 's|eq/routed\.v|eq/routed_top.v|') tools/pnr_eq.yaml > $(3)/eq.yaml
	rm -f $(3)/eq*.rc $(3)/eq_*.yaml
	cd $(3) && $(EQCHECK) --config eq.yaml > eq.out 2>&1; echo $$? > eq.rc
	$(foreach m,$(4),$(call pnr_part_job,$(m),$(2),$(3)))
	$(PYTHON) tools/check_pnr.py $(dir $(3)) $(1)
endef
