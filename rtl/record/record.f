rtl/record/kl_out_fifo.sv
rtl/record/kl_snapshot.sv
rtl/record/kl_record.sv
