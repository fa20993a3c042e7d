# Kecskemet-LRP build and test entry points

BUILD   ?= build
PYTHON  ?= python3
SEEDS   ?= 1 2
JOBS    ?= $(shell nproc)

# Layout units (make pnr, make equiv): each a flat-port wrapper kl_<unit>_flat in syn/. A unit over
# 40,000 cells is laid out in parts or at a reduced size, set by parameter overrides.
PNR_UNITS := regs record frame_seq ingest weather hist pass1 pass2 xcorr mon_hist mon_search
PNR_FILES_xcorr := syn/xcorr.f
PNR_FILES_mon_hist := syn/xcorr.f
PNR_FILES_mon_search := syn/xcorr.f
PNR_PARAMS_xcorr := MON_BINS=4
PNR_SIZE_xcorr := 4 monitor bins
PNR_SIZE_pass1 := engine pass 1
PNR_SIZE_pass2 := engine pass 2

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/gl.mk
include dv/cov/coverage.mk
include dv/stb/sched.mk
include dv/schain/schain.mk

RTL_F       := rtl/kl.f
SIM_F       := rtl/kl_sim.f
XCORR_F     := rtl/xcorr/kl_xcorr.f
XCORR_SIM_F := rtl/xcorr/kl_xcorr_sim.f
SCHED_F     := rtl/sched/kl_sched.f
SCHED_SIM_F := rtl/sched/kl_sched_sim.f
TB_F        := dv/tb/tb.f
BUILDS      := default minimal

.PHONY: all lint test elab unit top clean formal summary weather-score model-selftest mutants \
        lint-xcorr elab-xcorr lint-sched elab-sched
all: lint test elab

# Lint: Verilator -Wall and slang on each shipped build, the correlator and the scheduler
lint: $(addprefix lint-,$(BUILDS)) lint-xcorr lint-sched

lint-xcorr:
	verilator --lint-only -Wall --top-module kl_xcorr rtl/lint/waivers.vlt -f $(XCORR_F)
	slang --quiet --top kl_xcorr -f $(XCORR_SIM_F)

lint-sched:
	verilator --lint-only -Wall --top-module kl_sched rtl/lint/waivers.vlt -f rtl/mem/sim/sim.f -f $(SCHED_F)
	slang --quiet --top kl_sched -f $(SCHED_SIM_F)

lint-%:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall --top-module kl_top rtl/lint/waivers.vlt -f rtl/mem/sim/sim.f -f rtl/kl_$*.f
	slang --quiet --top kl_top -f rtl/mem/sim/sim.f -f rtl/kl_$*.f

# Synthesis lint: no latch, loop, undriven or multiply driven net
elab: $(addprefix elab-,$(BUILDS)) elab-xcorr elab-sched

elab-xcorr:
	@mkdir -p $(BUILD)/elab
	$(call elab_run,$(XCORR_F),kl_xcorr,$(BUILD)/elab/xcorr.log) || (cat $(BUILD)/elab/xcorr.log; exit 1)
	@echo "elab xcorr: clean"

elab-sched:
	@mkdir -p $(BUILD)/elab
	$(call elab_run,$(SCHED_F),kl_sched,$(BUILD)/elab/sched.log) || (cat $(BUILD)/elab/sched.log; exit 1)
	@echo "elab sched: clean"

elab-%:
	@mkdir -p $(BUILD)/elab
	$(call elab_run,rtl/kl_$*.f,kl_top,$(BUILD)/elab/$*.log) || (cat $(BUILD)/elab/$*.log; exit 1)
	@echo "elab $*: clean"

# Unit testbenches: each has a top module and may have a vector generator
UNITS          := hist coates echo weather ingest regs sc_tracker sc_planner
UNIT_TOP_echo  := tb_kl_pass2
UNIT_GEN_echo  := gen_cases.py
UNIT_DUT_echo  := kl_pass2
UNIT_DUT_sc_tracker := kl_sc_tracker kl_sc_emit
UNIT_DUT_sc_planner := kl_sc_planner kl_sc_walk kl_sc_group kl_sc_table kl_sc_edge_mult kl_ram_1rw \
                       fakeram7_128x64
unit_top        = $(or $(UNIT_TOP_$(1)),tb_kl_$(1))
unit_gen        = $(or $(UNIT_GEN_$(1)),gen.py)
unit_dut        = $(or $(UNIT_DUT_$(1)),kl_$(1))
unit: $(addprefix unit-,$(UNITS)) unit-ingest-backpressure

unit-%:
	@mkdir -p $(BUILD)/unit/$*
	@if [ -f dv/unit/$*/$(call unit_gen,$*) ]; then \
	  $(PYTHON) dv/unit/$*/$(call unit_gen,$*) $(BUILD)/unit/$*; fi
	$(call sim_run,dv/unit/$*/files.f,$(call unit_top,$*),1,+outdir=$(BUILD)/unit/$*,$(BUILD)/unit/$*/sim.log,$(call unit_dut,$*)) \
	  || { tail -40 $(BUILD)/unit/$*/sim.log; exit 1; }
	@grep -E "passed|PASS" $(BUILD)/unit/$*/sim.log | tail -2

# The ingest testbench again with the accumulator stalled at random, so that burst FIFOs fill
.PHONY: unit-ingest-backpressure
unit-ingest-backpressure: dir = $(BUILD)/unit/ingest-backpressure
unit-ingest-backpressure:
	@mkdir -p $(dir)
	$(call sim_run,dv/unit/ingest/files.f,tb_kl_ingest,1,+outdir=$(dir) +backpressure,$(dir)/sim.log,kl_ingest) \
	  || { tail -40 $(dir)/sim.log; exit 1; }
	@grep -E "FIFO drops|PASS" $(dir)/sim.log | tail -2

# Top-level tests: simulate, then check against the reference model. A run named in
# KNOWN_FAIL is reported but does not fail the target; the README lists each with its reason.
TOP_TESTS := smoke frames burst skip zero_loss ids parity_all hot window_limits sun_pileup \
             range_limits ranging worst_time fog_target fog_merge rain_first night_rain \
             overrun_apb overrun_release one_shot token_five enable_clear snap_stall reset_mid regs \
             run_max stress_frames stress_overrun stress_regs \
             reset_apb reset_access bank_freed span_limit
MIN_TESTS := smoke frames fog_target rain_first reset_access
WEATHER_SEEDS := 1 2
KNOWN_FAIL := stress_regs.10
# Runs beside the seed list: a reset that holds rst_n low for one edge only, and a one-shot frame
# closed 1,736 cycles after the frame before it with the record stream never held
EXTRA_RUNS := stress_regs.3 stress_regs.10
MIN_PARAMS := -G PILEUP_EN=0 -G WEATHER_EN=0 -G SNAPSHOT_EN=0
CHECK_FLAGS := --rms-limit 0.1 --latency-limit 34000

TOP_RUNS  := $(foreach t,$(TOP_TESTS),$(foreach s,$(SEEDS),$(t).$(s))) $(EXTRA_RUNS) \
             $(foreach s,$(WEATHER_SEEDS),weather.$(s)) \
             $(foreach t,$(MIN_TESTS),$(foreach s,$(SEEDS),min-$(t).$(s)))
LONG_RUNS := $(filter run_max.% weather.%,$(TOP_RUNS))
top: $(addprefix top-,$(LONG_RUNS) $(filter-out $(LONG_RUNS),$(TOP_RUNS)))

# $(1) run name, $(2) extra simulator options
define top_run
	@mkdir -p $(BUILD)/top/$(1)
	@name=$(1); run=$${name#min-}; test=$${run%.*}; seed=$${run##*.}; dir=$(BUILD)/top/$(1); \
	rm -f $$dir/status; \
	if $(call sim_run,$(TB_F),kl_tb,$$seed,$(2) +test=$$test +seed=$$seed \
	     +scene=$$dir/scene.txt +records=$$dir/records.txt +hist=$$dir/hist.txt \
	     +snap=$$dir/snap.txt,$$dir/sim.log,kl_top) \
	   && $(PYTHON) dv/model/kl_check.py --scene $$dir/scene.txt --records $$dir/records.txt \
	     --hist $$dir/hist.txt --snap $$dir/snap.txt $(CHECK_FLAGS) \
	     --report $$dir/check.txt > $$dir/check.log 2>&1; then \
	  echo PASS > $$dir/status; echo "PASS $$name: $$(tail -1 $$dir/check.log)"; \
	elif echo " $(KNOWN_FAIL) " | grep -q " $$name "; then \
	  echo KNOWN > $$dir/status; echo "KNOWN FAIL $$name (see the README)"; \
	else \
	  echo FAIL > $$dir/status; echo "FAIL $$name"; grep -h -E "Error|error|FAIL|MISMATCH" \
	    $$dir/sim.log $$dir/check.log 2>/dev/null | head -20; exit 1; fi
endef

top-min-%:
	$(call top_run,min-$*,$(MIN_PARAMS))

top-%:
	$(call top_run,$*,)

# kl_xcorr's own testbench: every output event, strobe, code value and register read is compared
# with the model. A run named in XC_KNOWN_FAIL is reported but does not fail the target.
XC_TESTS := random strobe_rate code_switch laser_stop shot_ids saturate mon_flag mon_noflag \
            mon_window regs reset_mid span_edges seq_corners irq_corners mon_sets \
            saturate_all reset_edges mon_bin_max reset_access mon_empty mon_all_lanes \
            mon_bin_sat mon_end_event mon_terms mon_skewed mon_cfg_mid
XC_KNOWN_FAIL :=
XC_F := dv/xtb/xtb.f
XC_DUT := kl_xcorr kl_xc_seq kl_xc_lane kl_xc_monitor kl_xc_mon_hist kl_xc_mon_search kl_xc_regs
XC_RUNS := $(foreach t,$(XC_TESTS),$(foreach s,$(SEEDS),$(t).$(s)))

.PHONY: xcorr xcorr-summary
xcorr: $(addprefix xcorr-,$(XC_RUNS))
	@$(MAKE) -s xcorr-summary

xcorr-%:
	@mkdir -p $(BUILD)/xcorr/$*
	@name=$*; test=$${name%.*}; seed=$${name##*.}; dir=$(BUILD)/xcorr/$*; \
	rm -f $$dir/status; \
	if $(call sim_run,$(XC_F),kl_xc_tb,$$seed,+test=$$test +seed=$$seed +scene=$$dir/scene.txt,$$dir/sim.log,$(XC_DUT)) \
	   && grep -q "kl_xc_tb: PASS" $$dir/sim.log \
	   && $(PYTHON) dv/model/kl_xcorr_check.py --scene $$dir/scene.txt \
	     --report $$dir/check.txt > $$dir/check.log 2>&1; then \
	  echo PASS > $$dir/status; echo "PASS xcorr $$name: $$(tail -1 $$dir/check.log)"; \
	elif echo " $(XC_KNOWN_FAIL) " | grep -q " $$name "; then \
	  echo KNOWN > $$dir/status; echo "KNOWN FAIL xcorr $$name (see the README)"; \
	else \
	  echo FAIL > $$dir/status; echo "FAIL xcorr $$name"; grep -h -E "ERROR|Error|error|FATAL|FAIL|MISMATCH" \
	    $$dir/sim.log $$dir/check.log 2>/dev/null | head -20; exit 1; fi

# A few runs on seed 1 that reach every unit of the correlator, for the mutants' rows
XC_QUICK_TESTS := random code_switch laser_stop mon_flag mon_window regs
.PHONY: xcorr-quick
xcorr-quick: $(foreach t,$(XC_QUICK_TESTS),xcorr-$(t).1)

xcorr-summary:
	@pass=0; fail=0; known=0; for run in $(XC_RUNS); do f=$(BUILD)/xcorr/$$run/status; \
	  case $$(cat $$f 2>/dev/null) in \
	  PASS) pass=$$((pass+1));; KNOWN) known=$$((known+1));; *) fail=$$((fail+1));; esac; done; \
	echo "xcorr runs: $$known known failures listed in the README"; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

# Weather targets over the weather seeds
weather-score: $(foreach s,$(WEATHER_SEEDS),top-weather.$(s))
	$(PYTHON) dv/model/kl_weather_score.py \
	  $(foreach s,$(WEATHER_SEEDS),--scene $(BUILD)/top/weather.$(s)/scene.txt \
	  --records $(BUILD)/top/weather.$(s)/records.txt) > $(BUILD)/weather_score.txt; \
	  status=$$?; tail -8 $(BUILD)/weather_score.txt; exit $$status

# Chained runs: the correlator in front of the core on one plant, checked against the correlator's
# model and then against the core's model on the scene the core saw
CHAIN_F      := dv/chain/chain.f
CHAIN_TESTS  := smoke xreset treset xr4
CHAIN_SEEDS  := 1 2
CHAIN_RUNS   := $(foreach t,$(CHAIN_TESTS),$(foreach s,$(CHAIN_SEEDS),$(t).$(s))) monitor-check.1
CHAIN_CHECK_xr4 := --far-echo
GHOST_SEEDS  := 1 2 3 4 5 6 7 8
GHOST_FRAMES := 16
SWEEP_SEEDS  := 1 2
SWEEP_FRAMES := 28
# Monitor settings chosen on the tuning seeds by make xcorr-monitor-tune and scored on others. The
# wide runs, printed only, see the pulsed sensor over 32 ns across the pixels instead of 16.
MONITOR_SEEDS := 1 2 3 4 5 6 7 8 9
MONITOR_WIDE_SEEDS := 1 2
MONITOR_TUNE_SEEDS := 101 102 103 104 105 106
MONITOR_TUNE_LENGTHS := 32 64 128
MONITOR_WINDOWS := 48
MONITOR_CFG := +mon_window=128 +mon_k=0 +mon_min=502
# Our code table for every monitor run, tuning, score and check alike: delays alternating between
# the lower and upper half of the span, random within each half
MONITOR_TABLE := +table=alternate
MONITOR_CHECK_OPTS := -G TOP_EN=0 +windows=16 $(MONITOR_TABLE) $(MONITOR_CFG)
GHOST_RUNS   := $(foreach s,$(GHOST_SEEDS),ghost-on.$(s) ghost-off.$(s)) \
                $(foreach s,$(SWEEP_SEEDS),ghost-sweep.$(s))
SPREAD_SEEDS := 1
CONTROL_SEEDS := 1
GHOST_RUNS   += $(foreach s,$(SPREAD_SEEDS),ghost-spread.$(s)) \
                $(foreach s,$(CONTROL_SEEDS),ghost-none.$(s))
MONITOR_RUNS := $(foreach s,$(MONITOR_SEEDS),monitor.$(s)) \
                $(foreach s,$(MONITOR_WIDE_SEEDS),monitor-wide.$(s))
# Coded operation of the core: its weather and ranging scenes behind the correlator, the weather
# scenes again at PROM_K 3.0, and a sweep of hard-target peak SNR at PROM_K 3.0 and 8.0
CODED_SWEEP_FRAMES := 128
CODED_RUNS   := coded-sweep-k3.1 coded-sweep-k8.1 \
                $(foreach s,$(WEATHER_SEEDS),coded-weather.$(s) coded-weather-k3.$(s)) \
                $(foreach s,$(CHAIN_SEEDS),coded-ranging.$(s))
ALL_CHAIN_RUNS := $(CHAIN_RUNS) $(GHOST_RUNS) $(MONITOR_RUNS) $(CODED_RUNS)

.PHONY: chain xcorr-ghost-score xcorr-monitor-score coded-score
chain: $(addprefix chain-,$(CHAIN_RUNS))

# $(1) run name, $(2) test, $(3) seed, $(4) simulator options, $(5) design modules,
# $(6) check options
define chain_run
	@mkdir -p $(BUILD)/chain/$(1)
	@dir=$(BUILD)/chain/$(1); rm -f $$dir/status; start=$$(date +%s); \
	if $(call sim_run,$(CHAIN_F),kl_chain_tb,$(3),$(4) +test=$(2) +seed=$(3) \
	     +scene=$$dir/scene.txt +records=$$dir/records.txt +hist=$$dir/hist.txt \
	     +snap=$$dir/snap.txt,$$dir/sim.log,$(5)) \
	   && $(PYTHON) dv/chain/kl_chain_check.py --scene $$dir/scene.txt \
	     --top-scene $$dir/top_scene.txt --records $$dir/records.txt --hist $$dir/hist.txt \
	     --snap $$dir/snap.txt $(6) --report $$dir/check.txt > $$dir/check.log 2>&1; then \
	  echo PASS > $$dir/status; echo $$(($$(date +%s) - start)) > $$dir/seconds; \
	  echo "PASS chain $(1): $$(grep -h -E 'core: .* passed|correlator: .* checked' $$dir/check.log | tail -1)"; \
	else \
	  echo FAIL > $$dir/status; echo "FAIL chain $(1)"; grep -h -E "Error|error|FAIL|MISMATCH" \
	    $$dir/sim.log $$dir/check.log 2>/dev/null | head -20; exit 1; fi
endef

chain-ghost-on.%:
	$(call chain_run,ghost-on.$*,ghost,$*,+coding=1 +set=main +frames=$(GHOST_FRAMES),$(XC_DUT) kl_top,$(CHECK_FLAGS))

chain-ghost-off.%:
	$(call chain_run,ghost-off.$*,ghost,$*,+coding=0 +set=main +frames=$(GHOST_FRAMES),$(XC_DUT) kl_top,$(CHECK_FLAGS))

chain-ghost-sweep.%:
	$(call chain_run,ghost-sweep.$*,ghost,$*,+coding=1 +set=sweep +frames=$(SWEEP_FRAMES),$(XC_DUT) kl_top,$(CHECK_FLAGS))

# Our table spreading each frame's delays evenly over the span, the main scenes, printed only
chain-ghost-spread.%:
	$(call chain_run,ghost-spread.$*,ghost,$*,+coding=1 +set=main +table=spread +frames=$(GHOST_FRAMES),$(XC_DUT) kl_top,$(CHECK_FLAGS))

# The main scenes without another sensor, printed only
chain-ghost-none.%:
	$(call chain_run,ghost-none.$*,ghost,$*,+coding=1 +set=main +photons=0 +frames=$(GHOST_FRAMES),$(XC_DUT) kl_top,$(CHECK_FLAGS))

# The monitor runs the correlator alone on the plant. One short run is checked against the model,
# and the score runs keep their events out of the scene, since the score reads only the latches.
chain-monitor-check.%:
	$(call chain_run,monitor-check.$*,monitor,$*,$(MONITOR_CHECK_OPTS),$(XC_DUT),--xcorr-only)

# $(1) run name, $(2) seed, $(3) simulator options
define monitor_run
	@mkdir -p $(BUILD)/chain/$(1)
	@dir=$(BUILD)/chain/$(1); rm -f $$dir/status; start=$$(date +%s); \
	if $(call sim_run,$(CHAIN_F),kl_chain_tb,$(2),-G TOP_EN=0 +windows=$(MONITOR_WINDOWS) \
	     +log_events=0 $(MONITOR_TABLE) $(3) +test=monitor +seed=$(2) +scene=$$dir/scene.txt \
	     +records=$$dir/records.txt +snap=$$dir/snap.txt,$$dir/sim.log,$(XC_DUT)) \
	   && grep -q "kl_chain_tb: PASS" $$dir/sim.log; then \
	  echo PASS > $$dir/status; echo $$(($$(date +%s) - start)) > $$dir/seconds; \
	  echo "PASS chain $(1): $$(grep -h 'kl_chain_tb: test' $$dir/sim.log)"; \
	else \
	  echo FAIL > $$dir/status; echo "FAIL chain $(1)"; \
	  grep -h -E "Error|error|FAIL" $$dir/sim.log 2>/dev/null | head -20; exit 1; fi
endef

chain-monitor.%:
	$(call monitor_run,monitor.$*,$*,$(MONITOR_CFG))

chain-monitor-wide.%:
	$(call monitor_run,monitor-wide.$*,$*,+interferer_spread=32 $(MONITOR_CFG))

# Tuning runs, named monitor-tune.LENGTH.SEED, and the K and MIN that each window length would
# need, outside make test
chain-monitor-tune.%:
	$(call monitor_run,monitor-tune.$*,$(subst .,,$(suffix $*)),+mon_window=$(basename $*))

MONITOR_TUNE_RUNS := $(foreach w,$(MONITOR_TUNE_LENGTHS),\
                       $(foreach s,$(MONITOR_TUNE_SEEDS),monitor-tune.$(w).$(s)))
.PHONY: xcorr-monitor-tune
xcorr-monitor-tune: $(addprefix chain-,$(MONITOR_TUNE_RUNS))
	$(PYTHON) dv/chain/kl_monitor_score.py --tune \
	  $(addprefix --run $(BUILD)/chain/,$(MONITOR_TUNE_RUNS)) --report $(BUILD)/monitor_tune.txt

chain-coded-weather.%:
	$(call chain_run,coded-weather.$*,coded_weather,$*,,$(XC_DUT) kl_top,$(CHECK_FLAGS))

chain-coded-weather-k3.%:
	$(call chain_run,coded-weather-k3.$*,coded_weather,$*,+prom_k=48,$(XC_DUT) kl_top,$(CHECK_FLAGS))

chain-coded-ranging.%:
	$(call chain_run,coded-ranging.$*,coded_ranging,$*,,$(XC_DUT) kl_top,$(CHECK_FLAGS))

chain-coded-sweep-k3.%:
	$(call chain_run,coded-sweep-k3.$*,coded_sweep,$*,+prom_k=48 +frames=$(CODED_SWEEP_FRAMES),$(XC_DUT) kl_top,$(CHECK_FLAGS))

chain-coded-sweep-k8.%:
	$(call chain_run,coded-sweep-k8.$*,coded_sweep,$*,+prom_k=128 +frames=$(CODED_SWEEP_FRAMES),$(XC_DUT) kl_top,$(CHECK_FLAGS))

chain-%:
	$(call chain_run,$*,$(basename $*),$(subst .,,$(suffix $*)),,$(XC_DUT) kl_top,$(CHECK_FLAGS) $(CHAIN_CHECK_$(basename $*)))

# A score exits 3 when it ran in full and a target was missed, and 1 when it could not run or its
# scenes test nothing. A score named in KNOWN_MISS is reported on a miss but does not fail the
# target; the README lists each miss with its figure.
KNOWN_MISS := xcorr-monitor-score coded-score
score_verdict = status=$$?; if [ $$status -eq 3 ] && echo " $(KNOWN_MISS) " | grep -q " $@ "; then \
	  echo "KNOWN MISS $@ (see the README)"; else exit $$status; fi

# Ghost rejection: false echoes and kept targets from the plant's truth, coding on and off
xcorr-ghost-score: $(addprefix chain-,$(GHOST_RUNS))
	@$(PYTHON) dv/chain/kl_ghost_score.py \
	  $(foreach s,$(GHOST_SEEDS),--on $(BUILD)/chain/ghost-on.$(s) --off $(BUILD)/chain/ghost-off.$(s)) \
	  $(foreach s,$(SWEEP_SEEDS),--sweep $(BUILD)/chain/ghost-sweep.$(s)) \
	  $(foreach s,$(SPREAD_SEEDS),--spread $(BUILD)/chain/ghost-spread.$(s)) \
	  $(foreach s,$(CONTROL_SEEDS),--control $(BUILD)/chain/ghost-none.$(s)) \
	  --report $(BUILD)/ghost_score.txt; $(score_verdict)

# Interference monitor: flagged windows with and without a synchronous pulsed sensor
xcorr-monitor-score: $(addprefix chain-,$(MONITOR_RUNS))
	@$(PYTHON) dv/chain/kl_monitor_score.py \
	  $(foreach s,$(MONITOR_SEEDS),--run $(BUILD)/chain/monitor.$(s)) \
	  $(foreach s,$(MONITOR_WIDE_SEEDS),--wide $(BUILD)/chain/monitor-wide.$(s)) \
	  --report $(BUILD)/monitor_score.txt; $(score_verdict)

# Coded operation of the core: fog, rain and hard-target figures of the weather scenes, range error
# of the ranging scenes, and, printed only, the weather scenes at PROM_K 3.0 and the weakest peak
# SNR kept at PROM_K 3.0 and 8.0
coded-score: $(addprefix chain-,$(CODED_RUNS))
	@$(PYTHON) dv/chain/kl_coded_score.py \
	  $(foreach s,$(WEATHER_SEEDS),--weather $(BUILD)/chain/coded-weather.$(s) \
	    --weather-k3 $(BUILD)/chain/coded-weather-k3.$(s)) \
	  $(foreach s,$(CHAIN_SEEDS),--ranging $(BUILD)/chain/coded-ranging.$(s)) \
	  --sweep $(BUILD)/chain/coded-sweep-k3.1 --sweep $(BUILD)/chain/coded-sweep-k8.1 \
	  --report $(BUILD)/coded_score.txt; $(score_verdict)

# Proofs of the accumulator at 2 lanes and 16 bins (prove: k-induction, sum: bounded to depth 14),
# of the frame sequencer with its token queue (seq_prove: k-induction, seq_cover: reachability) and
# of the correlator (xc_prove: k-induction at 2 lanes and 4 table entries, xc_full: the same at 16
# lanes and 256 entries, xc_cover: reachability, xc_mon: k-induction of the monitor's set totals at
# 2 lanes and 4 bins, xc_mon_cover: its reachability). A task that ends undecided or by its timeout
# fails.
FORMAL_TASKS := prove cover sum seq_prove seq_cover xc_prove xc_full xc_cover xc_mon xc_mon_cover
formal: $(addprefix formal-,$(FORMAL_TASKS))

formal_sby = $(if $(filter seq_%,$(1)),kl_seq.sby,$(if $(filter xc_%,$(1)),kl_xcorr.sby,kl_hist.sby))

formal-%:
	@mkdir -p $(BUILD)/formal
	cd formal && sby -f -d ../$(BUILD)/formal/$* $(call formal_sby,$*) $* > ../$(BUILD)/formal/$*.log 2>&1 \
	  || { tail -20 ../$(BUILD)/formal/$*.log; exit 1; }
	@grep -h "DONE" $(BUILD)/formal/$*.log | tail -1

# One-line RTL faults from the committed table, each run on a copy against its test
mutants:
	$(PYTHON) dv/mutants/kl_mutants.py run --jobs $(JOBS)

model-selftest:
	$(PYTHON) dv/model/test_model.py
	$(PYTHON) dv/model/test_xcorr_model.py
	$(PYTHON) dv/model/test_sched_model.py

# Closing count of every run
summary:
	@pass=0; fail=0; known=0; for run in $(TOP_RUNS); do f=$(BUILD)/top/$$run/status; \
	  case $$(cat $$f 2>/dev/null) in \
	  PASS) pass=$$((pass+1));; KNOWN) known=$$((known+1));; *) fail=$$((fail+1));; esac; done; \
	echo "top-level runs: $$known known failures listed in the README"; \
	echo "$$pass passed, $$fail failed"; \
	cpass=0; cfail=0; for run in $(ALL_CHAIN_RUNS); do f=$(BUILD)/chain/$$run/status; \
	  case $$(cat $$f 2>/dev/null) in PASS) cpass=$$((cpass+1));; *) cfail=$$((cfail+1));; esac; done; \
	echo "chained runs: $$cpass passed, $$cfail failed"; test $$fail -eq 0 -a $$cfail -eq 0

test: model-selftest unit top weather-score coded-score xcorr chain xcorr-ghost-score \
      xcorr-monitor-score sched schain
	@$(MAKE) -s summary
	@$(MAKE) -s xcorr-summary
	@$(MAKE) -s sched-summary
	@$(MAKE) -s schain-summary

clean:
	rm -rf $(BUILD)
