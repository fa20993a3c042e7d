# Gate-level simulation of the synthesized netlists of the default build and of kl_xcorr (make synth),
# with the macro models of rtl/mem/sim and the platform's standard-cell models run without their
# timing. None of these targets is part of make test or CI.

GL_DIR      ?= $(or $(BUILD),build)/gl
GL_SEED     ?= 1
GL_TEST     ?= smoke
GL_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS    := $(wildcard $(GL_CELL_DIR)/*RVT*.v) $(GL_CELL_DIR)/empty.v
GL_FLAGS    ?= -nospecify +incdir+$(GL_DIR)
GL_NETLIST  := $(GL_DIR)/kl_top_netlist.v
GL_SOURCES  := $(wildcard rtl/*.f rtl/*.sv rtl/*/*.f rtl/*/*.sv rtl/*/*/*.f rtl/*/*/*.sv) syn/kl_top.sdc

GL_XCORR_TEST    ?= random
GL_XCORR_NETLIST := $(GL_DIR)/kl_xcorr_netlist.v
GL_XCORR_SOURCES := $(wildcard rtl/xcorr/*.f rtl/xcorr/*.sv) syn/kl_top.sdc

.PHONY: gl-smoke gl-xstart gl-cells gl-xcorr-smoke gl-xcorr-xstart

gl-cells:
	@test -n "$(FLOW_HOME)" && test -f $(GL_CELL_DIR)/empty.v \
	  && test $(words $(GL_CELLS)) -gt 1 || { echo "gl: no cell models in $(GL_CELL_DIR)"; exit 1; }

$(SYNTH_DIR)/kl_top.v: $(GL_SOURCES) tools/synth.tcl tools/synth.mk
	$(MAKE) --no-print-directory synth-top

$(SYNTH_DIR)/xcorr/kl_xcorr.v: $(GL_XCORR_SOURCES) tools/synth.tcl tools/synth.mk
	$(MAKE) --no-print-directory synth-xcorr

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

# kl_xcorr's netlist is renamed, so that dv/gl/kl_xcorr_gl.sv can take the name kl_xcorr
$(GL_XCORR_NETLIST): $(SYNTH_DIR)/xcorr/kl_xcorr.v
	@mkdir -p $(GL_DIR)
	sed 's/^module kl_xcorr(/module kl_xcorr_netlist(/' $< > $@.tmp
	@test "$$(grep -c '^module ' $@.tmp) $$(grep -c '^module kl_xcorr_netlist(' $@.tmp)" = "1 1" \
	  || { rm -f $@.tmp; echo "gl: $< is not one module kl_xcorr"; exit 1; }
	@mv $@.tmp $@

# One test of kl_xcorr's testbench on the netlist (random unless GL_XCORR_TEST names another),
# checked against the model, with the flops started from random values on the seed
gl-xcorr-smoke: gl-cells $(GL_XCORR_NETLIST)
	@dir=$(GL_DIR)/xcorr-$(GL_XCORR_TEST).$(GL_SEED); rm -rf $$dir; mkdir -p $$dir; start=$$(date +%s); \
	$(SIM) $(SIM_FLAGS) $(GL_FLAGS) -f dv/gl/xcorr_smoke.f $(GL_XCORR_NETLIST) $(GL_CELLS) \
	  --top kl_xc_tb --seed $(GL_SEED) -initreg random:$(GL_SEED) +test=$(GL_XCORR_TEST) \
	  +seed=$(GL_SEED) +scene=$$dir/scene.txt > $$dir/sim.log 2>&1; rc=$$?; \
	echo "gl-xcorr-smoke: simulation $$(( $$(date +%s) - start )) s, exit $$rc" | tee $$dir/time.txt; \
	grep -q "kl_xc_tb: PASS" $$dir/sim.log && test $$rc -eq 0 \
	  || { grep -h -E "ERROR|Error|error|FATAL|FAIL" $$dir/sim.log | head -20; echo "FAIL gl-xcorr-smoke"; exit 1; }; \
	$(PYTHON) dv/model/kl_xcorr_check.py --scene $$dir/scene.txt --report $$dir/check.txt \
	  > $$dir/check.log 2>&1 || { grep -h "MISMATCH\|FAIL" $$dir/check.log | head -20; \
	  echo "FAIL gl-xcorr-smoke"; exit 1; }; \
	echo "PASS gl-xcorr-smoke $(GL_XCORR_TEST).$(GL_SEED): $$(tail -1 $$dir/check.log)"

# kl_xcorr's netlist from unknown state, four-state as gl-xstart
gl-xcorr-xstart: gl-cells $(GL_XCORR_NETLIST)
	@dir=$(GL_DIR)/xcorr-xstart.$(GL_SEED); rm -rf $$dir; mkdir -p $$dir; start=$$(date +%s); \
	$(SIM) $(SIM_FLAGS) $(GL_FLAGS) -f dv/gl/xcorr_xstart.f $(GL_XCORR_NETLIST) $(GL_CELLS) \
	  --top kl_gl_xcorr_xstart_tb --seed $(GL_SEED) +seed=$(GL_SEED) > $$dir/sim.log 2>&1; rc=$$?; \
	echo "gl-xcorr-xstart: simulation $$(( $$(date +%s) - start )) s, exit $$rc" | tee $$dir/time.txt; \
	grep -h "kl_gl_xcorr_xstart_tb:" $$dir/sim.log; \
	grep -q "kl_gl_xcorr_xstart_tb: PASS" $$dir/sim.log && test $$rc -eq 0 \
	  || { grep -h -E "Error|error" $$dir/sim.log | head -20; echo "FAIL gl-xcorr-xstart"; exit 1; }
