-f rtl/kl_sim.f
+incdir+dv/tb
dv/tb/kl_tb_pkg.sv
dv/tb/kl_hist_mon.sv
dv/tb/kl_tb.sv
