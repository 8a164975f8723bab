--timescale 1ns/1ps
+incdir+dv/l2
-f rtl/sau_l2.f
rtl/asap7/fakeram7_256x256.sv
rtl/asap7/fakeram7_64x256.sv
rtl/asap7/fakeregfile_128x64.sv
rtl/asap7/fakeregfile_64x64.sv
dv/l2/sau_l2_model_pkg.sv
dv/l2/sau_l2_tb_if.sv
dv/l2/sau_l2_env_pkg.sv
dv/cover/sau_l2_bank_cover.sv
dv/cover/sau_l2_top_cover.sv
dv/l2/sau_l2_cover_bind.sv
dv/l2/tb_l2.sv
-f dv/formal/l2_props.f
