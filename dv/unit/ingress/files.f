--timescale 1ns/1ps
rtl/sau_pkg.sv
rtl/sau_rr_arb.sv
rtl/sau_age_arb.sv
rtl/sau_port_queue.sv
rtl/sau_ingress.sv
dv/unit/ingress/ingress_bench.sv
dv/unit/ingress/tb_ingress.sv
