../pkg/eu_pkg.sv
eu_rst_sync.sv
eu_sync.sv
eu_ram_shape_pkg.sv
eu_ram_sp_macro.sv
eu_ram_1r1w_macro.sv
eu_ram_sp.sv
eu_ram_1r1w.sv
eu_tbl_merge.sv
eu_fifo.sv
eu_skid.sv
eu_rr_arb.sv
eu_async_fifo.sv
eu_valid_pipe.sv
eu_tbl_wr_reg.sv
eu_div.sv
eu_umul.sv
eu_cordic.sv
eu_recip.sv
eu_fp_add.sv
eu_fp_mul.sv
eu_fp_rsqrt.sv
