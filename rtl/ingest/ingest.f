rtl/ingest/kl_burst_fifo.sv
rtl/ingest/kl_ingest_lane.sv
rtl/ingest/kl_shot_track.sv
rtl/ingest/kl_ingest.sv
