rtl/sau_pkg.sv
rtl/sau_ram_1r1w.sv
rtl/sau_atomic_alu.sv
rtl/sau_mem_lane.sv
rtl/sau_mem_bank.sv
rtl/sau_port_queue.sv
rtl/sau_rr_arb.sv
rtl/sau_age_arb.sv
rtl/sau_ingress.sv
rtl/sau_waiter.sv
rtl/sau_lock_bank.sv
rtl/sau_drain.sv
rtl/sau_resp.sv
rtl/sau_timebase.sv
rtl/sau_doorbell_core.sv
rtl/sau_doorbell.sv
rtl/sau_regs.sv
rtl/sau_fairness.sv
rtl/sau_core.sv
rtl/sau_cluster.sv
