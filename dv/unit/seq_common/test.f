+incdir+.
+incdir+..
-F ../../../rtl/common/common.f
-F ../../../rtl/jobseq/jobseq.f
seq_stage_stub.sv
seq_refine_stub.sv
../../tb/eu_tb_watchdog.sv
bench.sv
