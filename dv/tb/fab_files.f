--timescale 1ns/1ps
+incdir+dv/tb
+define+SAU_TB_CFG=SauFabricCfg
-f rtl/sau_fabric.f
rtl/asap7/fakeregfile_128x64.sv
dv/tb/sau_tb_types_pkg.sv
dv/tb/sau_ref_model_pkg.sv
dv/tb/sau_fab_env_pkg.sv
dv/tb/tb_fabric.sv
