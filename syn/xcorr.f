-f rtl/xcorr/kl_xcorr.f
syn/kl_xcorr_flat.sv
