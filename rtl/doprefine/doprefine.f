eu_dr_pkg.sv
eu_dr_xrd.sv
eu_dr_xqueue.sv
eu_dr_xmul.sv
eu_dr_xwr.sv
eu_dr_xpow.sv
eu_dr_xcorr.sv
eu_dr_mac.sv
eu_dr_isqrt.sv
eu_dr_pmem.sv
eu_dr_psum.sv
eu_dr_align.sv
eu_dr_profile.sv
eu_dr_fine.sv
eu_dr_snap.sv
eu_dr_seq.sv
eu_dop_refine.sv
