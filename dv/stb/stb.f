rtl/core/kl_pkg.sv
-f rtl/sched/kl_sched_sim.f
+incdir+dv/tb
+incdir+dv/stb
dv/tb/kl_tb_pkg.sv
dv/stb/kl_sc_plant_pkg.sv
dv/stb/kl_sc_tb.sv
