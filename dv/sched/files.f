-f rtl/common.f
-f rtl/sched.f
+incdir+dv/model
+incdir+dv/common
dv/model/stm_ref_pkg.sv
dv/sched/stm_sched_stall_probe.sv
dv/sched/tb.sv
