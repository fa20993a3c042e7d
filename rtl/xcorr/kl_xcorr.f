rtl/xcorr/kl_xc_pkg.sv
rtl/xcorr/kl_xc_cfg_if.sv
rtl/xcorr/kl_xc_shot_if.sv
rtl/xcorr/kl_xc_sample_if.sv
rtl/xcorr/kl_xc_stat_if.sv
rtl/xcorr/kl_xc_mon_if.sv
rtl/xcorr/kl_xc_seq.sv
rtl/xcorr/kl_xc_lane.sv
rtl/xcorr/kl_xc_mon_hist.sv
rtl/xcorr/kl_xc_mon_search.sv
rtl/xcorr/kl_xc_monitor.sv
rtl/xcorr/kl_xc_regs.sv
rtl/xcorr/kl_xcorr.sv
