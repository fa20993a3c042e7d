# Synthesis of the default build at the ASAP7 slow corner, timed against syn/kl_top.sdc

SYNTH         ?= gatesyn
SYNTH_DIR     ?= $(or $(BUILD),build)/synth
SYNTH_F       ?= rtl/kl_default.f
SYNTH_THREADS ?= $(shell nproc)
SYNTH_REPORTS := results estimate cells memories design_rules paths units unit_paths

.PHONY: synth
synth:
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(addprefix $(SYNTH_DIR)/,$(addsuffix .txt,$(SYNTH_REPORTS)))
	$(SYNTH) tools/synth.tcl $(SYNTH_DIR) $(SYNTH_F) $(SYNTH_THREADS) > $(SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -20 $(SYNTH_DIR)/synth.log; exit 1; }
	@for report in $(SYNTH_REPORTS); do \
	  test -s $(SYNTH_DIR)/$$report.txt || { echo "synth: $$report.txt missing"; exit 1; }; done
	@grep -q "^worst slack" $(SYNTH_DIR)/results.txt || { echo "synth: no slack in results.txt"; exit 1; }
	@awk 'NR > 1 { units++; if (NF < 5) bad = 1 } END { exit bad || units != 12 }' $(SYNTH_DIR)/units.txt \
	  || { echo "synth: units.txt incomplete"; exit 1; }
	@grep -h "FLOW-040\|Warning" $(SYNTH_DIR)/synth.log; cat $(SYNTH_DIR)/results.txt $(SYNTH_DIR)/units.txt
