-f rtl/common.f
-f rtl/regs.f
dv/regs/tb.sv
