rtl/sau_pkg.sv
dv/tb/sau_tb_types_pkg.sv
dv/tb/sau_ref_model_pkg.sv
dv/tb/tb_model_selftest.sv
