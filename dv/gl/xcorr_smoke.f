rtl/core/kl_pkg.sv
rtl/xcorr/kl_xc_pkg.sv
+incdir+dv/tb
+incdir+dv/xtb
dv/tb/kl_tb_pkg.sv
dv/gl/kl_xcorr_gl.sv
dv/xtb/kl_xc_tb.sv
