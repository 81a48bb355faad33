-f rtl/common.f
-f rtl/pacer.f
-f rtl/regs.f
+incdir+dv/common
dv/regs_header/regs_header.c
dv/regs_header/tb.sv
