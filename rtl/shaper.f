rtl/shaper/stm_shaper_pkg.sv
rtl/shaper/stm_shaper_mul.sv
rtl/shaper/stm_shaper_div.sv
rtl/shaper/stm_shaper_pipe.sv
rtl/shaper/stm_shaper_table.sv
rtl/shaper/stm_shaper.sv
