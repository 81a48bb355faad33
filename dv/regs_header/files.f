-f rtl/common.f
-f rtl/pacer.f
-f rtl/regs.f
dv/regs_header/regs_header.c
dv/regs_header/tb.sv
