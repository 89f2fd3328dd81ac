[tasks]
prove
progress
cover

[options]
prove: mode prove
progress: mode prove
progress: depth 14
cover: mode cover
cover: depth 16
timeout 300

[engines]
prove: abc pdr
progress: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=2 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
cover: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=2 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
progress: read_slang -D SYNTHESIS --top iol_ingress_formal -G Progress=1 -G Priors=0 -G Lanes=2 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
prep -top iol_ingress_formal
opt -full
progress: chformal -assert2assume t:$check r:FLAVOR=assert %i n:*group_offered_in_time %d n:*group_frame_fed %d n:*frames_posterior %d
select -assert-min 1 t:$check r:FLAVOR=assert %i

[files]
../../rtl/iol_pkg.sv
iol_formal_pkg.sv
../../rtl/iol_skid.sv
../../rtl/iol_prior_gearbox.sv
../../rtl/iol_ingress.sv
iol_ingress_formal.sv
