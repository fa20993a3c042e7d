rtl/sched/kl_sc_pkg.sv
rtl/sched/kl_sc_cfg_if.sv
rtl/sched/kl_sc_slot_if.sv
rtl/sched/kl_sc_stat_if.sv
rtl/sched/kl_sc_table_if.sv
rtl/sched/kl_sc_track_if.sv
rtl/sched/kl_sc_tracker.sv
rtl/sched/kl_sc_emit.sv
rtl/chk/kl_sc_track_chk.sv
rtl/chk/kl_sc_emit_chk.sv
rtl/chk/kl_sc_track_bind.sv
dv/unit/sc_tracker/tb_kl_sc_tracker.sv
