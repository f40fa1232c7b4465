eu_ring_wr.sv
