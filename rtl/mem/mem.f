rtl/mem/kl_ram_1r1w.sv
rtl/mem/kl_ram_1rw.sv
