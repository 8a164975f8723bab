--timescale 1ns/1ps
rtl/sau_pkg.sv
rtl/sau_drain.sv
dv/unit/drain/drain_bench.sv
dv/unit/drain/tb_drain.sv
