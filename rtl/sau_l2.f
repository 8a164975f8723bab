rtl/sau_pkg.sv
rtl/sau_l2_pkg.sv
rtl/sau_ram_1rw.sv
rtl/sau_ram_1r1w.sv
rtl/sau_atomic_alu.sv
rtl/sau_rr_arb.sv
rtl/sau_l2_ingress.sv
rtl/sau_l2_tag.sv
rtl/sau_l2_track.sv
rtl/sau_l2_data.sv
rtl/sau_l2_bank.sv
rtl/sau_l2_resp.sv
rtl/sau_l2_drain.sv
rtl/sau_l2_axi.sv
rtl/sau_l2_maint.sv
rtl/sau_l2_regs.sv
rtl/sau_l2.sv
