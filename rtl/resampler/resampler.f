eu_rs_fetch.sv
eu_rs_proto.sv
eu_rs_core.sv
eu_rs_store.sv
eu_resampler.sv
