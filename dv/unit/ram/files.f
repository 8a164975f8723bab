rtl/asap7/fakeram7_256x256.sv
rtl/asap7/fakeram7_64x256.sv
rtl/asap7/fakeregfile_128x64.sv
rtl/asap7/fakeregfile_64x64.sv
rtl/sau_ram_1rw.sv
rtl/sau_ram_1r1w.sv
dv/unit/ram/ram_1rw_agent.sv
dv/unit/ram/ram_1r1w_agent.sv
dv/unit/ram/tb_ram.sv
