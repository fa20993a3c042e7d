-f rtl/xcorr/kl_xcorr.f
syn/kl_xcorr_flat.sv
syn/kl_mon_hist_flat.sv
syn/kl_mon_search_flat.sv
