-f rtl/mem/sim/sim.f
-f rtl/kl.f
-f rtl/chk/chk.f
