rtl/frame/kl_token_queue.sv
rtl/frame/kl_frame_seq.sv
