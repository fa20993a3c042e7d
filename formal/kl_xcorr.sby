# Correlator proofs at two lanes and four table entries, and at the shipped size, and of the monitor's
# set totals at two lanes and four bins, run from this folder

[tasks]
xc_prove
xc_full
xc_cover
xc_mon
xc_mon_cover

[options]
xc_prove: mode prove
xc_prove: depth 8
xc_full: mode prove
xc_full: depth 8
xc_cover: mode cover
xc_cover: depth 16
xc_mon: mode prove
xc_mon: depth 16
xc_mon_cover: mode cover
xc_mon_cover: depth 28
timeout 600

[engines]
smtbmc bitwuzla

[script]
xc_prove: read_slang -U SYNTHESIS kl_xc_pkg.sv kl_xc_cfg_if.sv kl_xc_shot_if.sv kl_xc_sample_if.sv kl_xc_stat_if.sv kl_xc_mon_if.sv kl_xc_seq.sv kl_xc_lane.sv kl_xc_mon_hist.sv kl_xc_mon_search.sv kl_xc_monitor.sv kl_xc_regs.sv kl_xcorr.sv kl_xcorr_formal.sv --top kl_xcorr_formal
xc_cover: read_slang -U SYNTHESIS kl_xc_pkg.sv kl_xc_cfg_if.sv kl_xc_shot_if.sv kl_xc_sample_if.sv kl_xc_stat_if.sv kl_xc_mon_if.sv kl_xc_seq.sv kl_xc_lane.sv kl_xc_mon_hist.sv kl_xc_mon_search.sv kl_xc_monitor.sv kl_xc_regs.sv kl_xcorr.sv kl_xcorr_formal.sv --top kl_xcorr_formal
xc_full: read_slang -U SYNTHESIS -G LANES=16 -G CODE_ENTRIES=256 kl_xc_pkg.sv kl_xc_cfg_if.sv kl_xc_shot_if.sv kl_xc_sample_if.sv kl_xc_stat_if.sv kl_xc_mon_if.sv kl_xc_seq.sv kl_xc_lane.sv kl_xc_mon_hist.sv kl_xc_mon_search.sv kl_xc_monitor.sv kl_xc_regs.sv kl_xcorr.sv kl_xcorr_formal.sv --top kl_xcorr_formal
xc_mon: read_slang -U SYNTHESIS -G MONITOR=1 -G MON_BINS=4 kl_xc_pkg.sv kl_xc_cfg_if.sv kl_xc_shot_if.sv kl_xc_sample_if.sv kl_xc_stat_if.sv kl_xc_mon_if.sv kl_xc_seq.sv kl_xc_lane.sv kl_xc_mon_hist.sv kl_xc_mon_search.sv kl_xc_monitor.sv kl_xc_regs.sv kl_xcorr.sv kl_xcorr_formal.sv --top kl_xcorr_formal
xc_mon_cover: read_slang -U SYNTHESIS -G MONITOR=1 -G MON_BINS=4 kl_xc_pkg.sv kl_xc_cfg_if.sv kl_xc_shot_if.sv kl_xc_sample_if.sv kl_xc_stat_if.sv kl_xc_mon_if.sv kl_xc_seq.sv kl_xc_lane.sv kl_xc_mon_hist.sv kl_xc_mon_search.sv kl_xc_monitor.sv kl_xc_regs.sv kl_xcorr.sv kl_xcorr_formal.sv --top kl_xcorr_formal
prep -top kl_xcorr_formal
setundef -anyseq

[files]
../rtl/xcorr/kl_xc_pkg.sv
../rtl/xcorr/kl_xc_cfg_if.sv
../rtl/xcorr/kl_xc_shot_if.sv
../rtl/xcorr/kl_xc_sample_if.sv
../rtl/xcorr/kl_xc_stat_if.sv
../rtl/xcorr/kl_xc_mon_if.sv
../rtl/xcorr/kl_xc_seq.sv
../rtl/xcorr/kl_xc_lane.sv
../rtl/xcorr/kl_xc_mon_hist.sv
../rtl/xcorr/kl_xc_mon_search.sv
../rtl/xcorr/kl_xc_monitor.sv
../rtl/xcorr/kl_xc_regs.sv
../rtl/xcorr/kl_xcorr.sv
kl_xcorr_formal.sv
