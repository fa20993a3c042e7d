# Accumulator proofs at two lanes and sixteen bins, run from this folder

[tasks]
prove
sum
cover

[options]
prove: mode prove
prove: depth 6
sum: mode bmc
sum: depth 14
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -U SYNTHESIS kl_pkg.sv kl_evt_if.sv kl_bank_if.sv kl_ram_1r1w.sv kl_hist_lane.sv kl_hist.sv kl_hist_formal.sv --top kl_hist_formal
cover: read_slang -U SYNTHESIS kl_pkg.sv kl_evt_if.sv kl_bank_if.sv kl_ram_1r1w.sv kl_hist_lane.sv kl_hist.sv kl_hist_formal.sv --top kl_hist_formal
sum: read_slang -U SYNTHESIS -G SUM_CHECK=1 kl_pkg.sv kl_evt_if.sv kl_bank_if.sv kl_ram_1r1w.sv kl_hist_lane.sv kl_hist.sv kl_hist_formal.sv --top kl_hist_formal
prep -top kl_hist_formal
setundef -anyseq

[files]
../rtl/core/kl_pkg.sv
../rtl/core/kl_evt_if.sv
../rtl/core/kl_bank_if.sv
../rtl/mem/kl_ram_1r1w.sv
../rtl/hist/kl_hist_lane.sv
../rtl/hist/kl_hist.sv
kl_hist_formal.sv
