rtl/pacer/stm_pacer.sv
