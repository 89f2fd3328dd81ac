[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top iol_order_formal iol_pkg.sv iol_formal_pkg.sv iol_delay.sv iol_maxstar.sv iol_sched.sv iol_fold.sv iol_group_assume.sv iol_sched_dut.sv iol_formal_reset.sv iol_order_formal.sv
prep -top iol_order_formal
opt -full
select -assert-min 1 t:$check r:FLAVOR=assert %i

[files]
../../rtl/iol_pkg.sv
iol_formal_pkg.sv
../../rtl/iol_delay.sv
../../rtl/iol_maxstar.sv
../../rtl/iol_sched.sv
../../rtl/iol_fold.sv
iol_group_assume.sv
iol_sched_dut.sv
iol_formal_reset.sv
iol_order_formal.sv
