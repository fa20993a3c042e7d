rtl/chk/kl_engine_chk.sv
rtl/chk/kl_hist_chk.sv
rtl/chk/kl_ingest_chk.sv
rtl/chk/kl_pass2_chk.sv
rtl/chk/kl_seqrec_chk.sv
rtl/chk/kl_wxregs_chk.sv
rtl/chk/kl_engine_bind.sv
rtl/chk/kl_hist_bind.sv
rtl/chk/kl_ingest_bind.sv
rtl/chk/kl_pass2_bind.sv
rtl/chk/kl_seqrec_bind.sv
rtl/chk/kl_wxregs_bind.sv
