rtl/wheel/stm_wheel_cursor.sv
rtl/wheel/stm_wheel_mem.sv
rtl/wheel/stm_wheel.sv
