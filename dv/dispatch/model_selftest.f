rtl/sau_dispatch_pkg.sv
dv/dispatch/sau_dispatch_tb_types_pkg.sv
dv/dispatch/sau_dispatch_model_pkg.sv
dv/dispatch/tb_dispatch_model_selftest.sv
