rtl/core/kl_pkg.sv
rtl/engine/kl_coates_tables_pkg.sv
rtl/engine/kl_coates.sv
dv/unit/coates/tb_kl_coates.sv
