# Frame sequencer and token queue proofs, run from this folder

[tasks]
seq_prove
seq_cover

[options]
seq_prove: mode prove
seq_prove: depth 1
seq_cover: mode cover
seq_cover: depth 32
timeout 900

[engines]
smtbmc bitwuzla

[script]
seq_prove: read_slang -U SYNTHESIS kl_pkg.sv kl_ctrl_if.sv kl_frame_if.sv kl_evt_if.sv kl_proc_if.sv kl_job_if.sv kl_token_if.sv kl_stat_if.sv kl_token_queue.sv kl_frame_seq.sv kl_seq_formal.sv --top kl_seq_formal
seq_cover: read_slang -U SYNTHESIS -G FRAME_RECORDS=4 kl_pkg.sv kl_ctrl_if.sv kl_frame_if.sv kl_evt_if.sv kl_proc_if.sv kl_job_if.sv kl_token_if.sv kl_stat_if.sv kl_token_queue.sv kl_frame_seq.sv kl_seq_formal.sv --top kl_seq_formal
prep -top kl_seq_formal
memory_map
opt_clean
setundef -anyseq

[files]
../rtl/core/kl_pkg.sv
../rtl/core/kl_ctrl_if.sv
../rtl/core/kl_frame_if.sv
../rtl/core/kl_evt_if.sv
../rtl/core/kl_proc_if.sv
../rtl/core/kl_job_if.sv
../rtl/core/kl_token_if.sv
../rtl/core/kl_stat_if.sv
../rtl/frame/kl_token_queue.sv
../rtl/frame/kl_frame_seq.sv
kl_seq_formal.sv
