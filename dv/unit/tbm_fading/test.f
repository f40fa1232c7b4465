+incdir+../../tb
../../tb/eu_tb_sig_pkg.sv
tb.sv
