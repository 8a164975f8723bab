rtl/sau_pkg.sv
rtl/sau_fabric_if.sv
