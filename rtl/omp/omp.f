eu_omp_pkg.sv
eu_omp_phasor.sv
eu_omp_mac.sv
eu_omp_argmax.sv
eu_omp_corr.sv
eu_omp_qr_pkg.sv
eu_omp_qr_seq.sv
eu_omp_qr.sv
eu_omp_load.sv
eu_omp_arrays.sv
eu_omp_hbuf.sv
eu_omp_wr.sv
eu_omp_job.sv
eu_omp_ctx.sv
eu_omp_cir.sv
eu_omp_slices.sv
eu_omp_blk.sv
eu_omp.sv
