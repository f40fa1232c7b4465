-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
-F ../../../rtl/ring/ring.f
../../tb/eu_tb_watchdog.sv
../../tb/eu_tb_mem_port.sv
../../formal/eu_ring_wr_props.sv
tb.sv
