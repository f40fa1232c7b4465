-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
../../tb/eu_tb_watchdog.sv
../../formal/eu_fifo_props.sv
tb.sv
