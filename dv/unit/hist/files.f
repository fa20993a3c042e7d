rtl/core/kl_pkg.sv
rtl/core/kl_evt_if.sv
rtl/core/kl_bank_if.sv
-f rtl/mem/sim/sim.f
-f rtl/mem/mem.f
-f rtl/hist/hist.f
rtl/chk/kl_hist_chk.sv
rtl/chk/kl_hist_bind.sv
rtl/chk/kl_hist_cov.sv
rtl/chk/kl_hist_cov_bind.sv
dv/unit/hist/tb_kl_hist.sv
