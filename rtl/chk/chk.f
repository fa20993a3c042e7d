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
rtl/chk/kl_ingest_cov.sv
rtl/chk/kl_hist_cov.sv
rtl/chk/kl_frame_cov.sv
rtl/chk/kl_engine_cov.sv
rtl/chk/kl_weather_cov.sv
rtl/chk/kl_record_cov.sv
rtl/chk/kl_snap_cov.sv
rtl/chk/kl_top_cov.sv
rtl/chk/kl_ingest_cov_bind.sv
rtl/chk/kl_hist_cov_bind.sv
rtl/chk/kl_frame_cov_bind.sv
rtl/chk/kl_engine_cov_bind.sv
rtl/chk/kl_weather_cov_bind.sv
rtl/chk/kl_record_cov_bind.sv
rtl/chk/kl_top_cov_bind.sv
