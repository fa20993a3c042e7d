rtl/core/kl_pkg.sv
rtl/sched/kl_sc_pkg.sv
+incdir+dv/tb
+incdir+dv/stb
dv/tb/kl_tb_pkg.sv
dv/stb/kl_sc_plant_pkg.sv
dv/stb/kl_sc_plant_test.sv
