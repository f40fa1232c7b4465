-F ../../../rtl/common/common.f
-F ../../../rtl/jobseq/jobseq.f
+incdir+../seq_common
../seq_common/seq_stage_stub.sv
../seq_common/seq_refine_stub.sv
../../tb/eu_tb_watchdog.sv
tb.sv
