rtl/sau_pkg.sv
rtl/sau_waiter.sv
rtl/sau_lock_bank.sv
dv/unit/lock_bank/lock_bank_tb_pkg.sv
dv/unit/lock_bank/lock_bank_if.sv
dv/unit/lock_bank/lock_bank_env_pkg.sv
dv/unit/lock_bank/lock_bank_harness.sv
dv/unit/lock_bank/tb_lock_bank.sv
