rtl/sched/kl_sc_pkg.sv
rtl/sched/kl_sc_cfg_if.sv
rtl/sched/kl_sc_track_if.sv
rtl/sched/kl_sc_slot_if.sv
rtl/sched/kl_sc_stat_if.sv
rtl/sched/kl_sc_table_if.sv
rtl/mem/kl_sync.sv
rtl/mem/kl_ram_1rw.sv
rtl/sched/kl_sc_tracker.sv
rtl/sched/kl_sc_emit.sv
rtl/sched/kl_sc_governor.sv
rtl/sched/kl_sc_regs.sv
rtl/sched/kl_sc_edge_mult.sv
rtl/sched/kl_sc_walk.sv
rtl/sched/kl_sc_group.sv
rtl/sched/kl_sc_table.sv
rtl/sched/kl_sc_planner.sv
rtl/sched/kl_sched.sv
