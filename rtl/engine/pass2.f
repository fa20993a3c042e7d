rtl/engine/kl_echo_filter.sv
rtl/engine/kl_echo_detect.sv
rtl/engine/kl_cand_list.sv
rtl/engine/kl_divider.sv
rtl/engine/kl_range.sv
rtl/engine/kl_pass2.sv
