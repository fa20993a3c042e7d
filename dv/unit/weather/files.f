rtl/core/kl_pkg.sv
rtl/core/kl_cand_if.sv
rtl/core/kl_proc_if.sv
rtl/core/kl_pixrec_if.sv
rtl/core/kl_stat_if.sv
rtl/core/kl_ctrl_if.sv
-f rtl/mem/mem.f
-f rtl/mem/sim/sim.f
-f rtl/weather/weather.f
-f rtl/regs/regs.f
rtl/chk/kl_wxregs_chk.sv
rtl/chk/kl_wxregs_bind.sv
rtl/chk/kl_weather_cov.sv
rtl/chk/kl_weather_cov_bind.sv
dv/unit/weather/tb_kl_weather.sv
