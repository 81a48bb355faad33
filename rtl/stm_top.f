-f rtl/common.f
-f rtl/order.f
-f rtl/bufmgr.f
-f rtl/sched.f
-f rtl/pacer.f
-f rtl/errmon.f
-f rtl/regs.f
rtl/top/stm_top.sv
