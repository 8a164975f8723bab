rtl/sau_pkg.sv
rtl/asap7/fakeregfile_128x64.sv
rtl/sau_ram_1r1w.sv
rtl/sau_atomic_alu.sv
rtl/sau_mem_lane.sv
rtl/sau_mem_bank.sv
dv/unit/mem_lane/mem_lane_tb_pkg.sv
dv/unit/mem_lane/tb_mem_lane.sv
