../../../rtl/pkg/eu_pkg.sv
../../../rtl/jobseq/eu_blk_sched.sv
../../tb/eu_tb_watchdog.sv
../../formal/eu_blk_sched_props.sv
tb.sv
