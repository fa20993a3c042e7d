-f rtl/mem/sim/sim.f
-f rtl/sched/kl_sched.f
rtl/chk/kl_sc_track_chk.sv
rtl/chk/kl_sc_emit_chk.sv
rtl/chk/kl_sc_track_bind.sv
rtl/chk/kl_sc_planner_chk.sv
rtl/chk/kl_sc_planner_bind.sv
rtl/chk/kl_sched_chk.sv
rtl/chk/kl_sched_bind.sv
