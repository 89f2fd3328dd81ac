[tasks]
held_l1 held pdr
held_l2 held pdr
held_l3 held pdr
held_l4 held pdr
bind_l1 bind pdr
bind_l2 bind pdr
bind_l3 bind pdr
bind_l4 bind pdr
order_l1 order
order_l2 order
order_l3 order
order_l4 order
frame_l1 frame pdr
frame_l2 frame pdr
frame_l3 frame pdr
frame_l4 frame pdr
progress_l1 progress pdr
progress_l2 progress pdr
progress_l3 progress pdr
progress_l4 progress pdr
cover_l2 cover

[options]
~cover: mode prove
order: depth 4
cover: mode cover
cover: depth 16
timeout 900

[engines]
pdr: abc pdr
order: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
held_l1: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=1 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_formal_reset.sv iol_ingress_formal.sv
held_l2: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=2 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_formal_reset.sv iol_ingress_formal.sv
held_l3: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=3 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_formal_reset.sv iol_ingress_formal.sv
held_l4: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=4 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_formal_reset.sv iol_ingress_formal.sv
bind_l1: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=1 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_formal_reset.sv iol_ingress_formal.sv
bind_l2: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=2 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_formal_reset.sv iol_ingress_formal.sv
bind_l3: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=3 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_formal_reset.sv iol_ingress_formal.sv
bind_l4: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=4 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_formal_reset.sv iol_ingress_formal.sv
order_l1: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=1 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_formal_reset.sv iol_ingress_formal.sv
order_l2: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=2 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_formal_reset.sv iol_ingress_formal.sv
order_l3: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=3 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_formal_reset.sv iol_ingress_formal.sv
order_l4: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=4 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_formal_reset.sv iol_ingress_formal.sv
frame_l1: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=1 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_formal_reset.sv iol_ingress_formal.sv
frame_l2: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=2 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_formal_reset.sv iol_ingress_formal.sv
frame_l3: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=3 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_formal_reset.sv iol_ingress_formal.sv
frame_l4: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=4 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_formal_reset.sv iol_ingress_formal.sv
progress_l1: read_slang -D SYNTHESIS --top iol_ingress_formal -G Progress=1 -G Priors=0 -G Lanes=1 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_formal_reset.sv iol_ingress_formal.sv
progress_l2: read_slang -D SYNTHESIS --top iol_ingress_formal -G Progress=1 -G Priors=0 -G Lanes=2 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_formal_reset.sv iol_ingress_formal.sv
progress_l3: read_slang -D SYNTHESIS --top iol_ingress_formal -G Progress=1 -G Priors=0 -G Lanes=3 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_formal_reset.sv iol_ingress_formal.sv
progress_l4: read_slang -D SYNTHESIS --top iol_ingress_formal -G Progress=1 -G Priors=0 -G Lanes=4 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_formal_reset.sv iol_ingress_formal.sv
cover_l2: read_slang -D SYNTHESIS --top iol_ingress_formal -G Lanes=2 iol_pkg.sv iol_formal_pkg.sv iol_skid.sv iol_prior_gearbox.sv iol_ingress.sv iol_formal_reset.sv iol_ingress_formal.sv
prep -top iol_ingress_formal
~cover: cutpoint -noscopeinfo w:u_ingress.prior_ready w:u_ingress.prior w:s_prior_tready
held: select -set drop t:$check r:FLAVOR=assert %i n:group_held n:group_size %u %d
held: delete @drop
bind: select -set drop t:$check r:FLAVOR=assert %i n:group_frame_kept n:group_frame_whole %u %d
bind: delete @drop
order: select -set drop t:$check r:FLAVOR=assert %i n:group_symbols_in_order n:symbols_not_invented n:symbols_in_flight n:symbols_held n:held_*_numbered n:skid_* n:frame_sized n:group_size %u %u %u %u %u %u %u %d
order: delete @drop
frame: select -set drop t:$check r:FLAVOR=assert %i n:group_single_frame n:group_single_beat n:group_first_flag n:group_frame_counted n:frames_in_flight %u %u %u %u %d
frame: delete @drop
progress: chformal -assert2assume t:$check r:FLAVOR=assert %i n:*group_offered_in_time %d n:*group_frame_fed %d n:*frames_posterior %d
opt -full
select -assert-min 1 t:$check r:FLAVOR=assert %i

[files]
../../rtl/iol_pkg.sv
iol_formal_pkg.sv
../../rtl/iol_skid.sv
../../rtl/iol_prior_gearbox.sv
../../rtl/iol_ingress.sv
iol_formal_reset.sv
iol_ingress_formal.sv
