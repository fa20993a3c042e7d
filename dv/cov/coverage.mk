# Line, branch and cover point coverage of the RTL with Verilator over the unit, top-level and
# correlator tests

COV_MK := $(lastword $(MAKEFILE_LIST))

ifndef COV_MK_LOADED
COV_MK_LOADED := 1
COV_MAIN_MK   := $(firstword $(MAKEFILE_LIST))

COV_DIR       ?= $(or $(BUILD),build)/cov
COV_JOBS      ?= $(or $(JOBS),$(shell nproc))
COV_TARGET    ?= 90
COV_PLAN      ?= doc/verification.rst
VERILATOR     ?= verilator
VERILATOR_COV ?= verilator_coverage

# One model per build, compiled for the host's generic architecture. Every variable without an
# initializer, memories included, starts from the run's seed. The code that runs once (constructors
# and the table of coverage points) is compiled without optimization, because at -O1 that one
# function took longer to compile than the rest of the model.
COV_VFLAGS ?= --binary --timing --timescale 1ns/1ps --coverage-line --coverage-user --assert --x-initial unique \
              -Wno-fatal -Wno-lint -Wno-style --build-jobs $(COV_JOBS) dv/cov/tb_coverage_off.vlt \
              -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
COV_MIN_PARAMS ?= $(or $(subst -G ,-G,$(MIN_PARAMS)),-GPILEUP_EN=0 -GWEATHER_EN=0 -GSNAPSHOT_EN=0)
COV_CHECK_FLAGS ?= $(CHECK_FLAGS)

# Runs: the top-level list of the Makefile (min- runs use the minimal build), every unit and the
# correlator's list. The scheduler is not scored yet, so its unit testbenches stay out.
COV_TOP_RUNS  ?= $(or $(TOP_RUNS),$(foreach t,$(TOP_TESTS),$(foreach s,$(SEEDS),$(t).$(s))))
COV_UNITS     ?= $(filter-out sc_%,$(UNITS))
COV_XC_RUNS   ?= $(XC_RUNS)
# The longest runs come first, so that they start as soon as their model is built
COV_LONG_RUNS ?= $(filter run_max.% weather.%,$(COV_TOP_RUNS))
COV_RUN_DIRS   = $(addprefix $(COV_DIR)/run/top-,$(COV_LONG_RUNS) $(filter-out $(COV_LONG_RUNS),$(COV_TOP_RUNS))) \
                 $(addprefix $(COV_DIR)/run/unit-,$(COV_UNITS)) \
                 $(if $(filter ingest,$(COV_UNITS)),$(COV_DIR)/run/unit-ingest-backpressure) \
                 $(addprefix $(COV_DIR)/run/xcorr-,$(COV_XC_RUNS))

# Blocks scored against the target each on its own, as NAME=FILELIST
COV_BLOCKS    ?= kl_top=$(or $(RTL_F),rtl/kl.f) kl_xcorr=$(or $(XCORR_F),rtl/xcorr/kl_xcorr.f)

COV_SOURCES := $(wildcard rtl/*.f rtl/*.sv rtl/*/*.f rtl/*/*.sv rtl/*/*/*.f rtl/*/*/*.sv)
COV_TB_SRC  := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.f)
COV_XTB_SRC := $(wildcard dv/xtb/*.sv dv/xtb/*.svh dv/xtb/*.f)

.PHONY: coverage cov-clean

# Runs go through a second make, so the include may sit anywhere in the Makefile. A model that
# does not build leaves its runs without status, which the report counts as missing.
coverage:
	@mkdir -p $(COV_DIR)
	@date +%s > $(COV_DIR)/start
	@rm -rf $(COV_DIR)/run
	-$(MAKE) --no-print-directory -k -f $(COV_MAIN_MK) -f $(COV_MK) -j$(COV_JOBS) \
	  $(addsuffix /status,$(COV_RUN_DIRS))
	$(PYTHON) dv/cov/kl_cov.py --out $(COV_DIR) --target $(COV_TARGET) \
	  --exclusions dv/cov/exclusions.txt $(addprefix --block ,$(COV_BLOCKS)) \
	  --verilator-coverage $(VERILATOR_COV) --start-file $(COV_DIR)/start --plan $(COV_PLAN) \
	  $(COV_RUN_DIRS)

cov-clean:
	rm -rf $(COV_DIR)

# Models. The default build's model is built first and alone, because its runs are the longest.
$(COV_DIR)/model/top/sim: $(COV_SOURCES) $(COV_TB_SRC) $(COV_MK)
	@rm -rf $(@D); mkdir -p $(@D)
	$(VERILATOR) $(COV_VFLAGS) --top-module kl_tb -Mdir $(@D) -o sim -f $(TB_F) \
	  > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

$(COV_DIR)/model/top-min/sim: $(COV_SOURCES) $(COV_TB_SRC) $(COV_MK) | $(COV_DIR)/model/top/sim
	@rm -rf $(@D); mkdir -p $(@D)
	$(VERILATOR) $(COV_VFLAGS) $(COV_MIN_PARAMS) --top-module kl_tb -Mdir $(@D) -o sim -f $(TB_F) \
	  > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

$(COV_DIR)/model/xcorr/sim: $(COV_SOURCES) $(COV_TB_SRC) $(COV_XTB_SRC) $(COV_MK) | $(COV_DIR)/model/top/sim
	@rm -rf $(@D); mkdir -p $(@D)
	$(VERILATOR) $(COV_VFLAGS) --top-module kl_xc_tb -Mdir $(@D) -o sim -f $(or $(XC_F),dv/xtb/xtb.f) \
	  > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

$(COV_DIR)/model/unit-%/sim: $(COV_SOURCES) $(COV_MK) $(wildcard dv/unit/*/*) | $(COV_DIR)/model/top/sim
	@rm -rf $(@D); mkdir -p $(@D)
	$(VERILATOR) $(COV_VFLAGS) --top-module $(call unit_top,$*) -Mdir $(@D) -o sim \
	  -f dv/unit/$*/files.f > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

# A run always completes and leaves its verdict in status for the report to judge
# $(1) run directory, $(2) model, $(3) test, $(4) seed
define cov_top_run
	@rm -rf $(1); mkdir -p $(1)
	@$(COV_DIR)/model/$(2)/sim +verilator+seed+$(4) +verilator+rand+reset+2 +verilator+coverage+file+$(1)/coverage.dat \
	  +test=$(3) +seed=$(4) +scene=$(1)/scene.txt +records=$(1)/records.txt +hist=$(1)/hist.txt \
	  +snap=$(1)/snap.txt > $(1)/sim.log 2>&1; echo $$? > $(1)/sim.rc
	@dir=$(1); name=$${dir##*/top-}; \
	if [ "$$(cat $$dir/sim.rc)" != 0 ] || ! grep -q "kl_tb: PASS" $$dir/sim.log; then \
	  verdict=FAIL; \
	elif $(PYTHON) dv/model/kl_check.py --scene $$dir/scene.txt --records $$dir/records.txt \
	     --hist $$dir/hist.txt --snap $$dir/snap.txt $(COV_CHECK_FLAGS) \
	     --report $$dir/check.txt > $$dir/check.log 2>&1; then \
	  verdict=PASS; \
	elif echo " $(KNOWN_FAIL) " | grep -q " $$name "; then \
	  verdict=KNOWN; \
	else \
	  verdict=CHECK-FAIL; \
	fi; \
	echo $$verdict > $$dir/status; echo "coverage run $$name: $$verdict"
endef

$(COV_DIR)/run/top-min-%/status: $(COV_DIR)/model/top-min/sim cov-force
	$(call cov_top_run,$(@D),top-min,$(basename $*),$(subst .,,$(suffix $*)))

$(COV_DIR)/run/top-%/status: $(COV_DIR)/model/top/sim cov-force
	$(call cov_top_run,$(@D),top,$(basename $*),$(subst .,,$(suffix $*)))

# A correlator run is judged like make xcorr-NAME.SEED: its PASS line, then the model's check
$(COV_DIR)/run/xcorr-%/status: $(COV_DIR)/model/xcorr/sim cov-force
	@dir=$(@D); name=$*; test=$${name%.*}; seed=$${name##*.}; \
	rm -rf $$dir; mkdir -p $$dir; \
	$(COV_DIR)/model/xcorr/sim +verilator+seed+$$seed +verilator+rand+reset+2 \
	  +verilator+coverage+file+$$dir/coverage.dat +test=$$test +seed=$$seed \
	  +scene=$$dir/scene.txt > $$dir/sim.log 2>&1; echo $$? > $$dir/sim.rc; \
	if [ "$$(cat $$dir/sim.rc)" != 0 ] || ! grep -q "kl_xc_tb: PASS" $$dir/sim.log; then \
	  verdict=FAIL; \
	elif $(PYTHON) dv/model/kl_xcorr_check.py --scene $$dir/scene.txt \
	     --report $$dir/check.txt > $$dir/check.log 2>&1; then \
	  verdict=PASS; \
	elif echo " $(XC_KNOWN_FAIL) " | grep -q " $$name "; then \
	  verdict=KNOWN; \
	else \
	  verdict=CHECK-FAIL; \
	fi; \
	echo $$verdict > $$dir/status; echo "coverage run xcorr-$$name: $$verdict"

# $(1) run directory, $(2) unit, $(3) extra plusargs
define cov_unit_run
	@rm -rf $(1); mkdir -p $(1)
	@if [ -f dv/unit/$(2)/$(call unit_gen,$(2)) ]; then \
	  $(PYTHON) dv/unit/$(2)/$(call unit_gen,$(2)) $(1) > $(1)/gen.log 2>&1; fi
	@$(COV_DIR)/model/unit-$(2)/sim +verilator+seed+1 +verilator+rand+reset+2 +verilator+coverage+file+$(1)/coverage.dat \
	  +outdir=$(1) $(3) > $(1)/sim.log 2>&1; echo $$? > $(1)/sim.rc
	@if [ "$$(cat $(1)/sim.rc)" = 0 ] \
	    && grep -q -E "PASS| [1-9][0-9]* passed, 0 failed" $(1)/sim.log \
	    && ! grep -q -E "FAIL|%Error|%Fatal" $(1)/sim.log; then \
	  echo PASS > $(1)/status; else echo FAIL > $(1)/status; fi
	@echo "coverage run $(notdir $(1)): $$(cat $(1)/status)"
endef

$(COV_DIR)/run/unit-%/status: $(COV_DIR)/model/unit-%/sim cov-force
	$(call cov_unit_run,$(@D),$*,)

# The ingest testbench with the accumulator stalled, the only run that fills a burst FIFO
$(COV_DIR)/run/unit-ingest-backpressure/status: $(COV_DIR)/model/unit-ingest/sim cov-force
	$(call cov_unit_run,$(@D),ingest,+backpressure)

.PHONY: cov-force
cov-force:

.PRECIOUS: $(COV_DIR)/model/unit-%/sim

endif
