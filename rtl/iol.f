rtl/iol_pkg.sv
rtl/iol_level_pkg.sv
rtl/iol_reset_sync.sv
rtl/iol_delay.sv
rtl/iol_skid.sv
rtl/iol_mult.sv
rtl/iol_regarray.sv
rtl/iol_table.sv
rtl/iol_regs.sv
rtl/iol_prior_gearbox.sv
rtl/iol_ingress.sv
rtl/iol_sched.sv
rtl/iol_prior_sum.sv
rtl/iol_slice.sv
rtl/iol_axis.sv
rtl/iol_point_unit.sv
rtl/iol_point.sv
rtl/iol_maxstar.sv
rtl/iol_fold.sv
rtl/iol_llr_fifo.sv
rtl/iol_post.sv
rtl/iol_top.sv
