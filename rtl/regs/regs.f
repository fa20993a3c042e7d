rtl/regs/kl_regs.sv
