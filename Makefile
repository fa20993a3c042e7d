# Kecskemet-LRP build and test entry points

BUILD   ?= build
PYTHON  ?= python3
SEEDS   ?= 1 2
JOBS    ?= $(shell nproc)

include tools/tools.mk
include tools/synth.mk

RTL_F       := rtl/kl.f
SIM_F       := rtl/kl_sim.f
TB_F        := dv/tb/tb.f
BUILDS      := default minimal

.PHONY: all lint test elab unit top clean
all: lint test elab

# Lint: Verilator -Wall and slang on each shipped build
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall --top-module kl_top rtl/lint/waivers.vlt -f rtl/mem/sim/sim.f -f rtl/kl_$*.f
	slang --quiet --top kl_top -f rtl/mem/sim/sim.f -f rtl/kl_$*.f

# Synthesis lint: no latch, loop, undriven or multiply driven net
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	$(call elab_run,rtl/kl_$*.f,kl_top,$(BUILD)/elab/$*.log) || (cat $(BUILD)/elab/$*.log; exit 1)
	@echo "elab $*: clean"

# Unit testbenches: each has a top module and may have a vector generator
UNITS          := hist coates echo weather ingest regs
UNIT_TOP_echo  := tb_kl_pass2
UNIT_GEN_echo  := gen_cases.py
unit_top        = $(or $(UNIT_TOP_$(1)),tb_kl_$(1))
unit_gen        = $(or $(UNIT_GEN_$(1)),gen.py)
unit: $(addprefix unit-,$(UNITS))

unit-%:
	@mkdir -p $(BUILD)/unit/$*
	@if [ -f dv/unit/$*/$(call unit_gen,$*) ]; then \
	  $(PYTHON) dv/unit/$*/$(call unit_gen,$*) $(BUILD)/unit/$*; fi
	$(call sim_run,dv/unit/$*/files.f,$(call unit_top,$*),1,+outdir=$(BUILD)/unit/$*,$(BUILD)/unit/$*/sim.log) \
	  || { tail -40 $(BUILD)/unit/$*/sim.log; exit 1; }
	@grep -E "passed|PASS" $(BUILD)/unit/$*/sim.log | tail -2

# Top-level tests: simulate, then check against the reference model
TOP_TESTS := smoke frames burst skip
TOP_RUNS  := $(foreach t,$(TOP_TESTS),$(foreach s,$(SEEDS),$(t).$(s)))
top: $(addprefix top-,$(TOP_RUNS))

top-%:
	@mkdir -p $(BUILD)/top/$*
	@test=$(word 1,$(subst ., ,$*)); seed=$(word 2,$(subst ., ,$*)); dir=$(BUILD)/top/$*; \
	$(call sim_run,$(TB_F),kl_tb,$$seed,+test=$$test +seed=$$seed +scene=$$dir/scene.txt \
	  +records=$$dir/records.txt +hist=$$dir/hist.txt +snap=$$dir/snap.txt,$$dir/sim.log) \
	  || { tail -40 $$dir/sim.log; exit 1; }
	$(PYTHON) dv/model/kl_check.py --scene $(BUILD)/top/$*/scene.txt \
	  --records $(BUILD)/top/$*/records.txt --hist $(BUILD)/top/$*/hist.txt \
	  --snap $(BUILD)/top/$*/snap.txt --rms-limit 0.1 --latency-limit 34000 \
	  --report $(BUILD)/top/$*/check.txt

model-selftest:
	$(PYTHON) dv/model/test_model.py

test: model-selftest unit top
	@echo "all tests passed"

clean:
	rm -rf $(BUILD)
