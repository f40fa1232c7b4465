eu_comb_pkg.sv
eu_comb_weights.sv
eu_comb_mac.sv
eu_comb_equalize.sv
eu_comb_demap.sv
eu_comb_slice.sv
eu_comb_pack.sv
eu_comb_out.sv
eu_comb_fetch.sv
eu_comb_stats.sv
eu_combiner.sv
