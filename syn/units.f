-f rtl/kl.f
syn/kl_ingest_flat.sv
syn/kl_hist_flat.sv
syn/kl_frame_seq_flat.sv
syn/kl_weather_flat.sv
syn/kl_record_flat.sv
syn/kl_regs_flat.sv
syn/kl_pass1_flat.sv
syn/kl_pass2_flat.sv
