--timescale 1ns/1ps
rtl/sau_dispatch_pkg.sv
rtl/sau_dispatch_queue.sv
dv/unit/dispatch_queue/dispatch_queue_bench.sv
dv/unit/dispatch_queue/tb_dispatch_queue.sv
