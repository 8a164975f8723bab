--timescale 1ns/1ps
+incdir+dv/tb
-f rtl/sau_cluster.f
rtl/asap7/fakeregfile_128x64.sv
dv/formal/sau_lock_props.sv
dv/formal/sau_lock_bind.sv
dv/tb/sau_tb_types_pkg.sv
dv/tb/sau_ref_model_pkg.sv
dv/tb/sau_cluster_if.sv
dv/tb/sau_env_pkg.sv
dv/tb/sau_tests_pkg.sv
dv/tb/tb_cluster.sv
