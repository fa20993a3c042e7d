rtl/core/kl_pkg.sv
rtl/core/kl_proc_if.sv
rtl/core/kl_pass_if.sv
rtl/core/kl_cand_if.sv
rtl/engine/kl_coates_tables_pkg.sv
-f rtl/engine/pass2.f
rtl/chk/kl_pass2_chk.sv
rtl/chk/kl_pass2_bind.sv
dv/unit/echo/tb_kl_pass2.sv
