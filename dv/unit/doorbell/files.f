--timescale 1ns/1ps
rtl/sau_pkg.sv
rtl/sau_timebase.sv
rtl/sau_doorbell_core.sv
rtl/sau_doorbell.sv
dv/unit/doorbell/tb_doorbell.sv
