# kl_sched's own testbench on the mirror and laser plant: every output, register read and APB
# response is compared with the reference model, and the bench checks the energy bound and the
# targets from the plant's own record. A run named in SC_KNOWN_FAIL is reported but does not fail
# the target.
SC_TESTS := lock drift period_jump stall mirror_ok energy cap_lower region_edges slot_min_floor \
            swap skips completion completion_overlap log_overflow emissions reset_mid collisions \
            edge_meetings throughput phase phase50 lock_time landing_lead
SC_KNOWN_FAIL :=
SC_F := dv/stb/stb.f
SC_DUT := kl_sched kl_sc_tracker kl_sc_planner kl_sc_walk kl_sc_group kl_sc_table kl_sc_edge_mult \
          kl_sc_governor kl_sc_emit kl_sc_regs kl_sync kl_ram_1rw fakeram7_128x64
SC_RUNS := $(foreach t,$(SC_TESTS),$(foreach s,$(SEEDS),$(t).$(s)))

.PHONY: sched sched-summary sched-plant sched-targets sched-target-throughput sched-target-phase \
        sched-target-phase50 sched-target-fault sched-target-lock sched-target-energy
sched: $(addprefix sched-,$(SC_RUNS))
	@$(MAKE) -s sched-summary

sched-%:
	@mkdir -p $(BUILD)/sched/$*
	@name=$*; test=$${name%.*}; seed=$${name##*.}; dir=$(BUILD)/sched/$*; \
	rm -f $$dir/status; start=$$(date +%s); \
	if $(call sim_run,$(SC_F),kl_sc_tb,$$seed,+test=$$test +seed=$$seed +scene=$$dir/scene.txt,$$dir/sim.log,$(SC_DUT)) \
	   && grep -q "kl_sc_tb: PASS" $$dir/sim.log \
	   && $(PYTHON) dv/model/kl_sched_check.py --scene $$dir/scene.txt \
	     --report $$dir/check.txt > $$dir/check.log 2>&1; then \
	  echo PASS > $$dir/status; echo $$(($$(date +%s) - start)) > $$dir/seconds; \
	  echo "PASS sched $$name: $$(tail -1 $$dir/check.log)"; \
	elif echo " $(SC_KNOWN_FAIL) " | grep -q " $$name "; then \
	  echo KNOWN > $$dir/status; echo "KNOWN FAIL sched $$name (see the README)"; \
	else \
	  echo FAIL > $$dir/status; echo "FAIL sched $$name"; grep -h -E "ERROR|Error|error|FATAL|FAIL|MISMATCH|MISS" \
	    $$dir/sim.log $$dir/check.log 2>/dev/null | head -20; exit 1; fi

sched-summary:
	@pass=0; fail=0; known=0; for run in $(SC_RUNS); do f=$(BUILD)/sched/$$run/status; \
	  case $$(cat $$f 2>/dev/null) in \
	  PASS) pass=$$((pass+1));; KNOWN) known=$$((known+1));; *) fail=$$((fail+1));; esac; done; \
	echo "sched runs: $$known known failures listed in the README"; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

# The plant alone: the mirror's crossings and drive times, and the meter against brute force
sched-plant:
	@mkdir -p $(BUILD)/sched/plant
	$(SIM) $(SIM_FLAGS) -f dv/stb/plant.f --top kl_sc_plant_test --seed 1 +seed=1 \
	  > $(BUILD)/sched/plant/sim.log 2>&1 || { tail -20 $(BUILD)/sched/plant/sim.log; exit 1; }
	@grep -q "kl_sc_plant_test: PASS" $(BUILD)/sched/plant/sim.log \
	  || { grep -E "ERROR|FAIL" $(BUILD)/sched/plant/sim.log | head -20; exit 1; }
	@grep "kl_sc_plant_test:" $(BUILD)/sched/plant/sim.log

# Targets. Each run prints its figures and fails on a miss; these print the figures of the runs.
sc_figures = grep -h "kl_sc_tb: $(1)" $(foreach r,$(2),$(BUILD)/sched/$(r)/sim.log)
SC_TARGET_THROUGHPUT := $(foreach s,$(SEEDS),throughput.$(s))
SC_TARGET_PHASE := $(foreach s,$(SEEDS),phase.$(s))
SC_TARGET_PHASE50 := phase50.1
SC_TARGET_FAULT := $(foreach s,$(SEEDS),stall.$(s) mirror_ok.$(s))
SC_TARGET_LOCK := $(foreach s,$(SEEDS),lock_time.$(s))

sched-target-throughput: $(addprefix sched-,$(SC_TARGET_THROUGHPUT))
	@$(call sc_figures,target throughput,$(SC_TARGET_THROUGHPUT))

sched-target-phase: $(addprefix sched-,$(SC_TARGET_PHASE))
	@$(call sc_figures,target phase,$(SC_TARGET_PHASE))

sched-target-phase50: $(addprefix sched-,$(SC_TARGET_PHASE50))
	@$(call sc_figures,target phase,$(SC_TARGET_PHASE50))

sched-target-fault: $(addprefix sched-,$(SC_TARGET_FAULT))
	@$(call sc_figures,target fault,$(SC_TARGET_FAULT))

sched-target-lock: $(addprefix sched-,$(SC_TARGET_LOCK))
	@$(call sc_figures,target lock,$(SC_TARGET_LOCK))

# The energy bound is checked in every run
sched-target-energy: $(addprefix sched-,$(SC_RUNS))
	@$(call sc_figures,energy bound,$(SC_RUNS))

sched-targets: sched-target-throughput sched-target-phase sched-target-phase50 sched-target-fault \
               sched-target-lock sched-target-energy

# Probes: runs that program the design against the bench's plan, or mislead the bench, so that
# the energy bound or a target must fail. A probe that passes fails this target.
SC_PROBES := cap landing lead offset slot_min timeout lock ok
SC_PROBE_RUN_cap := cap_lower.1
SC_PROBE_RUN_landing := region_edges.1
SC_PROBE_RUN_lead := landing_lead.1
SC_PROBE_RUN_offset := phase.1
SC_PROBE_RUN_slot_min := throughput.1
SC_PROBE_RUN_timeout := stall.1
SC_PROBE_RUN_lock := lock_time.1
SC_PROBE_RUN_ok := mirror_ok.1

.PHONY: sched-probe
sched-probe: $(addprefix sched-probe-,$(SC_PROBES))

sched-probe-%:
	@mkdir -p $(BUILD)/sched/probe-$*
	@run=$(SC_PROBE_RUN_$*); test=$${run%.*}; seed=$${run##*.}; dir=$(BUILD)/sched/probe-$*; \
	$(call sim_run,$(SC_F),kl_sc_tb,$$seed,+test=$$test +seed=$$seed +probe=$* +scene=$$dir/scene.txt,$$dir/sim.log,$(SC_DUT)); \
	if grep -q "kl_sc_tb: FAIL" $$dir/sim.log && grep -q -E "MISS target|more than its cap" $$dir/sim.log; then \
	  echo "probe $* on $$run caught: $$(grep -h -m1 -E 'MISS target|more than its cap' $$dir/sim.log | sed 's/^ERROR: [^ ]* //')"; \
	else echo "probe $* on $$run NOT caught"; exit 1; fi
