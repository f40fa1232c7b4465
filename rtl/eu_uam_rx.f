-F common/common.f
-F regs/regs.f
-F axi/axi.f
-F dma/dma.f
-F capture/capture.f
-F ring/ring.f
-F detector/detector.f
-F jobseq/jobseq.f
-F resampler/resampler.f
-F doprefine/doprefine.f
-F fft/fft.f
-F cfo/cfo.f
-F omp/omp.f
-F combiner/combiner.f
top/eu_fft_share.sv
top/eu_rx_checks.sv
top/eu_uam_rx.sv
