eu_axi_mgr.sv
