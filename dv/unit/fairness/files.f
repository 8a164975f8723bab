--timescale 1ns/1ps
rtl/sau_pkg.sv
rtl/sau_fairness.sv
dv/unit/fairness/tb_fairness.sv
