-f rtl/common.f
-f rtl/regs.f
+incdir+dv/common
dv/regs/tb.sv
