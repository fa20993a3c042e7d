rtl/core/kl_pkg.sv
rtl/core/kl_ctrl_if.sv
rtl/core/kl_evt_if.sv
rtl/core/kl_frame_if.sv
rtl/core/kl_stat_if.sv
-f rtl/ingest/ingest.f
rtl/chk/kl_ingest_chk.sv
rtl/chk/kl_ingest_bind.sv
rtl/chk/kl_ingest_cov.sv
rtl/chk/kl_ingest_cov_bind.sv
dv/unit/ingest/tb_kl_ingest.sv
