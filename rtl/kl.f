rtl/core/kl_pkg.sv
rtl/core/kl_evt_if.sv
rtl/core/kl_frame_if.sv
rtl/core/kl_bank_if.sv
rtl/core/kl_snap_if.sv
rtl/core/kl_proc_if.sv
rtl/core/kl_job_if.sv
rtl/core/kl_cand_if.sv
rtl/core/kl_pass_if.sv
rtl/core/kl_pixrec_if.sv
rtl/core/kl_token_if.sv
rtl/core/kl_stat_if.sv
rtl/core/kl_ctrl_if.sv
-f rtl/mem/mem.f
-f rtl/ingest/ingest.f
-f rtl/hist/hist.f
-f rtl/frame/frame.f
-f rtl/engine/pass1.f
-f rtl/engine/pass2.f
-f rtl/weather/weather.f
-f rtl/record/record.f
-f rtl/regs/regs.f
rtl/kl_top.sv
