rtl/common/stm_ram_macro.sv
rtl/common/stm_ram_banked.sv
rtl/common/stm_ram_twin.sv
