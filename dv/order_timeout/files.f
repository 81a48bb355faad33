-f rtl/common.f
-f rtl/order.f
-f rtl/regs.f
+incdir+dv/model
dv/model/stm_ref_pkg.sv
dv/order_timeout/tb.sv
