rtl/sau_pkg.sv
rtl/sau_l2_pkg.sv
rtl/asap7/fakeram7_256x256.sv
rtl/asap7/fakeram7_64x256.sv
rtl/asap7/fakeregfile_64x64.sv
rtl/asap7/fakeregfile_128x64.sv
rtl/sau_ram_1rw.sv
rtl/sau_ram_1r1w.sv
rtl/sau_atomic_alu.sv
rtl/sau_l2_data.sv
rtl/sau_l2_tag.sv
rtl/sau_l2_track.sv
rtl/sau_l2_bank.sv
dv/unit/l2_bank/l2_bank_if.sv
dv/unit/l2_bank/l2_bank_model_pkg.sv
dv/unit/l2_bank/l2_bank_agents_pkg.sv
dv/unit/l2_bank/l2_bank_env_pkg.sv
dv/unit/l2_bank/l2_bank_harness.sv
dv/unit/l2_bank/tb_l2_bank.sv
