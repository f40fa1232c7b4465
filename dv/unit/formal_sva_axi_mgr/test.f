-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
-F ../../../rtl/axi/axi.f
../../tb/eu_tb_watchdog.sv
../../tb/eu_tb_axi_mem.sv
../../formal/eu_axi_mgr_fv_clients.sv
../../formal/eu_axi_mgr_props.sv
tb.sv
