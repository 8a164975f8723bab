rtl/sau_pkg.sv
rtl/asap7/fakeregfile_128x64.sv
syn/layout/gate/tb_layout_reset.sv
