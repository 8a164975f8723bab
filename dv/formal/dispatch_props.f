dv/formal/dispatch_props.sv
dv/formal/dispatch_bind.sv
