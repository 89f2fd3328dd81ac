[tasks]
prove_l1 unbounded
prove_l2 unbounded
prove_l3 bounded
prove_l4 bounded
progress_l1 unbounded progress
progress_l2 unbounded progress
progress_l3 bounded progress
progress_l4 bounded progress
cover_l4 cover

[options]
unbounded: mode prove
bounded: mode bmc
bounded: depth 24
cover: mode cover
cover: depth 16
timeout 300

[engines]
unbounded: abc pdr
bounded: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove_l1: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=1 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
progress_l1: read_slang -D SYNTHESIS --top iol_ingress_formal -G Progress=1 -G Priors=0 -G Lanes=1 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
prove_l2: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=2 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
progress_l2: read_slang -D SYNTHESIS --top iol_ingress_formal -G Progress=1 -G Priors=0 -G Lanes=2 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
prove_l3: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=3 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
progress_l3: read_slang -D SYNTHESIS --top iol_ingress_formal -G Progress=1 -G Priors=0 -G Lanes=3 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
prove_l4: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=4 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
progress_l4: read_slang -D SYNTHESIS --top iol_ingress_formal -G Progress=1 -G Priors=0 -G Lanes=4 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
cover_l4: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=4 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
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
