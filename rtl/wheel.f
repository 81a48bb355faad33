rtl/wheel/stm_wheel_cursor.sv
rtl/wheel/stm_wheel.sv
