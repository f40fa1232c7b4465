[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -f files.f --top eu_blk_sched_fv
prep -top eu_blk_sched_fv

[file files.f]
eu_pkg.sv
eu_blk_sched.sv
eu_blk_sched_props.sv
eu_blk_sched_fv.sv

[files]
../../rtl/pkg/eu_pkg.sv
../../rtl/jobseq/eu_blk_sched.sv
eu_blk_sched_props.sv
eu_blk_sched_fv.sv
