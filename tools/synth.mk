# Synthesis of kl_top and kl_xcorr at the ASAP7 slow corner

SYNTH         ?= gatesyn
SYNTH_DIR     ?= $(or $(BUILD),build)/synth
SYNTH_F       ?= rtl/kl_default.f
SYNTH_XCORR_F ?= rtl/xcorr/kl_xcorr.f
SYNTH_THREADS ?= $(shell nproc)

# Whole blocks are built to 0.8 of the period by the estimate, because static timing counts wide
# fan-outs unbuffered. Layout units keep the full period.
SYNTH_AIM     ?= 0.8
SYNTH_SEED    ?= 0

# A run fails below this worst static slack, in ps
SYNTH_MIN_SLACK ?= 0
SYNTH_REPORTS := results estimate cells memories design_rules paths units unit_paths

# $(call synth_run,OUT_DIR,FILE_LIST,TOP,UNIT_COUNT)
define synth_run
	@mkdir -p $(1)
	@rm -f $(addprefix $(1)/,$(addsuffix .txt,$(SYNTH_REPORTS)))
	@start=$$(date +%s); \
	$(SYNTH) tools/synth.tcl $(1) $(2) $(SYNTH_THREADS) $(3) aim=$(SYNTH_AIM) seed=$(SYNTH_SEED) \
	  > $(1)/synth.log 2>&1 \
	  || { tail -20 $(1)/synth.log; exit 1; }; \
	echo "synth $(3): $$(( $$(date +%s) - start )) s" > $(1)/time.txt
	@for report in $(SYNTH_REPORTS); do \
	  test -s $(1)/$$report.txt || { echo "synth $(3): $$report.txt missing"; exit 1; }; done
	@grep -q "^worst slack" $(1)/results.txt || { echo "synth $(3): no slack in results.txt"; exit 1; }
	@awk 'NR > 1 { units++; if (NF < 5) bad = 1 } END { exit bad || units != $(4) }' $(1)/units.txt \
	  || { echo "synth $(3): units.txt incomplete"; exit 1; }
	@grep -h "FLOW-040\|Warning" $(1)/synth.log; cat $(1)/results.txt $(1)/units.txt
	@awk '/^worst slack/ { slack = $$3 } /^area/ { area = $$2 } /^cells/ { cells = $$2 } \
	  END { printf "synth $(3): worst slack %.1f ps, area %.1f um2, %d cells\n", slack, area, cells }' \
	  $(1)/results.txt
	@awk -v least='$(SYNTH_MIN_SLACK)' 'BEGIN { bad = least !~ /^-?[0-9]+(\.[0-9]+)?$$/ } \
	  /^worst slack/ { lines++; if ($$0 ~ /^worst slack -?[0-9]+(\.[0-9]+)?$$/) slack = $$3 + 0; else bad = 1 } \
	  END { exit bad || lines != 1 || slack < least + 0 }' $(1)/results.txt \
	  || { echo "FAIL synth $(3): worst slack below $(SYNTH_MIN_SLACK) ps, or not read"; exit 1; }
endef

.PHONY: synth synth-top synth-xcorr
synth: synth-top synth-xcorr

synth-top:
	$(call synth_run,$(SYNTH_DIR),$(SYNTH_F),kl_top,12)

synth-xcorr:
	$(call synth_run,$(SYNTH_DIR)/xcorr,$(SYNTH_XCORR_F),kl_xcorr,19)
