-f rtl/shaper.f
-f rtl/wheel.f
rtl/sched/stm_sched_pkg.sv
rtl/sched/stm_sched_list.sv
rtl/sched/stm_sched_walk.sv
rtl/sched/stm_sched_level.sv
rtl/sched/stm_sched_charges.sv
rtl/sched/stm_sched_shape.sv
rtl/sched/stm_sched_hold.sv
rtl/sched/stm_sched.sv
