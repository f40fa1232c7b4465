eu_ddc_sin_rom.sv
eu_cic_stage.sv
eu_tdm_rx.sv
eu_ddc.sv
eu_chan_health.sv
eu_capture.sv
