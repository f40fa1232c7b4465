+incdir+.
eu_tb_sig_pkg.sv
eu_tb_tdm_drv.sv
eu_tb_apb_host.sv
eu_tb_axi_mem.sv
eu_tb_proto_chk.sv
eu_tb_cpl_chk.sv
eu_tb_watchdog.sv
eu_tb_env.sv
