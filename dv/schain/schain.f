-f rtl/kl_sim.f
-f rtl/xcorr/kl_xcorr_sim.f
-f rtl/sched/kl_sched_sim.f
+incdir+dv/tb
+incdir+dv/schain
dv/tb/kl_tb_pkg.sv
dv/tb/kl_hist_mon.sv
dv/stb/kl_sc_plant_pkg.sv
dv/schain/kl_schain_tb.sv
