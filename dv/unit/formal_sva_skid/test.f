../../../rtl/common/eu_skid.sv
../../tb/eu_tb_watchdog.sv
../../formal/eu_skid_props.sv
tb.sv
