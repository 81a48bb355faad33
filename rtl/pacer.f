rtl/pacer/stm_pacer.sv
rtl/pacer/stm_pacer_switch.sv
