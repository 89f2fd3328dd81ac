dv/formal/sva.vlt
dv/formal/iol_formal_pkg.sv
dv/formal/iol_ingress_sva.sv
dv/formal/iol_sched_sva.sv
dv/formal/iol_order_sva.sv
dv/formal/iol_post_sva.sv
dv/formal/iol_flow_sva.sv
dv/formal/iol_formal_bind.sv
