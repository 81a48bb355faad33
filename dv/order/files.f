-f rtl/common.f
-f rtl/order.f
+incdir+dv/model
+incdir+dv/common
+incdir+dv/order
dv/model/stm_ref_pkg.sv
dv/order/tb.sv
