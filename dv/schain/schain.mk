# kl_sched, kl_xcorr and kl_top chained on one plant with coding on. Each block is compared with
# its model, every core frame with the frame-log entry of its group, and the bench checks the
# energy bound and the targets from the plant's own record.
SCHAIN_TESTS := smoke far sreset xreset treset
SCHAIN_SEEDS := 1 2
SCHAIN_F := dv/schain/schain.f
SCHAIN_RUNS := $(foreach t,$(SCHAIN_TESTS),$(foreach s,$(SCHAIN_SEEDS),$(t).$(s)))

# Design modules started from random state: the scheduler's units as its file list names them
# and the table's macro model, the correlator's modules and the core
SCHAIN_SC_DUT = $(filter-out kl_sc_pkg %_if,$(basename $(notdir $(filter %.sv,$(shell cat rtl/sched/kl_sched.f))))) \
                fakeram7_128x64
SCHAIN_DUT = $(SCHAIN_SC_DUT) $(XC_DUT) kl_top

# What each run must contain besides the checks of every run
SCHAIN_CHECK_smoke := --require end1,end2,denied
SCHAIN_CHECK_far := --far --require end3
SCHAIN_CHECK_sreset := --require short,sched,end3
SCHAIN_CHECK_xreset := --require end3
SCHAIN_CHECK_xreset.1 := --require lost
SCHAIN_CHECK_treset := --require end3,top

.PHONY: schain schain-summary schain-targets schain-target-throughput schain-target-phase \
        schain-target-frames
schain: $(addprefix schain-,$(SCHAIN_RUNS))
	@$(MAKE) -s schain-summary

schain-%:
	@mkdir -p $(BUILD)/schain/$*
	@name=$*; test=$${name%.*}; seed=$${name##*.}; dir=$(BUILD)/schain/$*; \
	rm -f $$dir/status; start=$$(date +%s); \
	if $(call sim_run,$(SCHAIN_F),kl_schain_tb,$$seed,+test=$$test +seed=$$seed \
	     +scene=$$dir/scene.txt +sched_scene=$$dir/sched_scene.txt +records=$$dir/records.txt \
	     +hist=$$dir/hist.txt +snap=$$dir/snap.txt,$$dir/sim.log,$(SCHAIN_DUT)) \
	   && grep -q "kl_schain_tb: PASS" $$dir/sim.log \
	   && $(PYTHON) dv/schain/kl_schain_check.py --scene $$dir/scene.txt \
	     --sched-scene $$dir/sched_scene.txt --top-scene $$dir/top_scene.txt \
	     --records $$dir/records.txt --hist $$dir/hist.txt --snap $$dir/snap.txt $(CHECK_FLAGS) \
	     $(SCHAIN_CHECK_$(basename $*)) $(SCHAIN_CHECK_$*) --report $$dir/check.txt \
	     > $$dir/check.log 2>&1; then \
	  echo PASS > $$dir/status; echo $$(($$(date +%s) - start)) > $$dir/seconds; \
	  echo "PASS schain $$name in $$(cat $$dir/seconds) s: $$(grep -h 'target frames' $$dir/check.log)"; \
	else \
	  echo FAIL > $$dir/status; echo $$(($$(date +%s) - start)) > $$dir/seconds; \
	  echo "FAIL schain $$name"; grep -h -E "ERROR|Error|error|FATAL|FAIL|MISMATCH|MISS" \
	    $$dir/sim.log $$dir/check.log 2>/dev/null | head -20; exit 1; fi

schain-summary:
	@pass=0; fail=0; for run in $(SCHAIN_RUNS); do f=$(BUILD)/schain/$$run/status; \
	  case $$(cat $$f 2>/dev/null) in PASS) pass=$$((pass+1));; *) fail=$$((fail+1));; esac; done; \
	echo "schain runs: $$pass passed, $$fail failed"; test $$fail -eq 0

# Targets. Every run prints its figures and fails on a miss; these print the figures.
schain_figures = grep -h "$(1)" $(foreach r,$(2),$(BUILD)/schain/$(r)/$(3))
SCHAIN_TARGET_THROUGHPUT := $(foreach s,$(SCHAIN_SEEDS),far.$(s))

schain-target-throughput: $(addprefix schain-,$(SCHAIN_TARGET_THROUGHPUT))
	@$(call schain_figures,target throughput,$(SCHAIN_TARGET_THROUGHPUT),sim.log)

schain-target-phase: $(addprefix schain-,$(SCHAIN_RUNS))
	@$(call schain_figures,target phase,$(SCHAIN_RUNS),sim.log)
	@$(call schain_figures,target phase,$(SCHAIN_RUNS),check.log)

schain-target-frames: $(addprefix schain-,$(SCHAIN_RUNS))
	@$(call schain_figures,target frames,$(SCHAIN_RUNS),check.log)

schain-targets: schain-target-throughput schain-target-phase schain-target-frames

# Probes: runs that program the design against the bench's plan or shift the plant, so that a
# check must fail. A probe that passes fails this target.
SCHAIN_PROBES := misalign xfirst listen latency offset slot_min
SCHAIN_PROBE_RUN_misalign := treset.1
SCHAIN_PROBE_RUN_xfirst := xreset.1
SCHAIN_PROBE_RUN_listen := far.1
SCHAIN_PROBE_RUN_latency := far.1
SCHAIN_PROBE_RUN_offset := smoke.1
SCHAIN_PROBE_RUN_slot_min := far.1
SCHAIN_PROBE_CATCH_misalign := frame .* (opens at a strobe that starts no group|strobes differ|span)
SCHAIN_PROBE_CATCH_xfirst := strobes differ
SCHAIN_PROBE_CATCH_listen := after frame [0-9]+ closed
SCHAIN_PROBE_CATCH_latency := at or after the next strobe
SCHAIN_PROBE_CATCH_offset := MISS target phase
SCHAIN_PROBE_CATCH_slot_min := MISS target throughput

.PHONY: schain-probe
schain-probe: $(addprefix schain-probe-,$(SCHAIN_PROBES))

schain-probe-%:
	@mkdir -p $(BUILD)/schain/probe-$*
	@run=$(SCHAIN_PROBE_RUN_$*); test=$${run%.*}; seed=$${run##*.}; dir=$(BUILD)/schain/probe-$*; \
	$(call sim_run,$(SCHAIN_F),kl_schain_tb,$$seed,+test=$$test +seed=$$seed +probe=$* \
	  +scene=$$dir/scene.txt +sched_scene=$$dir/sched_scene.txt +records=$$dir/records.txt \
	  +hist=$$dir/hist.txt +snap=$$dir/snap.txt,$$dir/sim.log,$(SCHAIN_DUT)); \
	$(PYTHON) dv/schain/kl_schain_check.py --scene $$dir/scene.txt \
	  --sched-scene $$dir/sched_scene.txt --top-scene $$dir/top_scene.txt \
	  --records $$dir/records.txt --hist $$dir/hist.txt --snap $$dir/snap.txt \
	  $(SCHAIN_CHECK_$(basename $(SCHAIN_PROBE_RUN_$*))) --report $$dir/check.txt \
	  > $$dir/check.log 2>&1; \
	if grep -q -E "$(SCHAIN_PROBE_CATCH_$*)" $$dir/sim.log $$dir/check.log; then \
	  echo "probe $* on $$run caught: $$(grep -h -m1 -E '$(SCHAIN_PROBE_CATCH_$*)' $$dir/sim.log $$dir/check.log | head -1)"; \
	else echo "probe $* on $$run NOT caught"; exit 1; fi
