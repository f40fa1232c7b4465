eu_det_pkg.sv
eu_det_fd_rom.sv
eu_det_front.sv
eu_det_ref.sv
eu_det_corr.sv
eu_det_metric.sv
eu_det_track.sv
eu_fine_grid.sv
eu_det_fine.sv
eu_det_align.sv
eu_det_issue.sv
eu_det_decide.sv
eu_det_event.sv
eu_detector.sv
