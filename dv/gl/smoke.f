rtl/core/kl_pkg.sv
rtl/core/kl_bank_if.sv
-f rtl/mem/sim/sim.f
+incdir+dv/tb
+define+KL_GATE_LEVEL
dv/tb/kl_tb_pkg.sv
dv/tb/kl_hist_mon.sv
dv/gl/kl_top_gl.sv
dv/tb/kl_tb.sv
