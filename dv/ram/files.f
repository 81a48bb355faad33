rtl/common/asap7/fakeram7_2048x39.sv
rtl/common/asap7/fakeram7_256x34.sv
rtl/common/asap7/fakeram7_64x28.sv
rtl/common/stm_ram_macro.sv
rtl/common/stm_ram_banked.sv
rtl/common/stm_ram_twin.sv
rtl/common/stm_ram_1r1w.sv
rtl/common/stm_ram_queued.sv
dv/ram/ram_checker.sv
dv/ram/ram_queued_checker.sv
dv/ram/tb.sv
