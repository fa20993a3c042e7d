# Commands of the simulator, synthesis lint, synthesis, router and equivalence checker.
# Everything outside tools/ reaches these tools only through the variables below.

SIM        ?= poppy sim
SIM_FLAGS  ?= --timescale 1ns/1ps
# Flops and memories of the design under test start from values drawn from the run's seed, so a
# test fails where the logic relies on an initial value. The rest of the bench stays four-state.
sim_start   = --two-state=random:$(1) $(addprefix --two-state-module ,$(2))
# $(call sim_run,FILELIST,TOP,SEED,EXTRA,LOG,DUT_MODULES)
sim_run     = $(if $(strip $(6)),,$(error sim_run: no design module for the random start state)) \
              $(SIM) $(SIM_FLAGS) -f $(1) --top $(2) --seed $(3) $(call sim_start,$(3),$(6)) $(4) \
              > $(5) 2>&1

ELAB       ?= gatesyn lint
MACRO_MODELS := rtl/mem/sim/fakeregfile_128x64.sv rtl/mem/sim/fakeram7_2048x39.sv \
                rtl/mem/sim/fakeram7_128x64.sv
ELAB_FLAGS ?= --rules chip --no-latches --check-all $(addprefix --ours ,$(MACRO_MODELS)) \
              --blackbox fakeregfile_128x64 --blackbox fakeram7_2048x39 \
              --blackbox fakeram7_128x64
# $(call elab_run,FILELIST,TOP,LOG)
elab_run    = $(ELAB) --top $(2) $(ELAB_FLAGS) -f $(1) > $(3) 2>&1

SYNTH      ?= gatesyn

tools-check:
	@for tool in poppy gatesyn; do command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done

# Lines of a simulation log that mean the design did not build
SIM_BUILD_ERROR := ^([^ :]+:[0-9]+|poppy): error:
