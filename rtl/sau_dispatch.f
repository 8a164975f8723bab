rtl/sau_dispatch_pkg.sv
rtl/sau_ram_1r1w.sv
rtl/sau_dispatch_regs.sv
rtl/sau_dispatch_ingress.sv
rtl/sau_dispatch_queue.sv
rtl/sau_dispatch_launch.sv
rtl/sau_dispatch_resp.sv
rtl/sau_dispatch_monitor.sv
rtl/sau_dispatch.sv
