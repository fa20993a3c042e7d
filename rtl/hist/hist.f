rtl/hist/kl_hist_lane.sv
rtl/hist/kl_hist.sv
