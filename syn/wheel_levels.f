-f rtl/wheel.f
syn/stm_wheel_levels.sv
