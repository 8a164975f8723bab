--timescale 1ns/1ps
rtl/sau_pkg.sv
rtl/sau_resp.sv
dv/unit/resp/tb_resp.sv
