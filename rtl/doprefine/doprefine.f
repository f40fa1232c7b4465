eu_dr_mac.sv
eu_dr_isqrt.sv
eu_dr_profile.sv
eu_dr_fine.sv
eu_dop_refine.sv
