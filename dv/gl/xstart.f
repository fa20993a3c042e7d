rtl/core/kl_pkg.sv
-f rtl/mem/sim/sim.f
dv/gl/kl_gl_xstart_tb.sv
