--timescale 1ns/1ps
rtl/sau_pkg.sv
rtl/sau_rr_arb.sv
rtl/sau_fabric_if.sv
dv/unit/fabric_if/tb_fabric_if.sv
