--timescale 1ns/1ps
+incdir+dv/dispatch
-f rtl/sau_dispatch.f
dv/dispatch/sau_dispatch_tb_types_pkg.sv
dv/dispatch/sau_dispatch_model_pkg.sv
dv/dispatch/sau_dispatch_if.sv
dv/dispatch/sau_dispatch_env_pkg.sv
dv/dispatch/tb_dispatch.sv
-f dv/formal/dispatch_props.f
