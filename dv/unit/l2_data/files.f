rtl/sau_pkg.sv
rtl/sau_l2_pkg.sv
rtl/asap7/fakeram7_256x256.sv
rtl/asap7/fakeram7_64x256.sv
rtl/sau_ram_1rw.sv
rtl/sau_atomic_alu.sv
rtl/sau_l2_data.sv
dv/unit/l2_data/tb_l2_data.sv
