-f rtl/xcorr/kl_xcorr.f
rtl/chk/kl_xcorr_chk.sv
rtl/chk/kl_xc_regs_chk.sv
rtl/chk/kl_xc_mon_chk.sv
rtl/chk/kl_xcorr_bind.sv
rtl/chk/kl_xc_regs_bind.sv
rtl/chk/kl_xcorr_cov.sv
rtl/chk/kl_xcorr_cov_bind.sv
