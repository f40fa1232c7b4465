eu_mul_serial.sv
eu_doppler_est.sv
eu_blk_sched.sv
eu_claims.sv
eu_job_queue.sv
eu_job_seq.sv
