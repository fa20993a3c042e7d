rtl/engine/kl_coates_tables_pkg.sv
rtl/engine/kl_coates.sv
rtl/engine/kl_isqrt.sv
rtl/engine/kl_floor.sv
rtl/engine/kl_pass1.sv
rtl/engine/kl_engine.sv
