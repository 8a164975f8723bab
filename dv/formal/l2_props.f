dv/formal/l2_bank_props.sv
dv/formal/l2_drain_props.sv
dv/formal/l2_bind.sv
dv/formal/l2_drain_bind.sv
