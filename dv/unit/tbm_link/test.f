+incdir+../../tb
../../tb/eu_tb_sig_pkg.sv
../../tb/eu_tb_tdm_drv.sv
../../tb/eu_tb_watchdog.sv
tb.sv
