# Layout of each unit: gatesyn, then laypnr under OpenROAD-flow-scripts ($(FLOW_HOME)) with
# syn/config.mk, and eqcheck on each routed netlist. The Makefile lists the units in PNR_UNITS, any
# reduced size in PNR_PARAMS_<unit> (parameter overrides) and PNR_SIZE_<unit> (its description), and
# a file list other than syn/units.f in PNR_FILES_<unit>.

LAYPNR      ?= $(shell command -v laypnr)
EQCHECK     ?= eqcheck
PNR_DIR     ?= $(or $(BUILD),build)/pnr
PNR_CORES   ?= 4
EQUIV_WALL  ?= 3600
PNR_CONFIG  := $(abspath syn/config.mk)
PNR_MACROS  := fakeregfile_128x64 fakeram7_2048x39
PNR_LIBS     = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/, \
                 asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz $(addsuffix .lib,$(PNR_MACROS)))

pnr_top      = kl_$(1)_flat
pnr_work     = $(abspath $(PNR_DIR)/$(1))
pnr_results  = $(call pnr_work,$(1))/flow/results/asap7/$(call pnr_top,$(1))/base
pnr_size     = $(or $(PNR_SIZE_$(1)),full)
pnr_files    = $(or $(PNR_FILES_$(1)),syn/units.f)

.PHONY: pnr equiv pnr-check

pnr-check:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || { echo "pnr: FLOW_HOME names no flow"; exit 1; }
	@test -n "$(LAYPNR)" || { echo "pnr: laypnr not found"; exit 1; }
	@command -v $(SYNTH) >/dev/null || { echo "pnr: $(SYNTH) not found"; exit 1; }

# Every unit is laid out even after one fails, and the summary then fails on its missing reports
pnr: pnr-check
	@$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_UNITS)); status=$$?; \
	$(PYTHON) syn/pnr_summary.py $(PNR_DIR) $(foreach unit,$(PNR_UNITS),"$(unit)=$(call pnr_size,$(unit))") \
	  > $(PNR_DIR)/summary.txt; summary=$$?; cat $(PNR_DIR)/summary.txt; \
	test $$status -eq 0 && test $$summary -eq 0

# Synthesis with stages and reference, then the flow from the netlist on; the -o options keep
# the flow from synthesizing again. The flow's own make runs serially and stops at its first
# error, whatever -j and -k the caller gave, because its steps are not safe to run in parallel.
pnr-%: pnr-check
	@rm -rf $(call pnr_work,$*)
	@mkdir -p $(call pnr_work,$*)/synth $(call pnr_results,$*)
	$(SYNTH) tools/synth.tcl $(call pnr_work,$*)/synth $(call pnr_files,$*) $(PNR_CORES) $(call pnr_top,$*) \
	  $(PNR_PARAMS_$*) equiv > $(call pnr_work,$*)/synth/synth.log 2>&1 \
	  || { tail -20 $(call pnr_work,$*)/synth/synth.log; exit 1; }
	cp $(call pnr_work,$*)/synth/$(call pnr_top,$*).v $(call pnr_results,$*)/1_2_yosys.v
	cp syn/kl_top.sdc $(call pnr_results,$*)/1_2_yosys.sdc
	$(MAKE) --no-print-directory -j1 -S -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	  WORK_HOME=$(call pnr_work,$*)/flow DESIGN_NAME=$(call pnr_top,$*) \
	  SYNTH_NETLIST_FILES=$(call pnr_work,$*)/synth/$(call pnr_top,$*).v \
	  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
	  -o $(call pnr_results,$*)/1_2_yosys.v -o $(call pnr_results,$*)/1_2_yosys.sdc \
	  finish > $(call pnr_work,$*)/flow.log 2>&1 \
	  || { tail -30 $(call pnr_work,$*)/flow.log; exit 1; }
	@echo "pnr $*: $$(tr '\n' ' ' < $(call pnr_work,$*)/flow/reports/asap7/$(call pnr_top,$*)/base/6_signoff.rpt)"

# Equivalence of each routed netlist with its RTL. eqcheck refuses inputs in its working folder,
# so they are copied one folder below it. Exit 0 is a proof; anything else fails.
equiv: $(addprefix equiv-,$(PNR_UNITS))

equiv-%:
	@test -s $(call pnr_results,$*)/6_final.v || { echo "equiv $*: no routed netlist, run make pnr-$*"; exit 1; }
	@rm -rf $(call pnr_work,$*)/equiv
	@mkdir -p $(call pnr_work,$*)/equiv/in
	@cp -r $(call pnr_work,$*)/synth/ref.v $(call pnr_work,$*)/synth/ref.v.boxes \
	  $(call pnr_work,$*)/synth/stages $(call pnr_work,$*)/equiv/in/
	@cp $(call pnr_results,$*)/6_final.v $(call pnr_work,$*)/equiv/in/net.v
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(call pnr_top,$*)'"; \
	  echo "verilog_design2_top: '$(call pnr_top,$*)'"; \
	  echo "liberty_files: [$$(echo $(PNR_LIBS) | sed 's/ /, /g')]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "report_json: equiv.json"; \
	  echo "budget_wall_s: $(EQUIV_WALL)"; } > $(call pnr_work,$*)/equiv/job.yaml
	@cd $(call pnr_work,$*)/equiv && $(EQCHECK) --config job.yaml > equiv.log 2>&1; status=$$?; \
	  tail -3 equiv.log; echo "equiv $*: exit $$status"; test $$status -eq 0
