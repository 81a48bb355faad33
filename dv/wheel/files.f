-f rtl/common.f
-f rtl/wheel.f
+incdir+dv/model
+incdir+dv/common
dv/model/stm_ref_pkg.sv
dv/wheel/stm_wheel_stall_probe.sv
dv/wheel/tb.sv
