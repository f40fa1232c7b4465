../../../rtl/common/eu_rr_arb.sv
../../tb/eu_tb_watchdog.sv
../../formal/eu_rr_arb_props.sv
tb.sv
