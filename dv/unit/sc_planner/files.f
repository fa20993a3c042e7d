rtl/mem/sim/fakeram7_128x64.sv
rtl/sched/kl_sc_pkg.sv
rtl/sched/kl_sc_cfg_if.sv
rtl/sched/kl_sc_track_if.sv
rtl/sched/kl_sc_slot_if.sv
rtl/sched/kl_sc_stat_if.sv
rtl/sched/kl_sc_table_if.sv
rtl/mem/kl_ram_1rw.sv
rtl/sched/kl_sc_edge_mult.sv
rtl/sched/kl_sc_walk.sv
rtl/sched/kl_sc_group.sv
rtl/sched/kl_sc_table.sv
rtl/sched/kl_sc_planner.sv
rtl/chk/kl_sc_planner_chk.sv
rtl/chk/kl_sc_planner_bind.sv
dv/unit/sc_planner/tb_kl_sc_planner.sv
