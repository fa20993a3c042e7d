# Gate-level simulation of the synthesized netlist of the default build (make synth), with the
# macro models of rtl/mem/sim and the platform's standard-cell models run without their timing.
# Neither target is part of make test or CI.

GL_DIR      ?= $(or $(BUILD),build)/gl
GL_SEED     ?= 1
GL_TEST     ?= smoke
GL_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS    := $(wildcard $(GL_CELL_DIR)/*RVT*.v) $(GL_CELL_DIR)/empty.v
GL_FLAGS    ?= -nospecify +incdir+$(GL_DIR)
GL_NETLIST  := $(GL_DIR)/kl_top_netlist.v
GL_SOURCES  := $(wildcard rtl/*.f rtl/*.sv rtl/*/*.f rtl/*/*.sv rtl/*/*/*.f rtl/*/*/*.sv) syn/kl_top.sdc

.PHONY: gl-smoke gl-xstart gl-cells

gl-cells:
	@test -n "$(FLOW_HOME)" && test -f $(GL_CELL_DIR)/empty.v \
	  && test $(words $(GL_CELLS)) -gt 1 || { echo "gl: no cell models in $(GL_CELL_DIR)"; exit 1; }

$(SYNTH_DIR)/kl_top.v: $(GL_SOURCES) tools/synth.tcl
	$(MAKE) --no-print-directory synth

$(GL_NETLIST): $(SYNTH_DIR)/kl_top.v dv/gl/kl_gl_netlist.py
	@mkdir -p $(GL_DIR)
	$(PYTHON) dv/gl/kl_gl_netlist.py $< --out-netlist $@ --out-taps $(GL_DIR)/kl_gl_taps.svh \
	  --out-start $(GL_DIR)/kl_gl_start.svh

# Top-level test on the netlist (the smoke test unless GL_TEST names another), checked against the
# model. The cells' flops start from random values on the seed (the two-state option runs gate level
# about fifteen times slower), and the wrapper fills the macros from the same seed.
gl-smoke: gl-cells $(GL_NETLIST)
	@dir=$(GL_DIR)/$(GL_TEST).$(GL_SEED); rm -rf $$dir; mkdir -p $$dir; start=$$(date +%s); \
	$(SIM) $(SIM_FLAGS) $(GL_FLAGS) -f dv/gl/smoke.f $(GL_NETLIST) $(GL_CELLS) --top kl_tb \
	  --seed $(GL_SEED) -initreg random:$(GL_SEED) +test=$(GL_TEST) +seed=$(GL_SEED) \
	  +scene=$$dir/scene.txt +records=$$dir/records.txt +hist=$$dir/hist.txt +snap=$$dir/snap.txt \
	  > $$dir/sim.log 2>&1; rc=$$?; \
	echo "gl-smoke: simulation $$(( $$(date +%s) - start )) s, exit $$rc" | tee $$dir/time.txt; \
	grep -q "kl_tb: PASS" $$dir/sim.log && test $$rc -eq 0 \
	  || { grep -h -E "Error|error|FAIL" $$dir/sim.log | head -20; echo "FAIL gl-smoke"; exit 1; }; \
	$(PYTHON) dv/model/kl_check.py --scene $$dir/scene.txt --records $$dir/records.txt \
	  --hist $$dir/hist.txt --snap $$dir/snap.txt $(CHECK_FLAGS) --report $$dir/check.txt \
	  > $$dir/check.log 2>&1 || { grep -h "MISMATCH\|FAIL" $$dir/check.log | head -20; \
	  echo "FAIL gl-smoke"; exit 1; }; \
	echo "PASS gl-smoke $(GL_TEST).$(GL_SEED): $$(tail -1 $$dir/check.log)"

# The netlist from unknown state: four-state on purpose, so without the random start
gl-xstart: gl-cells $(GL_NETLIST)
	@dir=$(GL_DIR)/xstart.$(GL_SEED); rm -rf $$dir; mkdir -p $$dir; start=$$(date +%s); \
	$(SIM) $(SIM_FLAGS) $(GL_FLAGS) -f dv/gl/xstart.f $(GL_NETLIST) $(GL_CELLS) \
	  --top kl_gl_xstart_tb --seed $(GL_SEED) +seed=$(GL_SEED) > $$dir/sim.log 2>&1; rc=$$?; \
	echo "gl-xstart: simulation $$(( $$(date +%s) - start )) s, exit $$rc" | tee $$dir/time.txt; \
	grep -h "kl_gl_xstart_tb:" $$dir/sim.log; \
	grep -q "kl_gl_xstart_tb: PASS" $$dir/sim.log && test $$rc -eq 0 \
	  || { grep -h -E "Error|error" $$dir/sim.log | head -20; echo "FAIL gl-xstart"; exit 1; }
