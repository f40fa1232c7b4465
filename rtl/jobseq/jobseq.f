eu_job_seq_pkg.sv
eu_mul_serial.sv
eu_doppler_est.sv
eu_blk_sched.sv
eu_claims.sv
eu_job_queue.sv
eu_pkt_track.sv
eu_job_ctrl.sv
eu_claim_adv.sv
eu_job_seq.sv
