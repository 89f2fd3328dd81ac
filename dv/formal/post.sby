[tasks]
lemma
prove
cover

[options]
lemma: mode prove
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 44
timeout 900

[engines]
lemma: abc pdr
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top iol_post_formal iol_pkg.sv iol_formal_pkg.sv iol_regarray.sv iol_llr_fifo.sv iol_post.sv iol_formal_reset.sv iol_credit_window.sv iol_post_formal.sv
prep -top iol_post_formal
opt -full
lemma: select -set drop t:$check r:FLAVOR=assert %i n:post_queue_short %d
lemma: delete @drop
prove: chformal -assert2assume n:post_queue_short
select -assert-min 1 t:$check r:FLAVOR=assert %i

[files]
../../rtl/iol_pkg.sv
iol_formal_pkg.sv
../../rtl/iol_regarray.sv
../../rtl/iol_llr_fifo.sv
../../rtl/iol_post.sv
iol_formal_reset.sv
iol_credit_window.sv
iol_post_formal.sv
