rtl/xcorr/kl_xc_pkg.sv
dv/gl/kl_gl_xcorr_xstart_tb.sv
