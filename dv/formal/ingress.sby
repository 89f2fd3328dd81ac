[tasks]
prove_l1 prove
prove_l2 prove
prove_l3a prove
prove_l3d prove
bmc_l3 bounded
prove_l4a prove
prove_l4d prove
bmc_l4 bounded
progress_l1 progress
progress_l2 progress
progress_l3o progress
progress_l4o progress
cover_l2 cover

[options]
prove: mode prove
progress: mode prove
bounded: mode bmc
bounded: depth 8
cover: mode cover
cover: depth 16
timeout 900

[engines]
prove: abc pdr
progress: abc pdr
bounded: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove_l1: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=1 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
prove_l2: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=2 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
prove_l3a: read_slang -D SYNTHESIS --top iol_ingress_formal -G Priors=0 -G Lanes=3 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
prove_l3d: read_slang -D SYNTHESIS --top iol_ingress_formal -G Priors=0 -G Lanes=3 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
bmc_l3: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=3 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
prove_l4a: read_slang -D SYNTHESIS --top iol_ingress_formal -G Priors=0 -G Lanes=4 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
prove_l4d: read_slang -D SYNTHESIS --top iol_ingress_formal -G Priors=0 -G Lanes=4 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
bmc_l4: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=4 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
progress_l1: read_slang -D SYNTHESIS --top iol_ingress_formal -G Progress=1 -G Priors=0 -G Lanes=1 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
progress_l2: read_slang -D SYNTHESIS --top iol_ingress_formal -G Progress=1 -G Priors=0 -G Lanes=2 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
progress_l3o: read_slang -D SYNTHESIS --top iol_ingress_formal -G Progress=1 -G Priors=0 -G Lanes=3 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
progress_l4o: read_slang -D SYNTHESIS --top iol_ingress_formal -G Progress=1 -G Priors=0 -G Lanes=4 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
cover_l2: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=2 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_ingress_formal.sv
prep -top iol_ingress_formal
opt -full
prove_l3a: select -set drop t:$check r:FLAVOR=assert %i n:group_held n:group_size %u %d
prove_l3a: delete @drop
prove_l3d: select -set drop t:$check r:FLAVOR=assert %i n:group_frame_kept n:group_frame_whole %u %d
prove_l3d: delete @drop
prove_l4a: select -set drop t:$check r:FLAVOR=assert %i n:group_held n:group_size %u %d
prove_l4a: delete @drop
prove_l4d: select -set drop t:$check r:FLAVOR=assert %i n:group_frame_kept n:group_frame_whole %u %d
prove_l4d: delete @drop
progress: chformal -assert2assume t:$check r:FLAVOR=assert %i n:*group_offered_in_time %d n:*group_frame_fed %d n:*frames_posterior %d
progress_l3o: select -set drop t:$check r:FLAVOR=assert %i n:*group_offered_in_time n:*frames_posterior %u %d
progress_l3o: delete @drop
progress_l4o: select -set drop t:$check r:FLAVOR=assert %i n:*group_offered_in_time n:*frames_posterior %u %d
progress_l4o: delete @drop
select -assert-min 1 t:$check r:FLAVOR=assert %i

[files]
../../rtl/iol_pkg.sv
iol_formal_pkg.sv
../../rtl/iol_skid.sv
../../rtl/iol_prior_gearbox.sv
../../rtl/iol_ingress.sv
iol_ingress_formal.sv
