rtl/sau_dispatch_pkg.sv
syn/dispatch/gate/tb_dispatch_reset.sv
