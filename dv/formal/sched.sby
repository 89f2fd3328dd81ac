[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24
timeout 900

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top iol_sched_formal iol_pkg.sv iol_formal_pkg.sv iol_sched.sv iol_group_assume.sv iol_sched_dut.sv iol_formal_reset.sv iol_sched_formal.sv
prep -top iol_sched_formal
select -assert-min 1 t:$check r:FLAVOR=assert %i

[files]
../../rtl/iol_pkg.sv
iol_formal_pkg.sv
../../rtl/iol_sched.sv
iol_group_assume.sv
iol_sched_dut.sv
iol_formal_reset.sv
iol_sched_formal.sv
