eu_cfo_pkg.sv
eu_cfo_addr.sv
eu_cfo_search.sv
eu_cfo_feed.sv
eu_cfo_noise.sv
eu_cfo_spectrum.sv
eu_cfo_wbuf.sv
eu_cfo_writer.sv
eu_cfo.sv
