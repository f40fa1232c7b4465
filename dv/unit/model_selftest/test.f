../../tb/eu_tb_watchdog.sv
tb.sv
