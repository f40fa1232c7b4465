Verification
============

We verify the receiver against one transaction-level reference model, written from the
specification without reading the RTL. The model is a floating-point receiver in NumPy and SciPy
that works on the same 24-bit ADC samples the testbench drives onto the TDM lines. It also contains
the transmitter, the acoustic plant and the ADCs that produce those samples. Every expected value in
the top-level tests comes from this model. Where the model and the RTL disagree, the specification
decides which one is fixed.

Reference model
---------------

The model lives in ``dv/model``. It is packet-level and block-level, not cycle-level.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``mode.py``
     - operating mode, range rules, subcarrier map, host tables (DDC FIR, resampler prototype, chirp references)
   * - ``transmitter.py``
     - preamble, OFDM blocks from the map (data, comb pilots with QPSK symbols, band-edge nulls), postamble, recorded bits
   * - ``plant.py``
     - paths with their own delay, gain and time dilation, surface-scatter fading, colored ambient noise at a set SNR per hydrophone, dead and clipping hydrophones, 24-bit ADC
   * - ``receiver.py``
     - DDC, detector, Doppler estimate, carrier Doppler removal, resampler, residual CFO search, ZP overlap-add or CP removal, FFT, OMP, noise variance, MMSE combining, max-log LLRs, post-equalization SNR
   * - ``stimulus.py``
     - scenarios of packets in a row and the ADC stimulus file (one frame a line, eight 24-bit words in hex, channel 0 first)
   * - ``regmap.py``, ``hostfile.py``, ``descriptor.py``
     - register fields read from ``dv/tb/eu_reg_map.svh``, table word formats, the configuration file the testbench replays, memory layouts
   * - ``toptest.py``, ``topcheck.py``
     - scenario and expected results of the top-level tests, and the comparison of memory dumps with the model
   * - ``benchtest.py``
     - scene and host files of the tests on the shared bench, and the reference run on the bench's own samples
   * - ``refine.py``, ``toprefine.py``
     - the refinement pass (spans, profiles, alignment, fine timing) and the sequencer's use of it, which ``receiver.receive`` runs when the mode sets ``refine_enable``; reference runs and checks of the top-level tests of the pass
   * - ``selftest.py``
     - checks of the model against independent implementations
   * - ``sweep.py``
     - the parameter sweep

The model follows the specification in these points, because the RTL comparison depends on them:

- The DDC is the fifth-order CIC (decimation phase R - 1) and the 32-tap FIR with the quantized host taps, in floating point. The CIC keeps the gain R^5 / 2^cic_shift that the shift leaves (0.949 at R 12 and 24), and the host taps correct it together with the droop.
- The detector takes the largest normalized metric in the hold window after the first crossing, interpolates the nine complex correlations around the peak to 1/16 sample with the specified 8-tap taps (signed 2.14) and fits the specified parabola, rounded to 1/256 sample. Times are reference start positions. The host's sweep_delay is still found with a band-limited kernel, because it describes the reference and not the detector.
- The scale is a = M / L_nom - 1, both peak times are corrected by sweep_delay·a, and the resampler places output n at t_pre + (d0 + OSR (n - Lpc))(1 + a), with the 65-phase prototype and linear interpolation between phases.
- The residual CFO search evaluates the host grid, then a Fibonacci search on the 1/256-subcarrier lattice that starts from the grid best and evaluates at most cfo_refine points. Rotation restarts at every block window.
- OMP runs in double precision with atoms at delays q / O, q = 0 to Lg O, and stops at S_max atoms or when the residual energy falls below eta P sigma^2. Noise variance is the mean null-bin energy per channel.
- LLRs use the constellation table of the specification, g den (d1 - d0), rounded and saturated to ±127, in increasing bin order within a block.

The model departs from the specification in two places, and both are reported as specification
faults below. It removes the carrier Doppler as exp(+j 2 pi a/(1 + a) (fc/fb)(i - i0)), and it
evaluates atoms and H with the signed subcarrier frequency (k - N for k >= N/2).

The model checks itself with ``python3 dv/model/selftest.py``, which prints one PASS or FAIL line
per check and exits non-zero on a failure.

.. list-table::
   :header-rows: 1

   * - Check
     - Against
     - Limit
   * - resampler at ratios 1/2, 200/402 and 201/400
     - ``scipy.signal.resample_poly``
     - error below -50 dB in band
   * - ZP overlap-add and FFT of a block through a four-tap channel
     - ``numpy.fft`` of the circular convolution
     - relative error below 1e-9
   * - OMP on a synthetic channel of four paths, one at the guard edge
     - the planted delays and gains
     - exact delays, gains within 0.01
   * - OMP invariants
     - residual energy never increases, no atom picked twice
     - exact
   * - LLR signs of BPSK, QPSK, 16-QAM and 64-QAM at high SNR, Gray levels
     - transmitted bits, the constellation table
     - every sign
   * - DDC tone
     - tone frequency and gain
     - within one bin, gain 0.125 ± 0.01
   * - fractional peak of a shifted chirp
     - the planted shift
     - 1/32 sample
   * - end to end at a = -1%, 0, +0.5% and +1%, 25 dB per hydrophone
     - plant scale and bits
     - scale within 1e-4, every LLR sign
   * - the top-level checks on memory dumps made from the model, and on the same dumps with every seventh LLR negated
     - ``topcheck.Checker``
     - the first accepted, the second refused

Testbench
---------

The testbench is SystemVerilog in ``dv/tb``, built with Verilator 5.052 as the test contract
describes. ``eu_tb_env`` instantiates the top level with every model and is shared by the top-level
tests.

.. list-table::
   :header-rows: 1

   * - Module
     - Role
   * - ``eu_tb_tdm_drv``
     - ADC lines. Plays the stimulus file, or frames pushed at run time through an ``eu_tb_frame_link``, on four lines, two 32-bit slots per line, samples MSB first in bits 31 to 8, sync during the MSB of slot 0. Idle frames are zero. The bit clock rate is set per test, and a frame sync can be moved to make framing errors.
   * - ``eu_tb_apb_host``
     - APB4 host. Read, write, expected-error write, read-and-compare, polling, table loading through TBL_SEL and TBL_DATA, commit with the COMMIT_STATUS result.
   * - ``eu_tb_axi_mem``, ``eu_tb_mem_port``
     - AXI memory and internal-port memory with seeded random latency and backpressure, reset with the core. They share their storage, settings, random draws and error ranges (``eu_tb_mem_store.svh``). ``+mem_port_b_lat_min`` and ``+mem_port_b_lat_max`` give the internal port's B responses a latency range of their own, and without them the draws are unchanged. The AXI memory also tags every ring word with the frame written into it and checks the resampler's reads against them (see Ring frame tags and error statuses).
   * - ``eu_tb_proto_chk``
     - AXI and APB protocol assertions on the top's ports: handshake stability, INCR bursts of at most 16 beats of 16 bytes that never cross 4 KB, W bursts matching AW lengths, R and B only for open IDs, RLAST placement, nothing raised or accepted in reset, APB phases and PSTRB.
   * - ``eu_tb_cpl_chk``
     - Ordering from port-visible behaviour. No read overlaps an open write, no write overlaps an open read or another ID's open write, a descriptor write-back only after every output write of its job has its B response, the job-done interrupt only after the write-back's B response, and every ring frame a job reads comes from one pass of the writer.
   * - ``eu_tb_watchdog``
     - cycle limit per test, ``+watchdog_cycles=N`` overrides it
   * - ``eu_tb_env``
     - clocks (core 333 MHz), resets, configuration file replay, interrupt service, memory dumps

Every testbench ends a hung run on a cycle watchdog of its own (``eu_tb_watchdog``), so a hang
fails the test and never waits for the runner's wall-clock limit, which the mutant runner counts
as undecided. The limit is about three to four times the cycles that the test takes on the longest
of its seeds (in ``seeds`` and ``regress_seeds``), rounded up to a round figure. Tests on a shared
bench give it in their ``plusargs`` file as ``+watchdog_cycles=N``, except the ``seq_`` tests,
which set it through ``set_limit``. Other tests with a testbench of their own give it in that
testbench. ``doppler_coarse``,
``doppler_refine``, ``doppler_trials`` and ``rs_span_scratch`` work it out from their case, also
through ``set_limit``, and the plusarg overrides it. Every run that ends by ``$finish`` prints
``watchdog: N of M cycles``, and an expired watchdog prints the same figures in its error, so the
limit of a test whose length changes is set again from that line. ``tbm_fading``, ``tbm_noise``,
``tbm_plant`` and ``tbm_tx`` run in zero simulated time and have no clock to count.

A testbench that drives a unit's ``rst_ni`` releases it away from the rising clock edge, by a
nonblocking assignment on the edge or a blocking one at the falling edge. Every unit releases its
reset through one flop of its own, and a blocking release on the rising edge races that flop, which
the release assertion of ``eu_rst_sync`` reports. The unit then leaves reset on the next rising edge.

We planted hangs by hand in a copy of the tree. With the combiner's command ready held low,
``comb_modes`` ended on its watchdog at 35,000 cycles in 0.3 s of wall time on every seed. With
mutant 32 (``run_q`` of ``eu_dr_mac`` held high), seven of the eleven ``dr_abort`` seeds ended
at 250,000 cycles in 3.0 s each, which kills the mutant. At that speed the former limit of 60 M
cycles would take about 12 minutes. ``smoke_regs`` waiting for an interrupt that never comes ended
at 3,500 cycles in 0.6 s. A hung top-level test on the shared bench still runs three to four
times as long as a passing one, several minutes on a loaded machine.

Tests feed the environment three kinds of file from their ``gen.py``: ``adc.hex`` (the stimulus),
``config.txt`` (register writes, table loads, commits with the expected outcome, descriptors and the
checker's memory regions) and ``dumps.txt`` (memory areas written out for ``check.py``). Tests on
the shared bench write ``scene.txt`` in place of ``adc.hex``, and the bench writes the samples it
made (see Top-level tests on the signal models).

Top-level tests run the TDM bit clock three times the core period (111 MHz against 333 MHz) rather
than 13.5 times. The capture needs 17 core cycles per frame and its event crossings need the core
clock at least twice the bit clock, and the detector needs 2 ceil(L/8) cycles per baseband sample,
so a frame of 192 core cycles leaves both far from their limits with 128-sample references.

Signal models
~~~~~~~~~~~~~

The transmitter, the acoustic plant and the ADCs are also SystemVerilog classes in
``eu_tb_sig_pkg`` and generate the samples at run time. The transmitter builds ZP or CP packets
from the tables and registers of a configuration file, with random bits from its own seed and
its own radix-2 IFFT, and interpolates them to fs. The plant reads that envelope for every path
at its own delay, gain and time dilation with a 16-tap windowed-sinc interpolator, applies
sum-of-sinusoids fading, puts the result on the carrier and adds noise shaped to a set slope at
a set in-band SNR per hydrophone. The ADC model rounds and saturates to 24 bits and pushes each
frame to the driver. The testbench can write the ADC samples (``adc.hex``) and the transmitted
bits (``tx_bits.txt``, one line of 0 and 1 per packet), so the reference receiver runs on the
same samples.

The transmitter equals ``transmitter.transmit`` for the same bits, apart from the reference
model's upsampler gain of OSR, which the ADC level removes.

.. list-table::
   :header-rows: 1

   * - Test
     - Check
     - Limit
     - Measured
   * - ``tbm_plant``
     - one path, pulses every 20 ms, energy centroids fitted against transmit time, three cases (a = +0.005, -0.0073, 0)
     - 1 + a within 1e-7, delay and the 1.4 us array offset within 10 ns, pulse energy g^2 (1 + a) within 1e-3
     - 1 + a exact to 1e-9, delay within 0.02 ns, offset within 0.22 ns, energy within 6e-6
   * - ``tbm_noise``
     - Welch PSD of 2^17 ADC frames, six SNRs from 3 to 18 dB, a dead and an overdriven hydrophone
     - slope over 1 kHz to 100 kHz within 0.5 dB per decade of -17, in-band level within 0.3 dB of -30 dBFS minus the SNR, no clipping elsewhere
     - slope -16.56 to -16.70, level within 0.09 dB, dead channel all zero, 92% of the overdriven samples clipped
   * - ``tbm_fading``
     - 64 Rayleigh faders at 5 Hz for 100 s each, 64 Rice faders with depth 0.3, then one Rayleigh path at 100 Hz through the plant on eight hydrophones for 0.35 s (gain recovered from 48-frame blocks)
     - mean power within 0.05 of 1, autocorrelation within 0.05 of J0(2 pi fd tau) at six lags, rms crossing rate within 8% of sqrt(2 pi) fd / e, Rice mean and scattered power within 0.03. Through the plant, power within 0.15 and autocorrelation within 0.12 at four lags
     - power 0.999, largest autocorrelation error 0.033 (120 ms), crossing rate 4.52 against 4.61 per second, Rice 0.837 and 0.299. Through the plant, power 1.029 and largest autocorrelation error 0.032
   * - ``tbm_tx``
     - four modes from configuration files, every block demodulated by a direct DFT, then ``check.py`` against ``transmitter.transmit``
     - symbols within 1e-4, pilots exactly on the comb of the PILOT registers, ZP guard zero, every drawn bit mapped, difference from the reference model 1e-9 of the rms
     - symbol error 9.2e-6 worst, guard 8.7e-17, difference 1.7e-15
   * - ``tbm_link``
     - two QPSK packets of the e2e mode through three paths (two fading), 15 dB SNR, streamed by the driver at 12 times the real bit rate, lines decoded in the testbench, then the reference receiver in ``check.py``
     - every frame on the lines equals ``adc.hex``, both packets found, scale within 1e-4 of the plant, at most 1% of the bits wrong
     - 25,250 frames equal, scale 0.003999 and 0.003987 against 0.004, 0 of 882 bits wrong in each packet, post-EQ SNR 21.1 and 19.3 dB

The two memory models include ``dv/tb/eu_tb_mem_store.svh`` for their storage, plusarg settings, random draws and error ranges. The include path is given from the repository root, where every build runs Verilator. A class would have changed the order of ``$urandom`` draws in the testbenches around the models, so the shared code is textual. The logs of ``axi_mgr``, ``dma_ring`` and ``ring_wr`` are identical before and after the change.

Metrics
-------

These limits are used by ``dv/model/topcheck.py``.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Metric
     - Limit
   * - LLR agreement
     - sign agreement on data bits whose reference LLR magnitude is at least 16, and mean absolute difference over every data LLR
     - 0.98 and 6 LSB
   * - Doppler estimate
     - a = ratio / 2^32 - 1 from the completion, against the model and against the plant's first path
     - 5e-5 and 2e-4 for the short CI packets, 2e-5 in 95% of trials in the sweep
   * - OMP response
     - error of H from the written CIR against the channel the block saw (noise-free model run, LS on every used bin), after one complex scale per block and channel, compared with the same error of the double-precision OMP
     - within 1 dB in 95% of block-channel pairs
   * - latency
     - completion cycle minus post_cycle from the completion
     - the packet's air time, packet length / fb at 333 MHz
   * - post-equalization SNR
     - transmitted symbol energy over the equalization error
     - within 0.5 dB of the model, sweep only

The complex scale in the OMP metric removes block exponents and the free phase origin of the
rotations, which the specification does not fix. A delay error is not removed by it.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Scenario
     - Checks
   * - ``dv/unit/model_selftest``
     - runs ``selftest.py`` from ``check.py``, the testbench only carries it
     - the reference model, not the RTL
   * - ``dv/top/smoke_regs``
     - after reset: ID and VERSION, one legal mode committed and applied, a table write into the active bank refused and one into the other bank accepted, 25 commits that each break one range rule (including P = 4,096 and Lg at N/Dp), Lg = N/Dp - 1 accepted
     - COMMIT_STATUS result and rule of every commit, the whole active set unchanged after every refusal
   * - ``dv/top/e2e_qpsk``
     - N 256, B 48 kHz at OSR 2, R 2 (fb 96 kS/s), fc 60.5 kHz, ZP with Lg 32 and Lpc 8, Dp 2, P 56, O 2, S_max 14, QPSK, 8 hydrophones at 15 dB, five paths inside Lg - Lpc, scale 0.5% ± 0.02%, three blocks, two packets on the same channel 96 samples apart
     - LLRs, Doppler, OMP response and latency per packet, plus every checker
   * - ``dv/top/reset_tdm``
     - TDM reset alone for 200 to 263 bit clocks in the second block of packet 0, packet 1 after 1,500 samples
     - APB in the first core cycle after the release, CAPTURE_GAPS non-zero, AXI traffic through the reset, packet 0 completes with CAPTURE_GAP, packet 1 against the model
   * - ``dv/top/reset_core``
     - core and memory reset after packet 0's postamble, in the middle of a W burst, then the host sets the block up again and posts one descriptor
     - APB in the first cycle after the release, no AXI transaction survives the reset, packet 1 against the model
   * - ``dv/top/faults``
     - packet 0 sent without its postamble, packet 1 with hydrophone 3 dead (zero samples) and hydrophone 5 clipping (40 times the level), 400 samples apart
     - packet 0 completes with NO_POSTAMBLE, packet 1 has channel mask 0xD7 and matches the model run on the six remaining channels
   * - ``dv/top/ring_wrap``
     - ring of 2^12 frames, one packet placed across the ring end, memory slowed to 35% AW, W and AR readiness, 40% R and B validity and up to 64 cycles of latency
     - the packet against the model, ring generations in ``eu_tb_cpl_chk``, no deadlock within the watchdog
   * - ``dv/top/mode_change``
     - packet 0 in the e2e mode, then a second mode (N 512, Lg 24, references of 256, S_max 16, O 1) loaded into bank 1 and committed while packet 0 is open, packet 1 in the second mode
     - COMMIT_STATUS reads PENDING, each packet against the model in its own mode, the active reference lengths are 256 afterwards, no extra packet is found
   * - ``dv/top/status_errors``
     - four one-block packets of the e2e mode (N 256, QPSK, 8 hydrophones at 15 dB) from the signal models, 500 samples apart. The memory answers SLVERR to every read of descriptor 0's scratch area and DECERR to every write of descriptor 1's LLR buffer (``+axi_mem_rd_err_*`` and ``+axi_mem_wr_err_*``). JOB_WATCHDOG is set to 10,000 cycles and committed between packets 1 and 2, and set back to 0 between packets 2 and 3
     - packets 0 and 1 complete with AXI_ERROR, packet 2 with TIMEOUT, no earlier than 10,000 cycles after its postamble and with no block finished, packet 3 against the model. Both error windows answered at least once, both commits applied, JobDone and JobError raised, and no overrun, queue-full, ring-error, descriptor-error, no-postamble or capture-gap cause. Seed 1 passes: 680 read and 2 write bursts answered with an error, packet 3 with sign agreement 1.000 and 0.02 LSB mean difference, and 10,167 cycles from packet 2's postamble to its completion. With ``--coverage`` it hits cover_status_axi_error once and cover_status_timeout once. Only one of the two AXI_ERROR records is counted there, and cover_status_ok counts one completion more than the records that read OK. We take it that the LLR-write job offers its completion with status OK, before the DECERR responses arrive, and that the DMA writes AXI_ERROR into the record, which is what the host sees
   * - ``dv/top/status_queue``
     - six one-block packets of the e2e mode, 280 samples apart, in a ring of 2^12 frames and a descriptor ring of eight with none posted. Packets 0 to 2 hold their claims, so the ring end reaches packet 0's claim while packet 3 is open, and packet 4 closes with four jobs held. Five descriptors are posted after packet 4, and packet 5 follows 1,500 samples later
     - packets 0, 1, 2 and 5 against the model in descriptors 0, 1, 2 and 4, packet 3 completes with OVERRUN and no block, and before the posting STATUS shows claims held and no job running, DESC_HEAD is 0, and NoDesc, QueueFull and Overrun have been raised but not JobDone. Seed 1 passes: packets 0, 1, 2 and 5 agree with the model (sign agreement 1.000), packet 3 completes with OVERRUN and no block, and STATUS is 0x30 with DESC_HEAD 0 before the posting. An earlier run stopped on the top-level assertion that no ring burst lands on a claimed frame: packet 0's claim started inside burst 528, and the writer sent that burst with the claimed frames' strobes low. The writer now refuses a whole burst whose last frame reaches the claim limit. With ``--coverage`` it hits cover_no_descriptor, cover_queue_full and cover_status_overrun once each and cover_ring_wrap_claimed twice.
   * - ``dv/top/dop_scale``
     - fc 140 kHz, B 4 kHz at OSR 2 (R 24, fc/B = 35), N 128, Lg 16, Lpc 4, Dp 2, P 48, S_max 12, one block, hyperbolic references of 96 samples (sweep_delay 4,314.67), W_r 96, L_nom 488, a direct path and two surface paths (1 to 3 Hz, depth 0.5) inside the guard, every path at a plant scale of exactly -1% (seed 1), 0 (seed 2) and +1% (seed 3), 8 hydrophones at 15 dB, the signal at -45 dBFS at the ADC
     - status, the refined interval L_nom (1 + a) within 0.025 samples of the model's refined one and the scale within 1e-4 of the plant, t_pre and t_post at one offset to the model's within the same 0.025 samples, REFINE_NO_PEAK 0, JOB_RATIO after the pass equal to the completion's, LLRs, OMP response and latency with ``topcheck.Checker``. CI runs seeds 2 and 3, and seed 1 runs in ``make regress``. Seeds 1 and 3 pass. At -1% the device refined -0.0099737 to -0.0099657 (model -0.0099653, 0.0002 samples apart, 3.4e-5 from the plant) with OMP 8 of 8 (worst +0.64 dB). At +1% it refined +0.0101819 to +0.0100618 (model +0.0100602, 0.0008 samples apart, 6.2e-5 from the plant), so a job that kept its coarse ratio would fail both the interval and the plant check. Seed 2 (a = 0) keeps its coarse ratio -0.0000240 (model refined -0.0000320, 0.0039 samples apart) and fails the OMP response with 5 of 8 pairs within 1 dB (worst +3.03 dB), which is listed in ``dv/known_issues.txt``. Every other check of seed 2 holds. Sign agreement is 1.000 in all three, with mean differences of 0.20 to 0.29 LSB. The host saw 136.7 k cycles from the job's start to the refined ratio, against about 131 k from the cycle formula, and the last LLR came 0.59 M to 1.11 M cycles after the postamble (air time 24.3 M). Each seed simulates 5.7 M cycles, 565 to 712 s on the loaded machine
   * - ``dv/top/scale_edges``
     - N 512, B 48 kHz at OSR 4 (R 1), fc 60 kHz, Lg 32, Lpc 8, Dp 8, P 60, O 2, S_max 15, QPSK, one block, one 256-sample up-chirp as both references (sweep_delay 462.43, L_nom 2,496), 8 hydrophones at 15 dB, four paths within 7 samples that share the plant scale and do not fade, the scale exactly +1% on seed 1 and -1% on seed 2, bit clock at two core clocks
     - LLRs, Doppler, OMP response, peak times and latency against the model, and the cover points of OSR 4 and of ±1%. Seed 2 passes with the scale -0.010005 (model -0.010005, plant -0.010000), sign agreement 1.000 on 506 strong bits, 0.23 LSB mean difference, OMP 8 of 8 (worst +0.11 dB) and the last LLR 216 k cycles after the postamble. Seed 1 misses the OMP response with 7 of 8 pairs within 1 dB (worst +1.50 dB) and is listed in ``dv/known_issues.txt``. Its scale is +0.009996 (model +0.010001), with sign agreement 1.000 on 548 bits and 0.37 LSB. Each seed simulates about 0.99 M cycles in 89 to 103 s of processor time
   * - ``dv/top/refine_abort``
     - the e2e mode with one block and hyperbolic references of 128 samples, W_r 96 (OSR Lg + 32), two packets 240 samples apart at a scale of 0.5%, 8 hydrophones at 15 dB. The host polls STATUS until the first job is active and writes ABORT 34,329 cycles later, 30% into the pass by the cycle formula
     - just before the abort the job is active with status OK and JOB_RATIO still holds the coarse ratio, packet 0 completes with ABORTED, no block and no output, the job leaves within 2,000 cycles of the abort, CLAIMS_HELD clears before packet 1 opens, REFINE_NO_PEAK stays 0, no AXI transaction is left open, and packet 1 is checked as in ``dop_scale``. Seed 1 passes: the job ended 78 cycles after the abort with every claim released, packet 1's refined scale +0.0049795 against the model's +0.0049849 (0.0042 samples over L_nom 768), sign agreement 1.000 on 191 LLRs, 0.05 LSB mean difference, OMP 8 of 8
   * - ``dv/top/desc_error_clear``
     - one one-block packet of the ``status_errors`` mode. The memory answers SLVERR to every read of descriptor 0 (``+axi_mem_rd_err_*``), and IrqDescError is left out of IRQ_ENABLE. Before the packet the host reads IRQ_STATUS and clears every pending cause, reads it again, writes DESC_CLEAR with the window still in place, reads and clears again, lifts the window (scene event ``reads_ok``) and writes DESC_CLEAR once more
     - IRQ_STATUS bit 7 is set after each failed fetch and reads 0 after its W1C while the error is held, STATUS.DESC_ERROR stays set until the good fetch and reads 0 after it and after the job, the memory refused exactly two reads, and the packet is held to ``Checker.check_packet``. Seed 1 passes in 74 s of processor time
   * - ``dv/top/cfo_slow_scratch``
     - N 128 at OSR 2 and R 2, Lg 16, Dp 2, one block, a CFO grid of one candidate, statistics on, 8 hydrophones at 15 dB, five paths at 0.4%. Every ID answers in 2 to 20 cycles except one (scene key ``latency``): B on the CFO scratch-write ID 4 150 to 600 cycles after the last W beat (seed 1), or R on the CFO scratch-read ID 3 as late after its AR (seed 2)
     - no assertion, status OK, and scale, LLRs, OMP response, latency and statistics against the model. Both seeds pass in 138 s of processor time. The late reads of seed 2 alone never brought the failure that seed 1 finds
   * - ``dv/top/refine_wide_window``
     - N 128 at OSR 4 and R 2 (fc 60.5 kHz), Lg 16, Dp 2, one block, hyperbolic references of 128 samples (L_nom 768), one path that does not fade, 8 hydrophones at 20 dB. Seed 2 (CI) is at a = 0 with W_r 290, seeds 1 and 3 at ±0.4% with W_r 300
     - the model runs the pass. The job is held to ``Checker.check_packet``, to a refined interval within 0.025 samples of the model's and to REFINE_NO_PEAK 0, or, where the model keeps the coarse values, to REFINE_NO_PEAK 1 and its coarse record. All three seeds refine. Seed 2 (+0.0000509, the model's) misses the OMP response in one of 8 pairs (+3.59 dB), which is listed in the known issues. Each seed takes about 99 s of processor time
   * - ``dv/top/refine_plateau``
     - N 512 CP at OSR 2 and R 2 (fc 60.5 kHz), Lg 118, Lpc 4, one block, hyperbolic references of 128 samples, D0 139 (L_nom 1,410), W_r 277, one path at +0.4% that does not fade, 8 hydrophones at 17 dB, a descriptor posted ahead
     - status OK, REFINE_NO_PEAK 0, the refined interval within 0.025 samples of the model's, the scale within 2e-4 of the plant, and LLRs and OMP as in ``Checker.check_packet``. The check also prints the model's result without the alignment floor (alignment -245, scale -0.170). Seed 1 passes with +0.0040004 against the model's +0.0040005 (plant +0.004), sign agreement 1.000 and OMP 8 of 8, in about 80 s of processor time. On the RTL without the floor it completed OK with 1 + a = 0.829638 at alignment -245, the model's result without the floor
   * - ``dv/top/ring_error_span``
     - N 128, one block, W_r 123, a descriptor posted ahead and one packet. The ring burst of frames 792 to 799, 64 frames past the postamble's end and inside the postamble span, is answered SLVERR about 1,700 cycles after the job's first ring read (scene keys ``write_error`` and ``tag_ring_errors``)
     - status OVERRUN with no block, no LLR and nothing written to the LLR or CIR buffers, DROP_FRAMES 8 and DROP_PACKETS 0, RingError, Overrun, JobDone and JobError raised, and no claim held at the end. Seed 1 passes in about 0.6 core-minutes
   * - ``dv/top/capture_stop_refine``
     - N 128, one block, one packet and a descriptor posted. The host polls STATUS until BOUNDARY shows the packet closed and writes CTRL 2 (capture off, detector on) 37 samples after the postamble event while the TDM lines run on (scene key ``capture_stop``). Seed 1 runs the pass at W_r 123 (2 Lg + 91), seed 2 makes the same stop without the pass
     - the job completes within 150,000 cycles of the stop, in the block's own cycles from the start of the CTRL write, with JobDone and no claim held, either as CAPTURE_GAP with no block, an LLR count of 0 and an untouched LLR buffer (seed 1 only), or as OK against the model with the coarse scale and REFINE_NO_PEAK as the pass gives. Seed 1 completes CAPTURE_GAP 21 cycles after the stop, and seed 2 OK after 45,587 cycles. Both seeds take about 2.1 core-minutes
   * - ``dv/top/capture_stop_written``
     - N 128 at B 96 kHz (R 1, OSR 2), Lg 16, Dp 2, one block, chirps of 128 samples, the pass at W_r drawn from 96 to 127, 8 hydrophones at 15 dB, four paths near 0.5%, one packet with a descriptor posted ahead, capture started on the pinned grid and a bit clock of 3.15 ns against the 3 ns core clock (scene key ``bit_period_ps``). We compute claim_end from the model's coarse peaks on the job record's values, exactly (margin floor(T/2), span L_post + W - 1) and with the padding of the earlier formula (margin ceil(T/2) + 4, span L_post + W_r + 4), and check the exact one against the last frame that the resampler reads for every output of both spans and the block. Every path is moved by one delay so that one of them lies half a frame past a chosen frame on the device's grid (the model's frame k is the device's frame k + 1), and CTRL is written 2 so that the write completes on bit 30 of an ADC frame. Seeds 1 and 2 place the exact claim_end c on a multiple of 8 and stop in the last ADC frame of baseband frame c + 3 (seed 1) or c (seed 2, where frame c - 1 is taken before the write and leaves the filter after it). Seed 3 places c one past a multiple of 8 and stops in the last ADC frame of c + 2, so the job needs the first held frame. Seeds 5 and 6 place the padded claim_end p on a multiple of 8, nine frames above the exact one. Seed 5 writes CTRL 2 in the first ADC frame of baseband frame p and CTRL 3 10 cycles later in the same ADC frame (scene key ``capture_resume_after``), while frame p - 1 is still in the DDC. Seed 6 stops in the last ADC frame of p - 5, so the capture end p - 8 lies between the exact and the padded end. The scene key ``capture_stop_at f b c`` places the write on bit b of stimulus frame f and reads COMMIT_PTR_LO and STATUS right after it, or after the resume, and c cycles later. Seed 4 is not used because the combiner's time-0 assertion trips from its random initial state
     - the claim ends on the bench's samples equal the planned ones and lie at least 0.2 samples from a frame edge, and the writes complete on the planned bit and cycle. After a stop COMMIT_PTR_LO 3,000 cycles later equals the capture end, no ring burst at or above it is written, and the burst below it leaves before the stop (seeds 1, 3 and 6) or after it (seed 2). After the resume the burst below p leaves after the resume, COMMIT_PTR_LO passes p, and ring frames p - 16 to p + 15 match the model's baseband within 1e-4 of the signal power per frame. Seeds 1, 2, 5 and 6 complete OK and are held to ``Checker.check_packet`` against the model with the pass, with t_pre and t_post within 0.25 samples of the model's, the job's last ring read exactly one below the exact claim_end and REFINE_NO_PEAK 0. Seed 3 completes CAPTURE_GAP within 2,000 cycles of the stop with no block, no LLR, untouched LLR and CIR buffers, the model's coarse scale and times, and ring reads below the capture end. JobDone is raised (JobError on seed 3 only), and no claim or job is left. All five seeds pass. Seeds 1, 2, 5 and 6 decode with sign agreement 1.000 (0.00, 0.02, 0.01 and 0.04 LSB mean difference), seed 5's ring frames are within 1.4e-6 of the model, and seed 3 ends CAPTURE_GAP 56 cycles after the stop. The seeds take about 16, 17, 9, 17 and 16 s of processor time
   * - ``dv/top/capture_resume_close``
     - the ``capture_stop_written`` mode with one path at scale 0 and two packets 1,300 samples apart, both descriptors posted, capture pinned and a bit clock of 3.15 ns. Packet 0's job completes before packet 1 ends. The scene key ``capture_resume_close f b c p`` writes CTRL 2 so that the write completes on bit b of stimulus frame f, with p set reads STATUS until BOUNDARY is set, and writes CTRL 3 c cycles later. Seed 1 stops on bit 30 of the ADC frame four baseband frames after the frame that makes packet 1's postamble peak final (end of the hold window and four positions past the peak, from the model), so the postamble event comes while capture is off, and resumes 40 cycles after BOUNDARY, while the record is computed. Seed 2 stops three frames above the first multiple of 8 at least one frame past packet 1's claim_end and stays off as long as seed 1. Seed 3 writes CTRL 2 on the bit of seed 1 and CTRL 3 13 cycles later, inside the same ADC frame
     - the model's decision frame and claim_end on the bench's samples match the plan, packet 0 completes before the stop and is held to ``Checker.check_packet`` with t_pre and t_post within 0.25 samples of the model's and its last ring read one below claim_end, and the ADC frames lost across the stop, counted from the ring bursts, equal those that ended while capture was off within one (none in seed 3). Seed 1: packet 1's postamble event comes after the stop and the resume 22 to 120 cycles after it, and the job completes CAPTURE_GAP within 2,000 cycles of the resume with no block, no LLR, untouched LLR and CIR buffers, no ring read and the model's coarse scale and times. Seeds 2 and 3: packet 1 is held to ``Checker.check_packet`` with its last read one below claim_end, below the capture end in seed 2. REFINE_NO_PEAK 0, JobDone (JobError on seed 1 only) and no other cause, and no claim or job left. All three seeds pass: seed 1 resumes 48 cycles after the postamble event with 62 ADC frames lost and completes CAPTURE_GAP 130 cycles after the resume, and seeds 2 and 3 decode with sign agreement 1.000. The seeds take about 18, 26 and 26 s of processor time
   * - ``dv/top/capture_gap_span``
     - N 128 at B 96 kHz (R 1, OSR 2), Lg 16, Lpc 4, Dp 2, one block, chirps of 128 samples, the pass at W_r drawn from 96 to 127, 8 hydrophones at 15 dB, one path at scale 0, descriptors posted ahead, capture started on the pinned grid and a bit clock of 3.15 ns (scene key ``bit_period_ps``). A TDM reset held over four ADC frames (scene key ``tdm_reset``) cuts the ADC frame that would give baseband frame G, planned from the model's peaks. On seed 1 G lies between the postamble event (hold window, profile alignment and close) and the postamble span's last frame, claim_end - 1, while the job runs its pass. On seed 2 it lies at least 16 frames past claim_end. On seed 3 it is placed as on seed 1 against the second of two packets 708 samples apart, whose job waits in the queue behind the first
     - the ring burst that holds G is the planned one and 5 or 6 ADC frames are lost, CAPTURE_GAPS reads 1 after the release and CaptureGap is raised. The postamble event comes before the gap, and claim_end from the completion's own t_post and ratio lies past the held burst. On seeds 1 and 3 the job across the gap completes CAPTURE_GAP with no block, no LLR, untouched LLR and CIR buffers and the model's coarse scale and times, within 3,000 cycles of the gap (seed 1) or of the first job's completion (seed 3). Its ring reads stay below the held burst (seed 1) or are absent (seed 3). Seed 2 and the first job of seed 3 are held to ``Checker.check_packet`` with t_pre and t_post within 0.25 samples of the model's and ring reads below the held burst. REFINE_NO_PEAK is 0, JobDone (and JobError on seeds 1 and 3) is raised, and no claim or job is left. All three seeds pass. Seed 1 ends CAPTURE_GAP within 321 cycles of the gap after reading frames 311 to 463, and seed 3's queued job ends 35 cycles after the first job with no read. The decoded jobs agree with the model (sign agreement 1.000, 0.00 LSB) and read up to claim_end - 1. The seeds take about 8, 16 and 16 s of processor time
   * - ``dv/top/refine_latency``
     - the ``lat_n256`` mode (N 256, Dp 2, P 128, O 2, S_max 32 with eta 1/256, Lg 48, B 96 kHz at R 1, fc 60 kHz, two blocks, 8 hydrophones at 20 dB, 8 paths at 0.5%) with hyperbolic references of 512 samples and W_r 1,024, in a ring of 2^17 frames (seed 1) and 2^14 frames (seed 2). Seed 1 plays the frames from a tenth of L_nom before the postamble on at the real bit clock (scene key ``real_bclk_frame``), so the wait for the postamble span, the pass and the blocks run at their real lengths. Seed 2 stays at the fast clock, at which the writer wraps its ring onto the job's claim during the pass
     - as ``dop_scale``, and on seed 1 the cycles from the postamble event to the completion against the packet's air time (3.996 M cycles), as measured, with the wait to the job's start, the pass and the blocks printed apart. Seed 1 passes: 3.27 M cycles (0.82 of the air time). The job starts 424 cycles after the postamble event and works on the preamble span while the writer commits the postamble span. Before the job started ahead of the postamble span the same seed took 4.05 M cycles (1.01), 1.77 M of them before the start, and with the pass on the MAC lanes 4.40 M at the fast clock. Its refined scale is +0.0049983 against the model's +0.0049962 (0.0038 samples). Seed 2 passes, with the refined scale +0.0050027 against +0.0050022 and its latency (2.28 M cycles at the fast clock) printed but not compared. Seed 1 simulates 6.1 M cycles in about 14 minutes
   * - ``dv/top/refine_worst`` (``make top-refine-worst``, not in CI)
     - the largest cost of the pass on the shortest packet it allows: fb 192 kS/s (B 96 kHz at R 1, OSR 2), fc 60 kHz, hyperbolic references of 4,096 samples at both ends (sweep_delay 5,298.8), W_r 1,024, gaps of 65 samples, one block of N 128 with Lg 16, Lpc 4, Dp 2, no band-edge nulls, P 64, O 2 and S_max 16, a packet of 8,610 samples (air time 14.93 M cycles), 8 hydrophones at 20 dB, 5 paths at +1%, ring of 2^17 frames, scratch area of 229,888 bytes. The bench runs the real bit clock, because the detector needs 1,024 cycles per sample with these references and the faster clock of the other tests overflowed its input FIFO
     - as ``dop_scale``, and the cycles from the postamble event to the completion against the air time, with the wait for the ring writer, the pass and the block printed apart. With the pass on eu_fft seed 1 passes: 3.76 M cycles (0.25 of the air time) in the previous release's ``make regress`` (0fd656b), of which 487 pass before the job starts, 3.67 M go to the pass and 0.10 M to the block (5.52 M, 1.76 M of them before the start, before the job's earlier start). The refined scale is +0.0100062 against the model's +0.0100057 (0.0023 samples of L_nom) and 6.2e-6 from the plant, sign agreement 1.000 on 67 strong bits, 0.20 LSB, OMP 8 of 8. It simulates 22.9 M cycles in 48 minutes, 53 with the build and the check. That run was made on a tree in which the eu_fft pass was still being changed. The design with the pass on the MAC lanes gave the same scale, times, LLRs and OMP figures and failed the latency alone, 21.81 M cycles (1.46 of the air time) with 19.95 M in the pass (19.94 M from the cycle formula), in 39.2 M simulated cycles and 53 minutes

After a core reset every register is back at reset, so the first AXI transfer after it can only come
once the host has set up a descriptor. The reset tests therefore check the first-cycle access on APB
and check on AXI that the port starts clean, not that a transfer happens in that cycle.

The refinement tests run ``receiver.receive`` with the pass, so the model's job takes its times,
scale, block start and carrier step from ``refine.sequencer_pass``, as eu_job_seq does after a
RefineOk answer. The host sees the pass only through STATUS and JOB_RATIO. With ``watch_job`` in
the scene the testbench polls them and writes ``job_watch.txt``: the cycle at which the first job
is active, with its coarse ratio, and the cycle at which JOB_RATIO changes to the refined one. A
refined ratio equal to the coarse one leaves JOB_RATIO unchanged, and then only the job's end is
seen. ``abort_in_pass`` writes ABORT a set number of cycles after the start and follows the job
and CLAIMS_HELD until both clear.

Each descriptor gets the scratch area of the interface specification's scratch layout
(``toptest.scratch_bytes``). With the pass enabled that is the larger of the block arrays and the
pass's spans and reference spectrum, 98,816 bytes in the ``refine_latency`` mode and 229,888 at
W_r 1,024 with references of 4,096. The buffers of descriptor i start i slot strides from their
region's base. The stride is 1 MB and doubles until the largest buffer fits, so the areas of two
jobs never overlap, and the model refuses a mode whose four slots would run into the next region
(16 MB on).

The limit of 0.025 samples on the refined interval comes from the model itself. Moving the model's
coarse peaks by up to 0.2 samples, the bias seen between the device's and the model's detectors,
moved its refined interval by up to 0.0145 samples in the ``dop_scale`` mode, 0.0144 in the
``refine_abort`` mode and 0.021 in the ``refine_latency`` mode. A job that kept its coarse scale
fails the check whenever its coarse scale is more than 5.1e-5 from the refined one. In 18 model
trials of the ``dop_scale`` mode on the Python plant that was so in 10 of the 12 at a = ±1%
(5.7e-5 to 4.3e-4) and in none of the 6 at a = 0, so the check shows the pass at ±1% only. The
capture start is not pinned, so the times are held to one common offset, and the offset itself
only to 2 samples. ``dop_scale`` seed 1, ``refine_abort`` and ``refine_latency`` seed 1 ran
under ``dv/run_tests.py``, which stops at the first failing seed. ``dop_scale`` seeds 2 and 3 and
``refine_latency`` seed 2 ran by hand on an earlier build of the same bench, with
their ``gen.py``, the simulator and ``check.py`` called as the runner calls them.

With the pass on the MAC lanes the latency target could not hold at the largest window and
references: W_r 1,024 and references of 4,096 samples at fb = 192 kS/s cost 19.94 M cycles in
the pass, against a packet of about 16.5 M cycles of air time. With the correlation by transforms
the pass takes 3.66 M cycles there (``dr_cycles``). ``refine_worst`` measures the one-block form
of this case at the real bit clock. In the previous release's ``make regress`` (0fd656b) the last LLR came 3.76 M
cycles after the postamble (0.25 of the air time): 487 cycles before the job's start, 3.67 M in the
pass and 0.10 M in the block, with the refined scale equal to the model's (+0.0100062). On a tree in
which the job still waited for the postamble span before it started, it came 5.52 M cycles after
the postamble (0.37 of the air time), 1.76 M of them before the job's start. With the pass on the
MAC lanes it came at 1.46 of the air time, with 19.95 M in the pass.

``make top-doppler`` runs ``dv/top/dop_scale/long`` with ``dv/top/dop_scale/long/run.py`` into
``build/top_doppler``: the ``dop_scale`` test with a packet of 0.5 s at 5 dB per hydrophone (the
mode of the Doppler scale trials: N 256, Lg 64, three blocks, references of 512, W_r 160, L_nom
3,488, the signal at -52 dBFS), seeds 1 to 3 at -1%, 0 and +1%, and the scale held to 2e-5 of the
plant. Each seed simulates about 30 M cycles. This release's ``make regress`` ran all three seeds
(4,655 s for the three).

.. list-table::
   :header-rows: 1

   * - Seed
     - refined scale (coarse), model, plant
     - cycles from the job's start to the refined ratio
     - last LLR after the postamble
     - LLR sign agreement (strong bits), mean difference
     - OMP pairs within 1 dB, worst excess
   * - 1 (-1%)
     - -0.0100165 (-0.0100310), -0.0100155, -0.0100000
     - 1,985,389
     - 2.26 M cycles
     - 1.000 (201), 0.39 LSB
     - 21 of 24, +3.39 dB
   * - 2 (0)
     - +0.0000045 (+0.0000067), +0.0000045, 0
     - 572,616
     - 0.79 M cycles
     - 1.000 (323), 0.49 LSB
     - 22 of 24, +1.35 dB
   * - 3 (+1%)
     - +0.0099963 (+0.0099493), +0.0099968, +0.0100000
     - 414,602
     - 0.65 M cycles
     - 1.000 (448), 0.66 LSB
     - 22 of 24, +1.28 dB

Every seed meets the 2e-5 target (1.65e-5, 4.5e-6 and 3.7e-6 from the plant) and lies within 1.0e-6
of the model's refined scale. Every seed fails the OMP response on two or three pairs of 24, which were not traced in this run. An earlier run of seeds 3 and
1 by hand, on a tree before the job's earlier start, gave +0.0099941 and -0.0100154 with 22 of 24
pairs each.

Parameter sweep
---------------

``python3 dv/model/sweep.py`` runs the sweep on the model, at 5 dB SNR per hydrophone, with five
paths and packets of at least 0.5 s. With ``--write DIR`` it also writes the stimulus, configuration
and expected results of every trial, in the files the end-to-end testbench reads, so the RTL can be
run on the same samples. It is a make target outside CI (``make sweep``). Its 15 rows (five points at
three scales, 20 trials each) take several core-hours, so they run ``SWEEP_JOBS`` at a time, each in
a process of its own.

.. list-table::
   :header-rows: 1

   * - Point
     - fc
     - B, OSR, R
     - N, Dp, P
     - S_max
     - Scales
   * - B4k_osr2_fc140k_N128
     - 140 kHz (largest fc/B, 35)
     - 4 kHz, 2, 24
     - 128, 2, 56
     - 14
     - -1%, 0, +1%
   * - B4k_osr2_fc140k_N8192
     - 140 kHz
     - 4 kHz, 2, 24
     - 8,192, 4, 1,792
     - 32
     - -1%, 0, +1%
   * - B48k_osr2_fc60k_N256
     - 60.5 kHz
     - 48 kHz, 2, 2
     - 256, 2, 112
     - 28
     - -1%, 0, +1%
   * - B24k_osr4_fc40k_N128
     - 40 kHz
     - 24 kHz, 4, 2
     - 128, 2, 48
     - 12
     - -1%, 0, +1%
   * - B96k_osr2_fc60k_N8192
     - 60 kHz
     - 96 kHz, 2, 1
     - 8,192, 4, 1,792
     - 32
     - -1%, 0, +1%

S_max is the largest the mode allows, min(32, P/4). Every point uses one 256-sample up-chirp as
both references and a detection threshold of 0.15. The sweep uses a pilot comb that runs through
bin 0 across the whole used band (``--comb wrap``), because the specified comb cannot cover both
halves of the band (see the findings). ``--comb half`` runs the specified comb.

The points below have been run on the model, with few trials, so the 95% figures are the
largest error seen. The other three points have not been run on the model. The RTL runs at
points of their own, below.

.. list-table::
   :header-rows: 1

   * - Point
     - Scale
     - Trials detected
     - Scale error, largest
     - Post-EQ SNR, lowest
     - OMP error, median
   * - B4k_osr2_fc140k_N128
     - -1%
     - 4 of 4
     - 1.7e-4
     - 7.7 dB
     - -9.0 dB
   * - B4k_osr2_fc140k_N128
     - 0
     - 4 of 4
     - 5.0e-5
     - 7.2 dB
     - -8.5 dB
   * - B4k_osr2_fc140k_N128
     - +1%
     - 4 of 4
     - 1.9e-4
     - 7.2 dB
     - -8.6 dB
   * - B48k_osr2_fc60k_N256
     - -1%
     - 3 of 3
     - 2.4e-6
     - 10.1 dB
     - -12.3 dB
   * - B48k_osr2_fc60k_N256
     - 0
     - 3 of 3
     - 4.9e-7
     - 9.6 dB
     - -10.9 dB
   * - B48k_osr2_fc60k_N256
     - +1%
     - 3 of 3
     - 3.0e-6
     - 9.1 dB
     - -10.3 dB

At B = 4 kHz the model itself misses the 2e-5 Doppler target by up to ten times. A 256-sample
chirp at fc/B = 35 has a sweep bias of 11,500 fb samples per unit scale (115 samples at 1%), the
dilated chirp loses correlation, and fading paths a few samples apart pull the interpolated peak
differently at the two ends. With the default threshold of 0.25 two of four packets at -1% were
not detected. We expect the target to need longer, Doppler-invariant (hyperbolic) references at
this point, which the host can load without a design change.

In the previous release the model half of ``make sweep`` ran with its default of 20 trials a row and four
rows at a time (``dv/model/sweep.py -j 4``), and was stopped after four of its 15 rows to free the
machine for the final CI run. Those rows confirm the finding above with more trials.

.. list-table::
   :header-rows: 1

   * - Point
     - Scale
     - Trials detected
     - Scale error, 95th percentile
     - Post-EQ SNR, lowest
     - OMP error, median
     - Time
   * - B4k_osr2_fc140k_N128
     - -1%
     - 20 of 20
     - 1.48e-3
     - -6.0 dB
     - -8.7 dB
     - 449 s
   * - B4k_osr2_fc140k_N128
     - 0
     - 20 of 20
     - 5.13e-5
     - 6.8 dB
     - -8.2 dB
     - 450 s
   * - B4k_osr2_fc140k_N128
     - +1%
     - 20 of 20
     - 2.39e-4
     - -2.6 dB
     - -8.1 dB
     - 461 s
   * - B4k_osr2_fc140k_N8192
     - -1%
     - 3 of 20
     - 2.36e-5
     - -5.7 dB
     - -0.0 dB
     - 1,757 s

RTL sweep
~~~~~~~~~

``python3 dv/top/sweep/run.py`` runs the RTL at the points of ``sweep.rtl_points()`` in
``dv/model/sweep.py``. It builds the shared bench (``dv/top/bench``) once into ``build/sweep``
with the flags of ``dv/run_tests.py``, unless the model is already there (``--rebuild`` forces
it), and then runs the binary once per point and seed in a folder of its own
(``build/sweep/POINT/seed_N``), two at a time (``-j``). Each folder gets a generated
``scene.txt``, ``config.txt`` and ``dumps.txt``, and the bench's own ``adc.hex``,
``adc_clean.hex`` and ``tx_bits.txt`` go through the reference receiver afterwards, so the device
and the model see the same samples. ``make sweep`` runs the model sweep and then this runner.

The runner takes seeds 1, 2 and 3 unless ``--seeds`` names others. It runs one seed of every
point before the next seed, the longest streams first, so a sweep cut short still holds every
point. ``--resume`` keeps every run that already has its ``figures.json``.

The LLR gain of each run is taken from a model run on the Python plant with the same settings,
because the configuration is written before the bench makes its samples. The bit clock runs at
two core clocks (``+bclk_ratio=2``), and the stream runs on for one air time after the packet,
so the bench waits as long as the latency target allows.

Points
^^^^^^

Every run sends one packet through five paths (the first fixed, four fading at 2 Hz) with the
stated scale, at 5 dB SNR per hydrophone. The seed draws the paths, the bits and the noise. The
RTL points cannot keep the 0.5 s packets of the model sweep. A block at N 8,192 and B 4 kHz lasts
2 s, far beyond what the simulator can play, so N 8,192 runs at B 96 kHz and the smallest N at
B 4 kHz. Between them the points reach every range bound of the test plan at least once. S_max
is min(32, P/4) at every point, and the dictionary oversampling O takes the values 1, 2 and 4
that ``omp_o_log2`` can hold.

Each point is configured as the specification recommends for its carrier (Packet format and
Refinement pass).

- Points with fc/B above 5, where the 1% carrier Doppler exceeds 6% of the swept band and the
  detector's coarse scale is good to about 1e-4 only, use hyperbolic references of 48 samples at
  rate B (96 at OSR 2, 192 at OSR 4) over 0.79 B, with sweep_delay = L (fc + Bs/2) / Bs, and the
  refinement pass with W_r = max(96, OSR·Lg + 32). Their gaps hold 1% of sweep_delay plus a
  quarter of the hold window and 8 samples, and det_hold and post_margin are 32.
- The other points use one linear up-chirp as both references (128 samples, 512 at N 8,192) with
  sweep_delay from ``receiver.sweep_delay`` and no pass.
- The CFO grid of a point with the pass spans the residual carrier of its refined scale error.
  A scale error δa leaves δa (fc/B) N subcarriers of carrier in the block, so the 2e-5 target
  of 0.5 s packets would leave 0.09 subcarrier at fc 140 kHz and N 128. These packets last 73 to
  84 ms, and their refined scale has been seen up to 5.1e-4 from the plant, so we size the grid
  for δa = 6e-4 (``sweep.PASS_SCALE_ERROR``). The half-width is that residual rounded up to whole
  subcarriers (2.7 at fc 140 kHz and N 128, 3.8 at fc 100 kHz and N 512), the candidates lie
  half a subcarrier apart (step 128, the largest the CFO_GRID rule allows), and 10 refinement
  points take the Fibonacci search down to its bracket of 5.
- The points without the pass keep the default grid of -1 to +1 subcarrier (9 candidates, 8
  refinement points). The scale errors measured at each of them (at most 1.3e-4 from the plant,
  and 6.5e-6 at N 8,192) leave at most 0.11 subcarrier.
- The signal level at the ADC is the highest whole dB at which the signal and the plant's
  ambient noise stay 6 rms under full scale, less 3 dB. The noise rises as f^-1.7 below the band,
  so its total power is 34 dB above the in-band noise at fc 140 kHz and B 4 kHz, and 11 dB at
  fc 60 kHz and B 96 kHz. The level is therefore -48 dBFS at fc 140 kHz and -27 to -32 dBFS
  elsewhere. The Python plant of the same run puts the largest sample 4.8 to 7.1 dB under full
  scale.
- The detection threshold is 0.15, except at the N 8,192 point. There the ambient noise below
  12 kHz passes the DDC's transition band, and with one hydrophone the metric peaks near 0.1 at
  5 dB, so the point detects at 0.06 with 512-sample chirps. At 0.15 the model found no packet
  on two of three seeds of the Python plant. Even at 0.06 one of the three bench seeds stays
  undetected (see Results), so 5 dB is the edge of this point.

.. list-table::
   :header-rows: 1

   * - Point
     - fc, B, OSR
     - N, Lg, Dp, P, O, S_max
     - guard, modulation
     - hydrophones
     - scale
     - references, pass
     - CFO grid, subcarriers (candidates, refinement)
     - ADC level
   * - N128_B4k_osr2_fc140k_O1_bpsk_zp_h8
     - 140 kHz, 4 kHz, 2
     - 128, 16, 2, 56, 1, 14
     - ZP, BPSK
     - 8
     - -1%
     - HFM 96 (sweep_delay 4,314.7), W_r 96
     - -3 to +3 (13, 10 points)
     - -48 dBFS
   * - N128_B4k_osr4_fc140k_O2_64qam_cp_h4
     - 140 kHz, 4 kHz, 4
     - 128, 16, 2, 48, 2, 12
     - CP, 64-QAM
     - 4
     - +1%
     - HFM 192 (sweep_delay 8,629.3), W_r 96
     - -3 to +3 (13, 10 points)
     - -48 dBFS
   * - N128_B4k_osr2_fc10k_O2_qpsk_cp_h8
     - 10 kHz, 4 kHz, 2
     - 128, 16, 2, 56, 2, 14
     - CP, QPSK
     - 8
     - 0
     - LFM 128 (sweep_delay 453.9), none
     - -1 to +1 (9, 8 points)
     - -30 dBFS
   * - N512_B8k_osr2_fc100k_O2_16qam_cp_h8
     - 100 kHz, 8 kHz, 2
     - 512, 32, 4, 112, 2, 28
     - CP, 16-QAM
     - 8
     - +0.5%
     - HFM 96 (sweep_delay 1,571.8), W_r 96
     - -4 to +4 (17, 10 points)
     - -43 dBFS
   * - N256_B48k_osr2_fc60k_O2_16qam_cp_h2
     - 60.5 kHz, 48 kHz, 2
     - 256, 32, 2, 112, 2, 28 (two blocks)
     - CP, 16-QAM
     - 2
     - -1%
     - LFM 128 (sweep_delay 261.2), none
     - -1 to +1 (9, 8 points)
     - -31 dBFS
   * - N1024_B24k_osr4_fc40k_O4_qpsk_zp_h8
     - 40 kHz, 24 kHz, 4
     - 1,024, 64, 4, 192, 4, 32
     - ZP, QPSK
     - 8
     - +1%
     - LFM 128 (sweep_delay 319.0), none
     - -1 to +1 (9, 8 points)
     - -32 dBFS
   * - N8192_B96k_osr2_fc60k_O4_64qam_zp_h1
     - 60 kHz, 96 kHz, 2
     - 8,192, 256, 4, 1,792, 4, 32
     - ZP, 64-QAM
     - 1
     - -0.5%
     - LFM 512 (sweep_delay 664.1), none
     - -1 to +1 (9, 8 points)
     - -27 dBFS

Checks
^^^^^^

The runner measures each run against the reference receiver and writes
``build/sweep/sweep_table.txt`` (one line a run), ``sweep_table.rst`` (the tables below) and
``sweep.json``. It exits non-zero on any miss and on any run that did not complete. ``--report``
writes the tables from the runs already made and runs nothing.

- Post-equalization SNR from the equalized-symbol snapshot against the model's, within 0.5 dB.
- OMP response from the written CIR against the double-precision OMP, within 1 dB in 95% of the
  block-channel pairs of the whole sweep, all seeds together.
- LLR sign agreement and mean difference as in the top-level tests.
- Doppler scale within 5e-5 of the model. The 2e-5 target needs 0.5 s packets and is measured by
  the Doppler trials. The tables also give the distance to the plant's scale.
- Last LLR after the postamble within the packet's air time.

Results
^^^^^^^

Results of the RTL half of ``make sweep`` (``dv/top/sweep/run.py -j 3``, seeds 1 to 3) on the
final RTL of the previous release (0fd656b), with the CFO grids sized for the refined scale error (see
Points). The regression's own sweep step was stopped in its model half (see Regression),
and this run was made by hand on the same tree beside the rest of ``make regress``, a
layout run and a synthesis run. All 21 runs were made, and 20 of them give figures. The times are
wall-clock seconds of a run, stimulus and reference run included.

.. list-table::
   :header-rows: 1

   * - Point
     - runs
     - OMP pairs within 1 dB
     - largest SNR gap to the model
     - scale, largest gap to the model
     - latency, largest share of air time
     - time a run
   * - N128_B4k_osr2_fc140k_O1_bpsk_zp_h8
     - 3
     - 23 of 24
     - 0.16 dB
     - 1.4e-05
     - 0.039
     - 224 to 247 s
   * - N128_B4k_osr4_fc140k_O2_64qam_cp_h4
     - 3
     - 12 of 12
     - 0.13 dB
     - 8.0e-06
     - 0.009
     - 189 to 193 s
   * - N128_B4k_osr2_fc10k_O2_qpsk_cp_h8
     - 3
     - 23 of 24
     - 0.38 dB
     - 1.1e-10
     - 0.003
     - 193 to 218 s
   * - N512_B8k_osr2_fc100k_O2_16qam_cp_h8
     - 3
     - 24 of 24
     - 0.40 dB
     - 5.0e-07
     - 0.021
     - 220 to 234 s
   * - N256_B48k_osr2_fc60k_O2_16qam_cp_h2
     - 3
     - 12 of 12
     - 0.02 dB
     - 1.2e-05
     - 0.020
     - 38 to 40 s
   * - N1024_B24k_osr4_fc40k_O4_qpsk_zp_h8
     - 3
     - 24 of 24
     - 0.05 dB
     - 6.0e-06
     - 0.030
     - 116 to 125 s
   * - N8192_B96k_osr2_fc60k_O4_64qam_zp_h1
     - 2 (1 did not run)
     - 2 of 2
     - 0.00 dB
     - 1.1e-06
     - 0.049
     - 248 to 257 s
   * - sweep
     - 20
     - 120 of 122 (98.4%)
     -
     -
     -
     -

Over the sweep 120 of 122 block-channel pairs (98.4%) are within 1 dB of the double-precision OMP,
so the OMP target is met. The two pairs outside are seed 1 of the fc 10 kHz point (+3.00 dB, that
run's post-equalization SNR 0.38 dB under the model's) and seed 3 of the BPSK point at fc 140 kHz
(+1.46 dB).

Every run that gives figures meets its post-equalization SNR, status, LLR, scale and latency
targets. The largest SNR gap is 0.40 dB (the N 512 point, seed 2), every strong LLR sign agrees
with the model, the device's scale lies within 1.4e-5 of the model's, and the last LLR is written
within 0.049 of the air time at worst (the N 8,192 point). One run gives no figures.
``N8192_B96k_osr2_fc60k_O4_64qam_zp_h1`` seed 2 completes no job. The model finds no packet on the
bench's samples either, because the preamble metric peaks at 0.045 against the threshold of 0.06.
With one hydrophone at 5 dB the point detects on seeds 1 and 3 only, so it does not reliably allow
5 dB. At 10 dB it detects on seed 2 and meets every target (-0.30 against -0.38 dB, 1 of 1 pair).

The previous run of the sweep, on the RTL before this release's port registers and with the
default CFO grid of -1 to +1 subcarrier at every point, had 121 of 122 pairs within 1 dB and
missed the SNR target on seed 3 of the BPSK point at fc 140 kHz (7.31 against 6.48 dB), where both
CFO searches ended at the grid's edge (-319/256). With the sized grid that seed gives 10.59 against
10.46 dB, and both searches end inside the grid, at -343/256 (device) and -363/256 (model), next to
the 1.39 subcarriers that the refined scale's 3.0e-4 leaves. The OSR 4 point gains most, because
its refined scale lies up to 5.0e-4 from the plant, which leaves 2.2 subcarriers of carrier. Its
seed 1 now equalizes to 7.82 dB on the device against -4.56 dB with the default grid, and seed 3
to 10.83 dB against 2.73 dB.

The refined scale at the points with the pass lies up to 5.1e-4 from the plant, against 2e-5 to
8e-5 at the other points. These packets last 73 to 84 ms with 96- and 192-sample references, so
the 2e-5 target, which holds for 0.5 s packets, is not measured here. It is measured by the
Doppler trials.

.. list-table::
   :header-rows: 1

   * - Point
     - Seed
     - post-EQ SNR, RTL / model
     - OMP pairs within 1 dB, worst excess
     - LLR sign agreement (strong bits), mean difference
     - scale, RTL minus model / minus plant
     - latency / air time (cycles)
     - status
     - time
   * - N128_B4k_osr2_fc140k_O1_bpsk_zp_h8
     - 1
     - 10.69 / 10.55 dB
     - 8 of 8, +0.14 dB
     - 1.000 (42), 0.49 LSB
     - -4.6e-06 / +4.8e-05
     - 0.93 M / 24.98 M
     - 0
     - 247 s
   * - N128_B4k_osr2_fc140k_O1_bpsk_zp_h8
     - 2
     - 11.38 / 11.54 dB
     - 8 of 8, +0.49 dB
     - 1.000 (27), 0.29 LSB
     - +1.0e-06 / +9.6e-06
     - 0.98 M / 24.98 M
     - 0
     - 224 s
   * - N128_B4k_osr2_fc140k_O1_bpsk_zp_h8
     - 3
     - 10.59 / 10.46 dB
     - 7 of 8, +1.46 dB
     - 1.000 (35), 0.98 LSB
     - +1.4e-05 / -3.0e-04
     - 0.98 M / 24.98 M
     - 0
     - 225 s
   * - N128_B4k_osr4_fc140k_O2_64qam_cp_h4
     - 1
     - 7.82 / 7.86 dB
     - 4 of 4, +0.01 dB
     - 1.000 (118), 1.17 LSB
     - -7.2e-06 / +5.0e-04
     - 0.22 M / 24.27 M
     - 0
     - 193 s
   * - N128_B4k_osr4_fc140k_O2_64qam_cp_h4
     - 2
     - 9.21 / 9.34 dB
     - 4 of 4, +0.54 dB
     - 1.000 (151), 2.15 LSB
     - -8.0e-06 / +7.8e-05
     - 0.22 M / 24.27 M
     - 0
     - 189 s
   * - N128_B4k_osr4_fc140k_O2_64qam_cp_h4
     - 3
     - 10.83 / 10.82 dB
     - 4 of 4, +0.01 dB
     - 1.000 (142), 0.23 LSB
     - -1.7e-06 / +3.6e-04
     - 0.23 M / 24.27 M
     - 0
     - 189 s
   * - N128_B4k_osr2_fc10k_O2_qpsk_cp_h8
     - 1
     - 10.40 / 10.78 dB
     - 7 of 8, +3.00 dB
     - 1.000 (56), 0.42 LSB
     - +1.1e-10 / +8.1e-06
     - 0.07 M / 25.31 M
     - 0
     - 218 s
   * - N128_B4k_osr2_fc10k_O2_qpsk_cp_h8
     - 2
     - 9.93 / 9.92 dB
     - 8 of 8, +0.01 dB
     - 1.000 (52), 0.05 LSB
     - +3.1e-11 / -3.3e-05
     - 0.06 M / 25.31 M
     - 0
     - 198 s
   * - N128_B4k_osr2_fc10k_O2_qpsk_cp_h8
     - 3
     - 11.78 / 11.67 dB
     - 8 of 8, +0.41 dB
     - 1.000 (56), 0.52 LSB
     - +1.1e-10 / +8.1e-06
     - 0.07 M / 25.31 M
     - 0
     - 193 s
   * - N512_B8k_osr2_fc100k_O2_16qam_cp_h8
     - 1
     - 10.05 / 10.06 dB
     - 8 of 8, +0.00 dB
     - 1.000 (625), 0.08 LSB
     - -5.0e-07 / +6.4e-05
     - 0.58 M / 27.97 M
     - 0
     - 234 s
   * - N512_B8k_osr2_fc100k_O2_16qam_cp_h8
     - 2
     - 8.50 / 8.10 dB
     - 8 of 8, +0.00 dB
     - 1.000 (733), 1.34 LSB
     - -3.4e-07 / +1.1e-05
     - 0.58 M / 27.97 M
     - 0
     - 220 s
   * - N512_B8k_osr2_fc100k_O2_16qam_cp_h8
     - 3
     - 8.98 / 9.01 dB
     - 8 of 8, +0.01 dB
     - 1.000 (767), 0.33 LSB
     - +6.1e-08 / -1.2e-04
     - 0.59 M / 27.97 M
     - 0
     - 222 s
   * - N256_B48k_osr2_fc60k_O2_16qam_cp_h2
     - 1
     - 5.34 / 5.35 dB
     - 4 of 4, +0.01 dB
     - 1.000 (506), 0.60 LSB
     - +2.9e-06 / +3.1e-05
     - 0.10 M / 5.11 M
     - 0
     - 38 s
   * - N256_B48k_osr2_fc60k_O2_16qam_cp_h2
     - 2
     - 4.95 / 4.94 dB
     - 4 of 4, -0.00 dB
     - 1.000 (497), 0.46 LSB
     - +1.2e-05 / -1.1e-04
     - 0.10 M / 5.11 M
     - 0
     - 40 s
   * - N256_B48k_osr2_fc60k_O2_16qam_cp_h2
     - 3
     - 4.89 / 4.86 dB
     - 4 of 4, +0.02 dB
     - 1.000 (514), 0.61 LSB
     - +8.7e-06 / +1.3e-04
     - 0.10 M / 5.11 M
     - 0
     - 38 s
   * - N1024_B24k_osr4_fc40k_O4_qpsk_zp_h8
     - 1
     - 11.67 / 11.65 dB
     - 8 of 8, +0.01 dB
     - 1.000 (591), 0.12 LSB
     - +5.2e-06 / -1.5e-05
     - 0.46 M / 16.21 M
     - 0
     - 125 s
   * - N1024_B24k_osr4_fc40k_O4_qpsk_zp_h8
     - 2
     - 11.48 / 11.53 dB
     - 8 of 8, +0.01 dB
     - 1.000 (766), 0.21 LSB
     - +6.0e-06 / +4.6e-05
     - 0.47 M / 16.21 M
     - 0
     - 116 s
   * - N1024_B24k_osr4_fc40k_O4_qpsk_zp_h8
     - 3
     - 11.62 / 11.61 dB
     - 8 of 8, +0.00 dB
     - 1.000 (666), 0.14 LSB
     - +1.7e-06 / +6.0e-05
     - 0.49 M / 16.21 M
     - 0
     - 121 s
   * - N8192_B96k_osr2_fc60k_O4_64qam_zp_h1
     - 1
     - -0.55 / -0.56 dB
     - 1 of 1, -0.00 dB
     - 1.000 (15,809), 0.28 LSB
     - -1.1e-06 / -6.4e-07
     - 1.52 M / 31.19 M
     - 0
     - 257 s
   * - N8192_B96k_osr2_fc60k_O4_64qam_zp_h1
     - 2
     - did not run: simulation exit 0, no pass line
     -
     -
     -
     -
     -
     - 398 s
   * - N8192_B96k_osr2_fc60k_O4_64qam_zp_h1
     - 3
     - 0.59 / 0.59 dB
     - 1 of 1, -0.00 dB
     - 1.000 (17,806), 0.16 LSB
     - -2.2e-07 / +6.5e-06
     - 1.49 M / 31.19 M
     - 0
     - 248 s

Noise estimates at fc 140 kHz
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

This trace was made on the previous point list, in which both points at fc 140 kHz ran 128-sample
linear chirps at 25 dB without the refinement pass.

We traced the noise gap of the 64-QAM point to the CFO search and found no fault in the noise
measure of either side. A rerun of the point (seed 1) on this tree, before any change below, gave
device noise fields 8.1 to 10.3 dB above the model's, with the scale at -0.005402 against the
model's -0.005306. The model run again on the same samples at the device's scale and t_pre chose
the device's CFO offset exactly (-157/256) and came within 0.47 dB of its noise fields. The gap
came from three causes.

- Both coarse scales lie 3e-4 to 4e-4 off the plant, which leaves 1.4 to 1.8 subcarriers of
  carrier, and the default grid with its refinement reaches only 1.25. The model ended at the
  grid edge (-319/256) next to the null-energy minimum near -1.35 subcarriers, while the device,
  0.43 subcarrier further out, fell into a shallow minimum at -0.61 with about 10 dB more null
  energy. A scale difference inside the 1/16-sample timing limit is therefore enough to split
  the results at fc/B = 35.
- The model's detector interpolated its peaks with a 32-tap Kaiser kernel, where the
  specification has the 8-tap grid and parabola of Fine timing. Run on the device's own baseband
  (the ring dumped from the bench), the specified rule gives the device's peak times to 1/256
  sample and its scale exactly at both fc 140 kHz and 40 kHz, and the old model kernel gives a
  scale 9.3e-5 (140 kHz) and 6.1e-5 (40 kHz) away.
- The device's baseband equals the model's DDC output times 0.9491 (residual 0.45 LSB rms, -62
  dB) at R 12, which is R^5 / 2^cic_shift. The specification leaves that fine gain to the FIR
  taps, and the model's host taps did not correct it, so every device noise field at R 12 lay
  0.45 dB below the model's, and R 24 has the same ratio. This is the offset seen in the fc 40 kHz twin (-0.43 to -0.50 dB).

The model now follows the specification in both points, and the two fc 140 kHz points of that
list took a CFO grid of -3 to +3 subcarriers (13 candidates 1/2 subcarrier apart, 9 refinement
points). ``selftest.py`` checks the DC gain of the host taps against the
CIC fine gain at R 2, 3, 5, 12 and 24 (within 0.1 dB, where the old taps gave up to 2.3 dB).
After the changes we reran the 64-QAM point and its fc 40 kHz twin (same mode with fc 40 kHz),
one job each.

.. list-table::
   :header-rows: 1

   * - Point
     - noise, device against model
     - post-EQ SNR, RTL / model
     - OMP pairs within 1 dB
     - LLR sign agreement, mean difference
     - scale, RTL / model
   * - N128_B4k_osr4_fc140k_O2_64qam_cp_h4
     - -0.05 to +0.33 dB
     - 15.26 / 15.48 dB
     - 1 of 4, worst +2.01 dB, missed
     - 1.000 (147), 1.02 LSB
     - -0.005402 / -0.005361
   * - fc 40 kHz twin
     - -0.10 to +0.19 dB
     - 22.86 / 23.07 dB
     - 4 of 4, worst +0.06 dB
     - 1.000 (127), 0.48 LSB
     - -0.004979 / -0.004990

At fc 140 kHz the two scales are still 4.1e-5 apart, which moves the device's CFO offset to
-454/256 against the model's -408/256 (grid index 2 against 3). The model's detector on the
device's own samples gives the device's scale, so the rest comes from the double-precision
baseband of the model on a peak that stays within 5% of its top over ±1 sample. Run at the
device's scale, the model's noise fields lie within 0.13 dB of the device's. The OMP miss of this
point remains, and we have not traced it. The QPSK point at fc 140 kHz and the other four points
were not rerun after these changes, and the point list was then replaced by the one under Points.

Of the CI tests we reran ``model_selftest``, ``lat_n256``, ``cp_modes`` (seeds 1 to 3) and
``dop_scale`` (seed 2) on the changed model.

- ``model_selftest`` and ``lat_n256`` pass. Both times of ``lat_n256`` now lie +1.0000 samples
  from the model's, exactly one frame of the grid.
- ``cp_modes`` seeds 2 and 3 pass. Seed 1 fails with 15 of 16 block-channel pairs within 1 dB of
  the double-precision OMP (worst +1.46 dB). The model's scale is now the device's +0.004118
  exactly. On the same device output the earlier model had +0.004097 and passed all 16 pairs, so
  the earlier pass rested on a model that was 2.1e-5 off the device's scale. The case is listed
  in ``dv/known_issues.txt``.
- ``dop_scale`` seed 2 still fails as listed, now with 5 of 8 pairs (worst +3.02 dB). The
  device's coarse ratio (-2.40e-5) equals the model's coarse estimate, and the refined interval
  lies 0.0039 samples from the model's.

In ``dop_scale`` seed 2 (a = 0) the device keeps the coarse interval after the pass. The
floating-point pass of ``refine.py`` on the bench's samples, with the quantized taps and with
exact ones, takes lag 0 at both ends with fine offsets of 0, and its fine grids are symmetric
about the centre to 2e-4. Its refined interval is 1/256 sample (0.0039) below the coarse one. The
method itself therefore returns the coarse interval within one step of the 1/256 grid, and the
device's answer (both ends moved by +1/256) is the method's answer and not a fault of the device.

Cover points
------------

.. list-table::
   :header-rows: 1

   * - Cover point
     - Covered by
     - State
   * - postamble missing
     - ``faults``
     - written
   * - postamble running into the next packet's preamble
     - model and RTL: packets closer than the postamble window, with equal references
     - not written
   * - scale exactly 0 and ±1%
     - ``scale_edges`` (±1%) and ``dop_scale`` seeds 2 (0, a listed OMP failure, so not counted in CI) and 3 (+1%) at the top level, ``seq_doppler`` and ``rs_scale`` on the units, ``doppler_trials``, the model's ``selftest.py`` and the sweep
     - written
   * - path at the edge of the guard
     - ``selftest.py`` OMP check (delay Lg); at top level the plant's paths reach Lg - Lpc - 1, and a path exactly at Lg - Lpc is not yet placed
     - model only
   * - dead or clipping hydrophone
     - ``faults``
     - written
   * - ring wrap in the middle of a packet
     - ``ring_wrap``
     - written
   * - mode change between back-to-back packets, with reference lengths 128 then 256
     - ``mode_change``
     - written
   * - core reset in mid-burst, TDM reset alone
     - ``reset_core``, ``reset_tdm``
     - written
   * - AXI error on a job, abort, watchdog, queue full, no descriptor
     - ``seq_sched``, ``seq_queue``, ``seq_nodesc``, ``rs_abort``, ``rs_store_stop``, ``rs_store_stop_full``, ``cfo_abort``, ``omp_abort``, ``omp_abort_load``, ``comb_abort``, ``dma_ring``, ``dma_withdraw`` and the units' AXI error tests
     - units only, not at top level
   * - R backpressure and W stalls
     - counted by ``eu_tb_proto_chk`` in every top test
     - written

Review cases
------------

.. list-table::
   :header-rows: 1

   * - Case
     - Test
     - State
   * - resampler filtering before carrier Doppler removal (fc 140 kHz, B 4 kHz, ±1%): every subcarrier must survive
     - ``rs_doppler`` on the resampler (fc/B = 35, a = 1%), the sweep point B4k_osr2_fc140k on the model
     - unit and model, not at top level
   * - sweep bias of the preamble peak
     - chirp references in every test, sweep_delay from ``receiver.sweep_delay``; the scale check at ±1%
     - model written
   * - peaks from different fading paths at the two ends
     - ``det_paths`` on the detector, the two-path trials of ``make doppler``
     - unit, not at top level
   * - AXI deadlock through W order and R backpressure
     - every top test runs with random AW, W and AR readiness, ``ring_wrap`` with a slow memory; the R stall cycles that the design causes are counted by ``eu_tb_proto_chk``
     - written
   * - equal preamble and postamble
     - every top test loads one chirp as both references
     - written
   * - ring enlargement with a queued job
     - ``regs_rules``: a ring change refused with RING_BUSY while capture is on or a claim is held
     - unit, not at top level
   * - P = 4,096 refused, Lg at N/Dp refused and N/Dp - 1 accepted
     - ``smoke_regs``
     - written

Make targets
------------

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
     - In CI
   * - ``make ci``
     - lint, elaboration, tests with coverage, coverage report, proofs and mutants, summed into one line
     - yes
   * - ``make lint``
     - Verilator -Wall and slang on the whole block, ``verible-verilog-lint`` on every RTL file (rules in ``rtl/verible_lint.rules``, each waiver with its reason), and a check that every RTL and testbench file equals the output of ``verible-verilog-format`` with ``scripts/verible_format.flags``
     - yes
   * - ``make elab``
     - Yosys read of the whole block, no latch, loop, undriven or multiply driven net
     - yes
   * - ``make test``
     - ``dv/run_tests.py``: every unit test and top-level test on its seeds, except those of ``dv/regress_only.txt``
     - yes, with coverage on
   * - ``make coverage``
     - the tests with coverage, then ``dv/coverage/report.py``
     - yes
   * - ``make formal``
     - ``dv/formal/run_formal.py``
     - yes
   * - ``make mutants``
     - ``scripts/mutants.py run`` on the rows of ``dv/mutants.tsv``
     - yes
   * - ``make sweep``
     - ``dv/model/sweep.py`` with 20 trials a point on the model, then ``dv/top/sweep/run.py`` on the RTL
     - no
   * - ``make doppler``
     - ``dv/model/doppler_trials.py``, the Doppler trials on the floating-point model
     - no
   * - ``make doppler-refine``
     - ``dv/unit/doppler_refine/sweep.py``, the Doppler trials on the RTL streaming and refinement path
     - no
   * - ``make fft-sweep``
     - ``dv/unit/fft_common/sweep.py``, the FFT SNR sweep
     - no
   * - ``make top-refine-worst``
     - ``dv/top/refine_worst/run.py``, the ``refine_worst`` test on the shared bench at the largest cost of the refinement pass, into ``build/refine_worst``
     - no
   * - ``make regress``
     - ``scripts/regress.sh``: every test with its ``seeds`` and ``regress_seeds``, the tests of ``dv/regress_only.txt``, and the long benches (``top-long``, ``top-doppler``, ``top-refine-worst``, ``doppler-refine``, ``doppler``, ``fft-sweep``, ``sweep``), summed into one line. The tests (``TEST_JOBS`` at a time) and the benches (``BENCH_JOBS`` at a time, the sweep with ``SWEEP_JOBS`` runs of its own) run side by side, each half of ``nproc`` by default
     - no
   * - ``make synth``, ``make pnr``
     - the OpenROAD flow on ASAP7
     - no

CI budget
---------

``.ci/run`` must finish within 160 core-minutes, so that it lands on a two-core machine within its
two hours as well as on eight cores. Every pool takes its size from ``nproc``. The simulation of the
top-level tests is by far the largest cost (a few core-minutes for every packet of the shared bench),
so CI runs a core set of them and ``make regress`` runs the rest.

- The tests run once, with coverage on. Unit tests of one family share one build (a ``bench`` file in
  the test folder names the bench folder). The ``regs_`` and ``seq_`` benches (``regs_lib``,
  ``seq_common``) compile every test of the family in, each test's body in the ``test.svh`` of its
  folder inside a generate block of ``bench.sv``, and the plusarg ``+test=NAME`` chooses the one
  that runs. The ``dma_`` tests take their case from plusargs, and ``dma_axi`` builds the same bench
  with eu_axi_mgr in front of the memory.
- Verilator inlines a task at every call site, and the 75 commit cases of ``regs_rules`` made three
  quarters of the C++ of the ``regs_`` bench. They run in one server process that the callers wait
  for, which took the bench from 21.1 MB of C++ to 9.2 MB.
- Benches that only use eu_fft as an engine list ``dv/coverage/fft_engine_only.vlt``, which turns
  its coverage off there. The fft unit is scored from the ``fft_`` tests, which alone reach 99.1% of
  its lines and 99.3% of its branches.
- ``dv/run_tests.py`` gives every generator and check one BLAS thread. Idle OpenBLAS threads spin
  on a loaded machine, and they took 82% of the samples of ``perf record`` on the reference OMP of
  ``omp_budget`` seed 2.
- Top-level builds (the shared bench and ``smoke_regs``) add ``TOP_BUILD_FLAGS``: link-time
  optimization with function inlining and constant propagation into copies of functions, at
  ``-O1`` as before. Verilator 5.052 keeps ``VerilatedContext::assertCtlGet`` and ``assertOnMask``
  out of line, and every concurrent assertion of the block calls them in every cycle. In a
  ``perf record`` profile of ``lat_n256`` they took 24% of the samples with the old flags and 12%
  with the new ones, and the outputs of that test (LLRs, channel response, interrupt log, ring
  bursts, ADC samples, coverage data) were byte for byte the same. The testbench models took under
  2% of the samples. Unit builds, which the mutants share through ccache, keep the old flags.
- ``dv/run_tests.py`` counts the processor seconds of every build and simulation and writes them to
  ``cpu_seconds.tsv`` in its build folder after every test.
- Builds go through ccache. Sources are named relative to the tree, so a mutant's copy of the tree
  generates the same C++ for every unchanged module and its build reuses the test's compiled parts.
  The mutants therefore run after the tests, with the same flags, and each stops at its test's first
  failing seed.
- The simulations of the CI top-level tests reach every completion status and every cover point,
  and the report counts the points of passed runs only. ``n8192_osr2`` reaches N 8,192, ``scale_edges`` seed 2 reaches
  OSR 4 and -1%, and ``dop_scale`` seed 3 reaches +1%. ``scale_edges`` seed 1 (+1% at OSR 4) and
  ``dop_scale`` seed 2 fail their OMP check as listed, and ``cover_scale_zero`` is hit in passed
  runs by ``capture_resume_close`` and ``capture_gap_span``, whose packets are at a scale of 0. ``n8192_osr4`` and
  ``dop_scale`` seed 1 add N 8,192 at OSR 4 and -1% in ``make regress``. Each test left out
  of CI is named in ``dv/regress_only.txt`` with the CI test that runs the same case or the reason
  it is long. A test's ``regress_seeds`` file adds seeds that only ``make regress`` runs, and a
  name in ``dv/regress_only.txt`` that matches no test folder fails the run.
- ``dv/known_issues.txt`` keys a failing check as ``test/seed/check``, with several checks of one
  seed separated by commas. A check script that names its checks prints
  ``CHECK FAIL <check>: <detail>`` for every failure and ``CHECK END <n> failed`` as its verdict
  (``topcheck.Checker`` and ``ompcase.check_case`` do). The runner marks a seed KNOWN only when its
  simulation passed, the check output reads as such a verdict and every failed check is listed for
  that seed. Any other outcome of a listed test fails. A listed check that passes also fails the
  run until its line is removed, and a line that names a CI test without a seed and a check is
  refused.

Full runs of ``.ci/run`` were made on clean clones with ``CI=true`` and an empty ``HOME`` on the
eight-core machine.

.. list-table:: Full CI runs
   :header-rows: 1

   * - Run
     - Wall time
     - Processor time
     - Result
   * - eight jobs, e9facc1 (the capture stop's final tree but for the removal of ``cover_scale_zero`` from the known issues, which the run hit in passed runs for the first time), alone on the machine
     - 12.2 minutes
     - 70.1 core-minutes (4,068 s user and 136 s system, ``/usr/bin/time``)
     - 240 passed, 1 failed: the cover point report refused the listed ``cover_scale_zero`` because it was hit; with the entry removed the report on the same coverage data passed, 45 of 45. Every proof and mutant passed
   * - eight jobs, 1633ecc (the previous landing), alone on the machine
     - 12.6 minutes
     - 71.6 core-minutes (4,157 s user and 142 s system, ``/usr/bin/time``)
     - 238 passed, 0 failed
   * - eight jobs, 416c653 (the previous landing's final tree but for document changes, a bench comment and the shared helpers of three Doppler harness scripts), alone on the machine
     - 18.5 minutes
     - 103.2 core-minutes (5,986 s user and 208 s system, ``/usr/bin/time``), tests 85.7
     - 238 passed, 0 failed, every proof, mutant and cover point included (``cover_scale_zero`` missed as listed)
   * - eight jobs, 98621a7 (this release's final RTL and tests but for the mutant table's row 28, whose moved line was corrected after the run), alone on the machine
     - 15.7 minutes
     - 87.7 core-minutes (5,085 s user and 177 s system, ``/usr/bin/time``), tests 71.9
     - 237 passed, 0 failed, every proof and cover point included (``cover_scale_zero`` missed as listed), mutants 35 killed and row 28 reported gone, then killed alone on the corrected line
   * - eight jobs, a06deba (the previous landing), beside the first builds of this release's unit work, on the same machine
     - 23.3 minutes
     - 100.8 core-minutes (5,862 s user and 188 s system), tests 81.6
     - 229 passed, 0 failed
   * - eight jobs, 0c0f68c (the final RTL and tests but for one check added to ``capture_tdm_reset``), alone on the machine but for a one-minute unit test run
     - 25.9 minutes
     - 156.9 core-minutes (9,171 s user and 245 s system, ``/usr/bin/time``), tests 130.9
     - 229 passed, 0 failed, every proof, mutant and cover point included (``cover_scale_zero`` missed as listed)
   * - eight jobs, fd8ba82 (the same RTL, documents apart), beside two layout runs (four threads each) and ``make synth`` (two units at a time)
     - 47.6 minutes
     - 166.8 core-minutes (9,740 s user and 268 s system), tests 137.1, over the budget under that load
     - 229 passed, 0 failed
   * - two jobs (``taskset -c 0,1``, so ``nproc`` gives 2), 0fd656b, the previous release's final RTL, with the regression, a layout run and a synthesis run pinned to the other six cores
     - 38.0 minutes
     - 71.2 core-minutes (4,051 s user and 221 s system, ``/usr/bin/time``)
     - 219 passed, 1 failed: the coverage report refused the exclusion of the job state's default arm, which the random start state reaches before reset. The exclusion was removed (318900d), and the report run again on the same coverage data passed, 45 of 45, with every proof, mutant and cover point included
   * - eight jobs, 363e978 (the final RTL with the exclusion removed), beside a layout run (three threads) and a four-job model sweep
     - 27.4 minutes
     - 86.3 core-minutes (4,934 s user and 244 s system, ``/usr/bin/time``), tests 70.8
     - 219 passed, 0 failed, every proof, mutant and cover point included
   * - previous release, eight jobs
     - 16.1 minutes
     - 75.4 core-minutes (4,289 s user and 233 s system), tests 60.4
     - 220 passed, 0 failed
   * - previous release, two jobs
     - 37.7 minutes
     - 70.4 core-minutes (4,002 s user and 221 s system), tests 55.4
     - 220 passed, 0 failed

In the previous release's eight-job run the top-level tests took 39.3 core-minutes and the unit tests 21.1. The
largest single costs were ``n8192_osr2`` (274 s), ``dop_scale`` (254 s), ``cp_modes`` (235 s for
three seeds), ``mode_change`` (233 s), ``reset_tdm`` (222 s), ``status_queue`` (200 s), ``faults``
(177 s), ``status_errors`` (136 s), the shared bench's build (133 s) and ``regs_lib`` (118 s). The
previous release's runs took 125.8 core-minutes with eight jobs and 127.0 with two, with a
synthesis run and a low-priority ``make regress`` beside them. Part of the drop is the smaller
simulation model of the packed units, and part is the lighter load on the machine, which we did
not separate.

Regression
----------

``make regress`` ran on the previous release's final RTL (0fd656b) with ``TEST_JOBS=4 BENCH_JOBS=4
SWEEP_JOBS=3``, beside a layout run, a synthesis run and, for its first 30 minutes, the two-job CI
run above. It ended with 144 passed, 3 failed after 1 h 29 min, in 225 core-minutes (12,926 s user
and 588 s system).

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Wall time
   * - tests and seeds of ``dv/run_tests.py --regress``
     - 140 passed, 0 failed, the 9 listed known issues failing as listed (103.0 core-minutes)
     - 3,213 s
   * - ``top-refine-worst``
     - pass
     - 2,015 s
   * - ``top-long``
     - pass (``lat_n256_long`` and ``lat_n8192``)
     - 2,182 s
   * - ``doppler``
     - pass
     - 694 s
   * - ``fft-sweep``
     - pass
     - 37 s
   * - ``doppler-refine``
     - fails as listed: the two-path point has 21 of 39 trials within 2e-5, the model's fraction too, and the other points 40 of 40
     - 961 s
   * - ``top-doppler``
     - fails as listed: the scale meets the 2e-5 target on all three seeds, and the OMP response has 21, 22 and 22 of 24 pairs within 1 dB
     - 4,655 s
   * - ``sweep``
     - stopped in its model half, which ran its 15 rows one after another, after 2 rows in 2,493 s
     - 2,493 s

The sweep's model half now runs its rows ``SWEEP_JOBS`` at a time. Its RTL half was run alone on the
same tree (see Parameter sweep), and the model half was started again with four jobs and stopped
after four of its 15 rows (see Parameter sweep).

Mutants
-------

The mutants in ``dv/mutants.tsv`` are deliberate test bugs. Each row is a one-line RTL fault,
kept as its old and new text, and names the test that should catch it. ``scripts/mutants.py run``
applies each row to a copy of the tree and runs that test on the copy. A failing test kills the
row, and the testbench's own cycle watchdog counts as a failure. A build error kills nothing, and a
wall-clock time-out leaves the row undecided, which fails the run.

Rows are drawn with ``shuf`` from lines that carry one of a fixed list of operators, half of them
in control logic, and the table is committed before any of its new rows is run. A later draw only
adds rows. A row leaves the table only if it no longer builds or its line is gone. A row that
survives its test gets a new test case or an equivalence proof by eqy (a ``.eqy`` file in
``dv/mutants``), and at most two rows of the whole table may be waived, each with its reason.

The first draw put 30 rows across the units, and rows 31 and 32 came with the refinement pass.
Rows 33 to 44 were drawn later in the new modules of the refinement pass and in the modules split
out of the detector, the CFO unit and OMP, six of them in control logic:

.. code-block:: text

   scripts/mutants.py draw --count 12 --control 6 --seed eu-refine \
       --files eu_dr_xcorr.sv,eu_dr_xrd.sv,eu_dr_xwr.sv,eu_dr_xmul.sv,eu_dr_xpow.sv,\
   eu_dr_xqueue.sv,eu_dr_snap.sv,eu_dr_mac.sv,eu_dr_profile.sv,eu_det_align.sv,\
   eu_det_decide.sv,eu_det_event.sv,eu_det_fd_rom.sv,eu_det_fine.sv,eu_det_front.sv,\
   eu_det_issue.sv,eu_det_metric.sv,eu_det_track.sv,eu_det_pkg.sv,eu_cfo_search.sv,\
   eu_cfo_spectrum.sv,eu_cfo_noise.sv,eu_omp_qr*.sv,eu_omp_ctx.sv,eu_omp_job.sv,eu_omp_cir.sv \
       doprefine detector cfo omp

Each file's test is the cheapest test of its unit that should catch a fault there (``FILE_TESTS``
in ``scripts/mutants.py``). The outcomes of rows 1 to 32 below are those recorded in the table,
and those rows were not run again for the later draw.

Rows 13 and 26 moved with their lines when the DDC's histories and taps and the CFO unit's ZP tail
buffer moved into RAMs. Row 26 was run again on the new code and ``cfo_zp`` killed it. The eqy
proof of row 13 was started on the new eu_ddc and stopped unfinished, after 493 of its 20,236
partitions had been proved in about five minutes.

Row 27 moved with its line, unchanged, when the MAC lanes began to space the H groups of a
one-atom channel two cycles apart. It was not run again.

Row 8 left the table when the AXI manager's B and R valids moved behind a register of their own,
because its line, the outstanding count's decrement on a B response, changed with them. Row 12
left the table when the DMA's four write buffers moved into one shared RAM, because its
line, the W valid of the old buffer order, went with them. Row 37 left the table when the detector's hold profiles moved into RAMs, because the line it
named, the first write of the postamble tracker's E_x·E_ref profile, went with them. The eqy proof
of row 38 was run again after the cumulative energy was packed two entries to a word, on this
release's eu_det_front, and proved the mutant equivalent in 66 s.

Row 20 left the table when the job control's state machine began to compute its next state
first and load the job's decodes into flops from it, because its line, the registered clear of
the no-descriptor flag, became an assignment of the next value.

.. list-table::
   :header-rows: 1

   * - Row
     - File and line
     - Kind
     - Test
     - Outcome
   * - 1
     - ``eu_div.sv`` 92
     - control
     - ``common_div``
     - killed
   * - 2
     - ``eu_fifo.sv`` 36
     - control
     - ``common_fifo``
     - killed
   * - 3
     - ``eu_cordic.sv`` 124
     - data
     - ``common_cordic``
     - killed
   * - 4
     - ``eu_regs.sv`` 478
     - control
     - ``regs_irq``
     - killed
   * - 5
     - ``eu_regs.sv`` 436
     - control
     - ``regs_commit``
     - killed
   * - 6
     - ``eu_regs_check.sv`` 243
     - data
     - ``regs_rules``
     - killed
   * - 7
     - ``eu_axi_mgr.sv`` 150
     - control
     - ``axi_mgr``
     - killed
   * - 9
     - ``eu_axi_mgr.sv`` 209
     - data
     - ``axi_mgr``
     - killed
   * - 10
     - ``eu_dma_fetch.sv`` 66
     - control
     - ``dma_ring``
     - killed
   * - 11
     - ``eu_dma_fetch.sv`` 77
     - control
     - ``dma_ring``
     - killed
   * - 13
     - ``eu_ddc.sv`` 567
     - control
     - ``capture_ddc``
     - proved equivalent by eqy
   * - 14
     - ``eu_tdm_rx.sv`` 74
     - data
     - ``capture_tdm``
     - killed
   * - 15
     - ``eu_ring_wr.sv`` 326
     - control
     - ``ring_wr``
     - killed
   * - 16
     - ``eu_ring_wr.sv`` 118
     - data
     - ``ring_wr``
     - killed
   * - 17
     - ``eu_det_align.sv`` 275
     - control
     - ``det_paths``
     - killed
   * - 18
     - ``eu_det_align.sv`` 113
     - data
     - ``det_paths``
     - killed
   * - 19
     - ``eu_blk_sched.sv`` 99
     - control
     - ``seq_sched``
     - killed
   * - 21
     - ``eu_fft.sv`` 565
     - control
     - ``fft_clients``
     - killed
   * - 22
     - ``eu_fft_bfly.sv`` 253
     - data
     - ``fft_snr``
     - killed
   * - 23
     - ``eu_rs_core.sv`` 175
     - control
     - ``rs_scale``
     - killed
   * - 24
     - ``eu_rs_store.sv`` 270
     - data
     - ``rs_poly``
     - waived
   * - 25
     - ``eu_cfo_noise.sv`` 52
     - control
     - ``cfo_zp``
     - proved equivalent by eqy
   * - 26
     - ``eu_cfo_feed.sv`` 520
     - data
     - ``cfo_zp``
     - killed
   * - 27
     - ``eu_omp_mac.sv`` 127
     - control
     - ``omp_behav``
     - killed
   * - 28
     - ``eu_omp_load.sv`` 194
     - data
     - ``omp_behav``
     - killed
   * - 29
     - ``eu_comb_equalize.sv`` 99
     - control
     - ``comb_recip_top``
     - killed
   * - 30
     - ``eu_comb_weights.sv`` 227
     - data
     - ``comb_modes``
     - killed
   * - 31
     - ``eu_dr_profile.sv`` 334
     - control
     - ``dr_basic``
     - killed
   * - 32
     - ``eu_dr_mac.sv`` 104
     - data
     - ``dr_abort``
     - killed
   * - 33
     - ``eu_dr_profile.sv`` 358
     - control
     - ``dr_basic``
     - killed, ``check.py`` fails in seeds 1, 2, 4 and 5
   * - 34
     - ``eu_dr_profile.sv`` 395
     - control
     - ``dr_basic``
     - killed, the testbench reports a failure in every seed
   * - 35
     - ``eu_dr_xcorr.sv`` 160
     - data
     - ``dr_xcorr``
     - killed, ``check.py`` fails in every seed
   * - 36
     - ``eu_det_event.sv`` 136
     - control
     - ``det_slots``
     - killed, the testbench reports a failure in both seeds
   * - 38
     - ``eu_det_front.sv`` 234
     - data
     - ``det_slots``
     - survived ``det_slots``, proved equivalent by eqy
   * - 39
     - ``eu_cfo_noise.sv`` 190
     - control
     - ``cfo_zp``
     - killed, noise estimates differ from the model
   * - 40
     - ``eu_cfo_spectrum.sv`` 388
     - data
     - ``cfo_zp``
     - killed, grid candidates differ from the model
   * - 41
     - ``eu_cfo_spectrum.sv`` 132
     - data
     - ``cfo_zp``
     - killed by the testbench's cycle watchdog
   * - 42
     - ``eu_omp_ctx.sv`` 222
     - control
     - ``omp_behav``
     - killed by the assertion ``load_alone`` of ``eu_omp_arrays``
   * - 43
     - ``eu_omp_qr_seq.sv`` 302
     - data
     - ``omp_behav``
     - killed, ``check.py`` fails in seven of eight seeds
   * - 44
     - ``eu_omp_ctx.sv`` 259
     - data
     - ``omp_stall``
     - killed by the cycle watchdog of ``omp_behav`` (seeds 1 and 2) and of ``omp_stall``

Two of the new rows needed more than their first test:

- Row 37 writes the normalization profile of the postamble tracker at the wrong index. Only the
  same-path alignment reads that profile, and ``det_slots`` has no aligned postamble peak, so the
  row survived it. ``det_paths`` fails on it in all three seeds, where the metric of the aligned
  peak is off (1.0000 against 0.3551 in seed 2), so the row now runs against ``det_paths``.
- Row 38 widens the cast of the carry into the upper half of the cumulative energy. The sum is
  cut to the width of that half, so the result is unchanged. eqy proves the module equivalent
  with ``dv/mutants/m38_det_front.eqy`` in 219 s, with the history macro as a black box in both
  designs. The same proof on a copy that subtracts the carry fails on ``cumulative_q``.

Row 44 stops the CIR step of an OMP context, so the context never finishes. ``omp_behav`` kills
it only through its cycle watchdog of 20 M cycles, which took 18 to 21 minutes a seed on the
shared machine, and the runner runs all eight seeds. The row therefore runs against
``omp_stall``, the first mode of ``omp_behav`` (about 40 k cycles) under a watchdog of 1 M cycles.

Processor time of the tests that the new rows run against, in seconds, as counted by
``dv/run_tests.py``. The unchanged tree was run with ``dv/run_tests.py -j 2``, and the mutants
with ``run_one`` of ``scripts/mutants.py``, two at a time. A bench is built once for every test
that shares it, and its build goes through ccache, so build times depend on what the cache already
holds.

.. list-table::
   :header-rows: 1

   * - Test
     - Rows
     - Bench build, unchanged tree
     - Test run, unchanged tree
     - Bench build, mutants
     - Test run, mutants
   * - ``dr_xcorr`` (own bench, build and run together)
     - 35
     - 55.8
     -
     - 40.1
     -
   * - ``dr_basic``
     - 33, 34
     - 63.6 (``dr_common``)
     - 33.9
     - 44.5 and 46.1
     - 16.8 and 32.9
   * - ``det_slots``
     - 36, 37 (first run), 38
     - 32.2 (``det_common``)
     - 16.5
     - 13.7 to 31.1
     - 12.5 to 14.4
   * - ``det_paths``
     - 37
     - 32.2 (``det_common``)
     - 28.6
     - 5.1
     - 28.5
   * - ``cfo_zp``
     - 39, 40, 41
     - 47.2 (``cfo_common``)
     - 2.4
     - 47.8 to 59.9
     - 1.6, and 27.6 for row 41 up to the watchdog
   * - ``omp_behav``
     - 42, 43, 44 (first run)
     - 59.3 (``omp_common``)
     - 101.1
     - 50.8 to 59.3
     - 58.4 and 100.9; row 44 was stopped after two seeds of about 20 minutes each
   * - ``omp_stall``
     - 44
     - 6.2 (``omp_common``)
     - 6.0
     - 6.2
     - 30.9 up to the watchdog

Status
------

- ``model_selftest`` passes its 26 checks.
- Twenty-three top-level tests run in CI: ``smoke_regs`` on its own bench, and ``claim_edge_up``, ``cp_modes`` (three seeds), the status tests ``status_errors``, ``status_queue``, ``ring_error`` and ``ring_error_span``, ``dop_scale`` (seeds 2 and 3), ``faults``, ``lat_n256``, ``mode_change``, ``n8192_osr2``, ``refine_abort``, ``reset_tdm``, ``scale_edges`` (two seeds), ``desc_error_clear``, ``cfo_slow_scratch`` (two seeds), ``refine_wide_window`` (seed 2), ``refine_plateau``, ``capture_stop_refine`` (two seeds), ``capture_stop_written`` (five seeds), ``capture_resume_close`` (three seeds) and ``capture_gap_span`` (three seeds) on the shared bench. The others run in ``make regress`` and are named, each with its reason, in ``dv/regress_only.txt``. Before this release every top-level test except ``refine_worst`` ran in CI. In the last full run of that suite ``smoke_regs``, ``e2e_qpsk``, ``e2e_sv``, ``reset_tdm``, ``reset_core``, ``faults``, ``lat_n256``, ``guard_edge``, ``stats_snap``, ``cp_modes`` (all three seeds), ``omp_dense_dict``, ``post_equal``, ``faded_direct``, ``held_wrap``, ``refine_abort``, ``refine_early``, ``status_errors`` and ``status_queue`` passed. ``mode_change``, ``ring_wrap``, ``post_missing`` and ``dop_scale`` (seeds 1 and 2) miss OMP pairs, ``lat_long_short`` misses its latency and scale and ``bclk_real`` its scale, all listed in ``dv/known_issues.txt`` with their figures.
- On this release's final model (job times rounded to 1/256) the CI top-level set passed except ``cp_modes`` seed 1, ``dop_scale`` seed 2, ``ring_error`` packet 2 and ``scale_edges`` seed 1, which each miss OMP pairs and are listed. ``mode_change`` passes on that model. On the final model the 20 regress-only tests were run with ``dv/run_tests.py --regress`` and their names. Sixteen passed (``ring_wrap``, ``post_missing`` and ``claim_edge_down`` among them, which had missed an OMP pair before), and ``bclk_real``, ``det_drop``, ``lat_long_short`` and ``doppler_coarse`` failed as listed. A full ``make regress`` on the tree before the rounding was stopped in its test phase, so the long benches and the extra seeds did not run on this release (``dop_scale`` seeds 1 and 2 failed there as listed).
- In ``e2e_qpsk`` the LLR signs agree with the model on every strong bit, the scale estimates are +0.005011 and +0.004995 against a plant of +0.005005, and the last LLR lands 234 k and 232 k cycles after the postamble event against 7.10 M cycles of air time.
- The top-level tests pin the capture start, so the model decimates on the device's grid, and ``check_times`` compares t_pre and t_post with the model's job times (which carry the sweep-bias correction, as the completion does) to within a quarter of an ADC frame. With the DDC's phase taken from the frame count since the core reset, every pinned test lies on the grid.
- Every top-level test with signal stimulus takes it from the SystemVerilog signal models on the shared bench. Only the tests under ``dv/top/long`` still play ADC files written by the reference model.
- The model sweep has been run on part of its points. The RTL sweep ran its 21 runs once, and two of them miss (see RTL sweep).
- The full CI run named above predates the model's specified fine timing and DDC fine gain. Since then only ``model_selftest``, ``lat_n256``, ``cp_modes`` and ``dop_scale`` seed 2 have been rerun, and ``cp_modes`` seed 1 now fails its OMP check (see Noise estimates at fc 140 kHz).

Findings for the specification
------------------------------

The model found four faults in the first version of the specification. Each is fixed there and in the design.

- The carrier Doppler rotation had the wrong sign and a step off by 1 + a. With 1 + a = M / L_nom, a packet stretched by 1 + a has its carrier at fc / (1 + a), so the ring samples turn by -a/(1 + a)(fc/fb) cycles per fb sample. The sequencer now computes that step from a second division, and the resampler removes it.
- The pilot comb could not pass bin 0. Subcarriers now use a signed index, k0 is signed, and the comb is contiguous across DC.
- For fractional atoms (O > 1) the unsigned bin index gave the wrong phase on the upper half of the band. Atoms and H now use the signed subcarrier.

One finding is still open. With one waveform loaded as both references, a packet whose postamble is missing is closed by the next packet's preamble if that starts inside the postamble window. The packet then gets a wrong scale and the next packet is lost. This follows from the equal-reference rule, and there is no test of it yet.

Top-level latency and corner cases
----------------------------------

These tests run the whole receiver from the TDM pins to LLRs in memory and check every packet
against the model with ``topcheck.Checker``. They take their stimulus from the signal models
(see Top-level tests on the signal models). They add the latency target in the worst modes of
the block budget and the corner cases that the plan still listed as not written at the top
level.

Pinned capture start
~~~~~~~~~~~~~~~~~~~~

The DDC's decimation phase depends on when capture is enabled against the frame stream, so the
new tests, ``mode_change`` and ``reset_tdm`` leave CAPTURE_EN out of ``config.txt`` and start
capture with ``start_pinned`` from ``dv/top/eu_top_capture.svh``. ``start_up_counted`` counts
the frame syncs that the deserializer takes after the core reset, from the third rising edge of
the bit clock after the release. ``start_pinned`` waits for the middle of an idle frame whose
count is a multiple of 2R, starts the stimulus, which then begins with the next frame, and
writes CTRL at once. Stimulus frame 0 is then the first frame that the DDC takes, and its count
from the core reset is a multiple of 2R, so the model's grid (CIC outputs of frames R - 1,
2R - 1 and so on, FIR outputs on odd CIC outputs) is met whether the CIC counts frames from the
reset or from the enable. ``gen.py`` writes 2R into ``grid.txt``.

``check_times`` compares t_pre and t_post of every packet with the model's. The device and the
model differ by a whole number of baseband frames plus a bias of up to about 0.2 samples, of
either sign, which is about the same at both references of a packet. We take it to come from the
model's peak interpolator (a 32-tap Kaiser kernel, where the specification has an 8-tap one).
The model now uses the specified kernel (see Noise estimates at fc 140 kHz), and of the tests
below only ``lat_n256`` and ``cp_modes`` have been run since.
The check therefore resolves a slip of one ADC frame (1/2R samples) and no finer, and fails when
a time lies more than 1/4R samples from the grid. At R = 1, enabling capture one frame later than
``start_pinned`` does moved both times of a packet by half a sample, as it must.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Scenario
     - Checks
   * - ``lat_n256``
     - N 256, Dp 2, P 128, O 2, S_max 32, Lg 48 (97 atoms), eta 1/256 so that every channel
       takes 32 atoms, B 96 kHz at OSR 2 (R 1), fc 60 kHz, 8 hydrophones at 20 dB, 16 paths
       (the later ones at half the standard gain), two blocks. Memory latency 16 to 96 cycles, 50% AW, W and AR ready, 60% R and B valid
     - LLRs, Doppler, OMP response and peak times against the model, cycles from the
       postamble event to the completion against the packet's air time
   * - ``lat_long_short``
     - four blocks in the ``lat_n256`` mode, then at once one block of N 128, Lg 16, S_max 12
       with 64-sample references (air time 0.83 M cycles) on a calmer channel (3 paths, 20 dB).
       The second mode is committed while the first packet is open. Memory as ``lat_n256``
     - both packets against the model, peak times. The short packet misses its latency target
       because its job waits for the long one, which the specification lists as a known limit
   * - ``guard_edge``
     - e2e mode (N 256, Lg 32, Lpc 8, O 2), a path Lpc samples ahead of the sync path, one
       Lg - Lpc samples after it, two in between
     - LLRs, Doppler and OMP response. The model picks atoms 0 and Lg O, the two ends of the
       dictionary
   * - ``cp_modes``
     - CP blocks in the e2e layout (N 256, Lg 32, Dp 4), BPSK on seed 1, 16-QAM on seed 2 and
       64-QAM on seed 3 (22 dB for 64-QAM, 15 dB otherwise)
     - LLRs, Doppler and OMP response
   * - ``stats_snap``
     - e2e mode with STATS_EN and SNAP_EN set, memory latency 8 to 64 cycles
     - every statistics field against the model (below), the post-equalization SNR of the
       snapshot against the model's, byte counts and overflow bits in the completion, and the
       checks of ``e2e_qpsk``
   * - ``bclk_real``
     - bit clock at 24.576 MHz against the 333 MHz core (ratio 13.56), one block of N 128 at
       B 96 kHz with 64-sample references
     - LLRs, Doppler, OMP response and peak times
   * - ``mode_change``
     - as before, with the capture start pinned
     - as before, plus the peak times of both packets
   * - ``reset_tdm``
     - TDM reset asserted on bit 32 of a frame in packet 0 and released on bit 62 of the
       fourth or eighth frame after it, so the next frame sync is sampled on the third rising
       edge after the release. Both packets see one channel, so their time bias cancels
     - as before, with CAPTURE_GAPS exactly 1, a ring burst within 40 frames of the release,
       and the grid of packet 1 moved against packet 0 by the lost frames (the frame cut, the
       frames held and possibly one frame that the DDC had not read), within half an ADC frame
   * - ``omp_dense_dict``
     - the ``lat_n256`` mode with a guard of 16 samples (Lpc 4), so every channel takes 32 of 33
       atoms, five paths at 15 dB, two blocks
     - as ``lat_n256``. It fails (see the findings)
   * - ``n8192_osr4``
     - N 8,192, OSR 4 and R 1 (B 48 kHz), fc 60 kHz, Lg 16, Lpc 4, 1,024 null bins at each band
       edge, Dp 128, so P is 48, the fewest the rules allow, O 2, S_max 12, QPSK, one block, one
       hydrophone (HYDRO_MASK and the detector mask 0x01), bit clock at two core clocks. Four
       paths within 7 samples, the later ones at 0.2 to 0.4, all at one scale near +0.4% and
       without fading, 20 dB
     - LLRs, Doppler, OMP response, peak times and latency against the model, and the cover
       points of N 8,192 and OSR 4
   * - ``n8192_osr2``
     - the ``n8192_osr4`` mode and plant at OSR 2, so B is 96 kHz at R 1 and the packet is
       16,992 samples at fb
     - as ``n8192_osr4``, and the cover point of N 8,192
   * - ``long/lat_n8192`` (outside CI)
     - N 8,192, Dp 4, P 2,048, O 4, S_max 32, Lg 64, eta 1/256, B 96 kHz, 8 hydrophones at
       15 dB, one block, memory as ``lat_n256``
     - as ``lat_n256``
   * - ``long/lat_n256_long`` (outside CI)
     - the ``lat_n256`` mode with six blocks
     - as ``lat_n256``

``n8192_osr4`` keeps its mode small where the rules allow, but it cannot be short. Its packet
alone is 33,408 samples at fb, 66,816 ADC frames, which take 8.55 M cycles at the fastest bit
clock the capture allows. References of 64 and 128 samples are too short at OSR 4, where the
OFDM block can cross the threshold. With 64 samples every one of five model draws gave a false
second packet or a postamble taken inside the block, and with 128 samples one of eight did. With
256 samples all eight were found right. The paths stay within 7 samples of the first, which is 28
detector positions at OSR 4, inside the 32 that the postamble's path alignment reaches.
Subcarriers are 5.9 Hz apart, and the standard plants, whose paths have scales of their own and
fade at 2 Hz, left the model at 1.7 and 6.7 dB of post-equalization SNR on two of three draws.
The paths here share one scale and do not fade. The later paths are held to 0.2 to 0.4 of the
first, because one hydrophone has nothing to fill a deep notch. At 0.3 to 0.6 one of three draws
had 180 of 10,668 bits wrong in the model. Seed 1, run with ``--coverage``, passes. The
device's scale is +0.003815 against the model's +0.003818 and the plant's +0.003812, every LLR
sign of the 6,486 strong bits agrees with a mean difference of 0.33 LSB, the one block-channel
pair lies 0.09 dB above the double-precision OMP, both peak times are within 0.10 samples of the
grid, and the last LLR comes 1.43 M cycles after the postamble event against 57.9 M cycles of
air time. The model decodes 28 of 10,668 bits wrong at a post-equalization SNR of 11.9 dB. The
run simulated 10.09 M cycles in 1,514 s of processor time and 2,568 s of wall time, on the shared
machine at a load of about 28 on its eight cores. That is far above the few minutes a CI case
should take, and a plain run of the same test beside it was stopped by the 1,800 s time-out of
``dv/run_tests.py``. The test therefore runs in ``make regress``.

``n8192_osr2`` takes its place in CI. At OSR 2 the block is half as long, and the stream is
36,920 ADC frames. Seed 1, run with ``--coverage``, passes. The device's scale is +0.003813
against the model's +0.003814 and the plant's +0.003812, every LLR sign of the 4,834 strong bits
agrees with a mean difference of 0.17 LSB, the one block-channel pair lies 0.02 dB above the
double-precision OMP, both peak times are within 0.03 samples of the grid, and the last LLR
comes 1.41 M cycles after the postamble event against 29.5 M cycles of air time. The model
decodes 77 of 10,668 bits wrong at a post-equalization SNR of 14.0 dB, close to the 1% limit of
the scenario check. The run simulated 5.86 M cycles in 546 s of processor time, at a load of
about 19 on the eight cores. That is above the five core-minutes we aim at for a CI test, but the
block alone takes 4.2 M cycles at the fastest bit clock, so N 8,192 cannot be much shorter on this
bench. OSR 4 comes from ``scale_edges``, whose packet is one block of N 512.

The statistics record of every block is checked field by field:

.. list-table::
   :header-rows: 1

   * - Field
     - Expected
     - Limit
   * - block index
     - the record's position
     - exact
   * - CFO grid candidate
     - the model's best grid point
     - exact
   * - CFO offset
     - the model's refined offset in 1/256 subcarrier
     - 4/256
   * - map mismatch
     - 0
     - exact
   * - paths
     - the length of the channel's list in the CIR output, 1 to S_max, 0 for inactive channels
     - exact
   * - noise
     - log2 of the model's null-bin energy plus 30 (16-bit baseband against full scale 1.0)
     - 0.5 dB
   * - SNR sum
     - the model's sum of den over the data bins
     - 0.5 dB
   * - reserved bytes
     - 0
     - exact

A path count one or two off the model's is normal near the stop threshold. The CIR it describes
is held to the OMP response rule, so the agreement of the counts is reported and not limited.
The 0.5 dB limits are those of the post-equalization SNR target, because noise and den set it.

Tests outside CI
~~~~~~~~~~~~~~~~

``dv/top/long/run.py`` builds and runs the tests under ``dv/top/long`` as ``dv/run_tests.py``
runs the others, into ``build/long``. ``dv/run_tests.py`` looks only one folder deep, so it does
not find them. Each takes well over half an hour.

Results
~~~~~~~

The figures below were taken on stimulus from the Python plant, before the tests moved to the
signal models. Figures come from ``python3 dv/run_tests.py -j 1 TEST`` on seed 1, with the RTL as it was before
the two-channel OMP and the refinement pass were added, while the machine carried a load of 15
to 20 on its eight cores. Build and simulation times are wall times, and the simulation's own
CPU time is given as well. A top-level build takes about 150 s of CPU on an idle core. With the two-channel OMP, the CI run of ``make ci`` gives ``lat_n256`` 0.74 M cycles (0.28 of the air time), ``lat_long_short`` 1.38 M for the long packet and 1.15 M for the short one (missed), and ``guard_edge`` passes with 23 of 24 pairs within 1 dB.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Build (s)
     - Simulation, wall and CPU (s)
   * - ``lat_n256``
     - pass
     - 218
     - 111, 97
   * - ``lat_long_short``
     - fails, latency of the short packet (known limit)
     - 206
     - 227, 164
   * - ``guard_edge``
     - fails, OMP response in 22 of 24 pairs
     - 222
     - 201, 108
   * - ``cp_modes``
     - seed 1 (BPSK) passes, seed 2 (16-QAM) fails, OMP response in 15 of 16 pairs, so seed 3
       does not run. Seed 3 (64-QAM) passes when run alone on a bench of the same files
     - 383
     - 117 and 135, 90 and 91
   * - ``stats_snap``
     - pass
     - 227
     - 143, 112
   * - ``bclk_real``
     - pass
     - 385
     - 97, 73
   * - ``mode_change``
     - fails, OMP response in 15 of 16 pairs of packet 1 and peak times off the grid
     - 285
     - 321, 224
   * - ``reset_tdm``
     - pass, 5.65 ADC frames lost against 5 or 6 allowed
     - 318
     - 352, 257
   * - ``omp_dense_dict``
     - fails, OMP response in 0 of 16 pairs (up to 22.6 dB worse), LLR sign agreement 0.947,
       mean LLR difference 13.5 LSB
     - 211
     - 67, 66

.. list-table::
   :header-rows: 1

   * - Quantity
     - Target
     - Measured
     - Measured by
   * - cycles from the postamble event to the completion, N 256, Dp 2, P 128, O 2, every
       channel at S_max 32, 8 hydrophones, B 96 kHz, two blocks, slow memory
     - air time, 2.66 M cycles
     - 1.25 M cycles (0.47 of the air time)
     - ``lat_n256``
   * - same, four blocks, the first packet of ``lat_long_short``
     - 4.77 M cycles
     - 2.41 M cycles (0.51)
     - ``lat_long_short``
   * - same, six blocks
     - 6.88 M cycles
     - 2.03 M cycles (0.30)
     - ``dv/top/long/run.py lat_n256_long`` in the previous release's ``make regress`` (0fd656b), 560 s
   * - same, N 8,192, Dp 4, P 2,048, O 4, every channel at S_max 32, one block
     - 29.19 M cycles
     - 11.32 M cycles (0.39)
     - ``long/lat_n8192`` in the previous release's ``make regress`` (0fd656b), 1,621 s (13.83 M cycles, 0.47, before
       the two-channel OMP)
   * - latency of a one-block packet of N 128 sent at once after the four-block packet
     - 0.83 M cycles
     - 2.18 M cycles (2.62, missed, known limit)
     - ``lat_long_short``
   * - post-equalization SNR from the snapshot against the model's
     - within 0.5 dB
     - 17.24 dB against 17.35 dB
     - ``stats_snap``
   * - statistics fields against the model, worst of three blocks and eight channels
     - 0.5 dB (noise, SNR sum), 4/256 (CFO)
     - noise 0.047 dB, SNR sum 0.007 dB, CFO offset 1/256, grid index equal, paths equal to
       the model in 19 of 24 pairs
     - ``stats_snap``
   * - OMP response within 1 dB of the double-precision OMP, every packet of the tests above
       run by ``dv/run_tests.py`` or ``dv/top/long/run.py`` but ``omp_dense_dict``, and of
       ``e2e_qpsk``
     - 95% of block-channel pairs
     - 282 of 288 (97.9%)
     - the tests above
   * - last LLR at the real bit-clock ratio, N 128, one block
     - 0.83 M cycles
     - 0.08 M cycles
     - ``bclk_real``
   * - LLR sign agreement and mean difference, worst over the tests above
     - 0.98, 6 LSB
     - 1.000, 0.62 LSB
     - the tests above

Every LLR sign of the reference at 16 or more agreed in every packet. The Doppler estimates lay
within 2e-5 of the model's, except in the two packets of N 128 with 64-sample references
(4.5e-5 in ``bclk_real`` and 4.9e-5 in ``lat_long_short``). Their L_nom is 416 samples, so a
difference of 0.02 samples between the two peak times already gives 5e-5, the limit of the
check.

Findings
~~~~~~~~

- With the stop threshold at its lowest, N 256, Dp 2, O 2 and a guard of 16 samples (33 atoms
  for S_max 32), the model takes 32 atoms per channel and the device stops after 22 or 23, with
  gains of 7.5e5 to 6.1e7. None of the 16 block-channel pairs of ``omp_dense_dict`` comes within
  1 dB of the double-precision OMP (up to 22.6 dB worse), the LLR sign agreement falls to 0.947
  and the mean LLR difference rises to 13.5 LSB. The chosen atoms then fill most of the
  dictionary, and we suspect that the Gram matrix of neighbouring half-sample atoms loses rank
  in the 23-bit QR. The range rules allow this mode. The latency tests use a guard of 48 samples
  so that they measure the latency alone.
- Device and model peak times differ by up to about 0.2 samples beyond the grid, by mode: -0.09
  to -0.15 in the R = 1 modes of N 256 and N 8,192, +0.10 to +0.14 in the mode of N 128 with
  64-sample references, and -0.18 in the second mode of ``mode_change`` if its grid is one
  frame off like the first mode's, which lets that packet pass the grid check. We expect this to vanish once the model's peak interpolator follows the
  specified 8-tap kernel and parabola, and ``check_times`` can then be held to 1/16 sample.
  The model now does, and ``lat_n256`` (seed 1) then lies exactly on the grid, both times
  +1.0000 samples from the model's. The other tests of the list have not been rerun, and
  ``check_times`` keeps its limit.
- At R = 2 the pinned start leaves the peak times of the e2e mode 0.20 to 0.26 samples off the
  model's grid (``mode_change`` packet 0, ``guard_edge``, ``stats_snap``), close to one ADC frame
  of 0.25 samples. In the same mode ``e2e_qpsk``, whose capture enable falls on an arbitrary
  frame, lies within 0.08 samples of the grid, so this is not the model's bias. At R = 1 the same
  start puts stimulus frame 0 first and matches the grid. The device therefore passes the
  integrator outputs of stimulus frames 0, 2, 4 and so on to the combs, one frame before the
  frames R - 1, 2R - 1 of the specification. Starting the stimulus one frame later in the count
  of frames since the core reset, with the enable again just before it, left t_pre and t_post
  unchanged to 1e-4 samples, so the device takes this phase from the capture enable and not from
  the frames counted since the core reset, as the specification has it. Either the CIC phase or
  the specification's wording must change, and ``mode_change`` fails on it until then.
- In ``reset_tdm`` the grid of packet 1 moved by 5.65 ADC frames against packet 0. Five frames
  are lost if the frame sync on the third rising edge after the release is taken, and six if the
  DDC had also not read the frame before the reset, which the specification allows. The check
  accepts both, so it cannot show on its own that the third-edge sync was taken.
- A path count one or two off the model's appeared in a fifth to a quarter of the block-channel
  pairs, in both directions. Two or three blocks of eight channels give 16 or 24 pairs per
  packet, so the 95% rule allows no miss or one miss, and a single miss near the stop threshold
  fails a test (``guard_edge``, ``cp_modes`` seed 2, ``mode_change``). Over all runs above the
  rule holds, with 282 of 288 pairs within 1 dB.

Postamble and refinement corner cases
-------------------------------------

These four tests run on the shared bench (``dv/top/bench``) and check the device against the
reference receiver run on the bench's own ``adc.hex``, as ``e2e_sv`` does. They cover a packet
without a postamble, equal references across two packets, a refinement pass whose coarse peaks
sit on different paths, and a job held without a descriptor while the ring wraps onto its claim.

Bench additions
~~~~~~~~~~~~~~~

Every new scene key is optional, so older scene files give the same stimulus.

.. list-table::
   :header-rows: 1

   * - Scene line
     - Effect
   * - ``gap_after k g``
     - the gap after packet k is g fb samples instead of ``gap_fb``. A negative gap starts the next
       packet inside packet k's slot and cuts the rest of it, which suits a packet sent without
       its postamble (``missing_post k``)
   * - ``ramp p t0 t1 g0 g1``
     - path p's gain is multiplied by g0 before t0, by g1 after t1 and by a linear ramp in
       between, in seconds of receive time
   * - ``jobs n``
     - the bench waits for n completions instead of one per packet
   * - ``event f write a d``, ``event f dump a n file``, ``event f read a``
     - once f ADC frames are sent: an APB write, a memory dump of n bytes, or a register read.
       Events play in file order between the polls of ``wait_jobs``, so they are about 2,000
       cycles late at most, and each is logged in ``events.txt`` with COMMIT_PTR_LO, STATUS and
       the interrupt causes seen so far

At the end the bench writes ``irq.txt`` with every interrupt cause that ``wait_jobs`` cleared and
the final STATUS. A scene whose events were not all played fails.

``dv/model/topscene.py`` holds what the four tests share: the ``e2e_sv`` mode with other fields,
pseudo-noise references, the reference run on the bench's captures and the checks of a
NO_POSTAMBLE completion, of the interrupt causes and of the time offsets. The reference
receiver's ``detect`` has a new option, ``window_preambles``, that goes on searching for
preambles from the opening of a window that closed without a postamble. Without it the model
skips the whole window and misses a preamble inside it, which the detector finds.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Scenario
     - Checks
   * - ``post_missing``
     - the ``e2e_sv`` mode (N 256, R 2, two blocks, 15 dB, four paths, scale 0.002) with two
       pseudo-noise references and no sweep delay. Packet 0 has no postamble, and packet 1 starts
       inside packet 0's postamble window, drawn within half its width of L_nom
     - Packet 0 completes with NO_POSTAMBLE, no block, no LLR, CIR or other output and ratio 0.
       Packet 1 is held to ``Checker.check_packet``. JobDone, NoPost and JobError must be seen
       and NoDesc and Overrun must not, no claim may be held at the end, and packet 1's two
       times must keep one offset to the model within 0.125 samples
   * - ``post_equal``
     - as ``post_missing`` with the mode's one chirp as both references, and packet 1 starting
       at L_nom after packet 0, where packet 0's postamble would have been
     - the equal-reference rule: packet 1's preamble closes packet 0 as its postamble and opens
       no packet, so packet 0 decodes at the plant's scale, and packet 1's postamble opens a
       packet that times out. Packet 0 against the model, the second job as a NO_POSTAMBLE
       completion, the interrupts and the claims as above
   * - ``faded_direct``
     - B 96 kHz (R 1, OSR 2), N 1,024, Lg 256, Lpc 200, one block, Dp 2, O 1, S_max 8, HFM
       references of 256, gap 448, post_margin 448, lead 800, the pass on with W_r 544. A
       direct path at 0.7 and a surface path at 1.0, 192 samples at rate B later. The direct
       path's gain falls
       linearly to zero between the end of its block and its postamble, so the detector takes
       the direct path at the preamble and the surface path at the postamble (coarse scale
       +0.105), and the pass must pair the surface path at both ends
     - The device's refined scale must lie within 5e-6 of the model's refined scale, and within
       2e-5 of the plant's when the model's does. Status, LLRs and OMP response are held to
       ``Checker.check_packet``, and both times must keep one offset to the model within
       0.25 samples, which fails if the two ends take different paths
   * - ``held_wrap``
     - the ``e2e_sv`` mode with the pass (W_r 96) and a ring of 2,048 frames, one packet and no
       descriptor posted. The ring is dumped after the claim is written and again once the
       writer is 300 frames past the claim start plus the ring, and the descriptor is then
       posted by an APB write to DESC_TAIL
     - The packet is held to ``Checker.check_packet``. The frames of the widened claim (the
       specification's formula on the completion's times, 8 frames in from each edge) must be
       equal in both dumps, and the frames before the claim that were still in the ring at the
       first dump must all be rewritten by the second. When the descriptor is posted, the
       committed pointer must be past the claim start plus the ring, no job may run, a claim
       must be held and NoDesc and Overrun must have been seen. No JobError may follow

Results
~~~~~~~

Seed 1 of each, run through ``dv/run_tests.py -j 2`` on benches built from this tree:
``post_missing``, ``post_equal`` and ``held_wrap`` in one run, and ``faded_direct`` with
``e2e_sv`` in a later one after the lead of ``faded_direct`` was lengthened (see the findings).
``e2e_sv`` passed on the bench with the new scene keys. Earlier runs of the same stimulus gave
the same figures. Cycle counts are the simulation's own.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Figures
   * - ``post_missing``
     - fails, OMP response in 15 of 16 pairs
     - packet 0 NO_POSTAMBLE with nothing written, packet 1 found 1,334.66 samples after packet
       0's preamble (L_nom 1,344, window ±30) and decoded: scale +0.001968 against the model's
       +0.002015 and the plant's +0.002005, LLR signs 1.000 on 430, mean difference 0.38 LSB,
       worst OMP excess +1.57 dB (block 1, channel 2), latency 162 k cycles. 2.52 M cycles
   * - ``post_equal``
     - pass
     - packet 0 closed 1,346.71 samples after its preamble, scale +0.002008 against the model's
       +0.002015 and the plant's +0.002005, LLR signs 1.000 on 392, mean difference 0.24 LSB,
       OMP 16 of 16 pairs, the second job NO_POSTAMBLE at packet 1's postamble. 3.38 M cycles
   * - ``held_wrap``
     - pass
     - claim [240, 2,017), none of its 1,761 checked frames changed, all 80 frames before it
       rewritten, committed pointer at 2,568 when the descriptor came, scale +0.002011 against
       the model's +0.002009 (coarse +0.001989) and the plant's +0.002005, LLR signs 1.000 on
       418, mean difference 0.12 LSB, OMP 16 of 16 pairs (worst +0.97 dB), 644 k cycles from
       the postamble to the completion. 1.67 M cycles
   * - ``faded_direct``
     - pass
     - coarse scale +0.105455 from the detector's peaks on the two paths, refined scale
       +0.0020131 against the model's +0.0020132 and the plant's +0.0020047, the model's
       alignment -347 with lags 347 (preamble) and 0 (postamble), so both ends on the surface
       path, both device times at +0.502 samples to the model's, LLR signs 1.000 on 507, mean
       difference 0.01 LSB, OMP 8 of 8 pairs, 1.69 M cycles from the postamble to the
       completion. 3.06 M cycles

Findings
~~~~~~~~

- In ``post_missing`` the one OMP pair outside 1 dB follows from the scale. The device's scale
  is 4.7e-5 from the model's, inside the 5e-5 limit, and the model run again at the device's
  scale is 1.63 dB worse on the same pair. The device's t_post sits 0.063 samples earlier
  against the model than its t_pre, which is the difference of the model's peak interpolator
  from the specified one already listed above, larger here on the sharper pseudo-noise peak.
- The NO_POSTAMBLE completions carry the detector's preamble time, at the same offset to the
  model as the times of the decoded packets (+0.78 and +0.77 samples). The specification sets
  the ratio and the derived fields of such a job to zero but does not say what t_pre holds, so
  this is reported and not checked.
- With two packets 1,632 fb samples apart on the 2,048-frame ring of ``held_wrap``, the second
  job completed with OVERRUN and its claim was not held while it waited. Overrun was raised
  before the writer reached that claim, so we take the drops to be those forced by the first
  job's widened claim, which stays at its start through the pass, while the second packet was
  open. That is the specified outcome.
  The REFINE rule keeps only one packet's widened claim inside the ring, so back-to-back
  packets with the pass need a ring of about two packets plus the job's latency. The test
  therefore holds a single packet.
- A refinement span that begins before ring frame 0, because the preamble lies less than
  about W_r (1 + a) + rs_taps / 2 fb samples after the capture start, is not handled. The
  specification limits the claim at zero but does not say what the pass reads there. With the
  ``held_wrap`` packet (preamble 400 fb samples after the start) on a ring of 2^14 frames, W_r
  96 and 256 complete, W_r 384 reads ring slot 16,377 (frame -7), which the completion checker
  stops on as never written, and W_r 512, 513 and 544 start the job, read no ring frame and
  never complete, also with 1,900 more fb samples of stream. A first ``faded_direct`` stream
  with a lead of 160 fb samples hung in the same way, with and without the fade, and completed
  with the pass disabled. The test's lead is now 800 fb samples. Either the commit rules or the
  sequencer must cover a preamble this close to the capture start, for instance by a no-peak
  answer.
- With a coarse scale of 10% the claim end of the postamble span lies about 890 fb samples past
  the coarse postamble, and the job starts only once the ring writer has passed it, as
  specified. ``faded_direct`` therefore has a tail of 1,200 fb samples.

Preamble near the capture start
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``refine_early`` covers the sequencer's rule for a job with the pass whose preamble span would
read below frame 0, that is ``floor(t_pre - W·ratio) - floor((T - 1)/2) < 0`` on the job
record's t_pre and ratio, with W the window limited to RefineWinMax. Such a job skips the pass,
keeps its coarse values and counts once in REFINE_NO_PEAK. The reference receiver applies this
rule in ``refine.sequencer_pass`` for every refinement test, together with the two rules on the
block start. It drops refined values whose block start would read below frame 0, and it ends a
job whose first block would read there with OVERRUN and no LLRs, also without the pass
(``receiver.process_packet``). Such a job does not count in REFINE_NO_PEAK when its pass was
skipped, and ``Checker.check_packet`` expects status OVERRUN, the coarse ratio and no output.

The stimulus is the ``e2e_sv`` mode (two blocks, 15 dB, four paths, scale 0.002) with the pass at
W_r 512 and a gap of 608 fb samples on both sides of the blocks, on a ring of 2^14 frames. With
the usual gap of 32 the spans at W_r 512 hold block samples at both ends, and the model's
alignment paired those instead of the references (refined scale near -0.35). Packet 0 starts 400
fb samples after the capture start, so its span would start about 150 frames below frame 0.
Packet 1 follows 700 fb samples after packet 0, well clear of frame 0. ``gen.py`` requires both
spans of the planned layout to be at least 64 frames clear of frame 0, and ``check.py`` requires
the same of the spans from the model's own preamble peaks.

The checks are:

- both packets against the model with ``Checker.check_packet`` (status OK, scale, LLRs, OMP
  response, latency);
- packet 0 seen from the host (``watch_job``): the completion's ratio equals JOB_RATIO at the
  job's start, JOB_RATIO does not change while the job runs, the job ends, and REFINE_NO_PEAK is
  1 at its end;
- REFINE_NO_PEAK read as 1 after both jobs (``final_config``);
- packet 1's refined interval within 0.025 samples of the model's, its scale within 1e-4 of the
  plant's, and its time from postamble to completion longer than packet 0's;
- all four completion times at one offset to the model's job times within 0.125 samples, and
  JobDone without JobError or NoPost.

``+watchdog_cycles=15000000`` ends a hung run with an error, against 4.06 M cycles for a passing
run, so a hang fails the test instead of timing out the runner.

Seed 1 passed through ``dv/run_tests.py`` on a bench built from this tree with the rule, and
``e2e_sv`` and ``held_wrap`` passed on the same bench. The claim starts from the model's peaks
were -183 and 3,147.

.. list-table::
   :header-rows: 1

   * - Packet
     - Figures
   * - 0
     - coarse scale kept, +0.0020079 against the model's coarse +0.0020066 (the model's pass
       without the rule would give +0.0020050), 158,602 cycles from the job's start to its end,
       REFINE_NO_PEAK 1, LLR signs 1.000 on 444, mean difference 0.13 LSB, OMP 16 of 16 pairs
       (worst +0.02 dB), 158,600 cycles from the postamble to the completion (413,146 before the
       job started ahead of its postamble span)
   * - 1
     - refined scale +0.0019969 against the model's +0.0019977 (interval 0.0019 samples apart)
       and the plant's +0.0020047, LLR signs 1.000 on 446, mean difference 0.10 LSB, OMP 16 of
       16 pairs (worst +0.01 dB), 745,513 cycles from the postamble to the completion (1,153,792
       before the job started ahead of its postamble span)
   * - both
     - times at +0.739 to +0.750 samples from the model's, REFINE_NO_PEAK 1 at the end

On a bench built before the rule the same stimulus hung as described above. Job 0 started at
cycle 1,866,051 and was still active at 6,153,127 with its coarse ratio and REFINE_NO_PEAK 0,
and the watchdog ended the run at 7 M cycles.

In seed 1 the model's refined scale for packet 1 equals its coarse one, so the scale check
alone does not show that the device ran the pass. The longer time from postamble to completion
and REFINE_NO_PEAK staying at 1 do. The rule was first written on the widened claim start,
which holds the sweep-bias allowance as well, and that version skipped the pass in ``dop_scale``
and ``doppler_refine`` although their spans lay wholly above frame 0. The rule on the span start
leaves both with their pass.

Ring frame tags and error statuses
----------------------------------

These tests and the check below look at the ring from the AXI port, so they hold whatever the
claim logic does to the one rule that matters to a job: no ring frame is overwritten before the
job that needs it has read it.

Frame-tag check
~~~~~~~~~~~~~~~

``eu_tb_axi_mem`` keeps, beside its storage, the frame index last written into every 16-byte
word of the ring. The environment gives it the ring base and size from the configuration's ring
line and the descriptor addresses from its descriptor lines, so the check runs in every
top-level test on ``eu_tb_env``, the shared bench and the benches of their own alike.

- **Writes.** The writer's frame index is not on the port. A ring burst of the ring writer (ID 0)
  is placed on the slot its address gives, at or after the frame that follows the writer's last
  burst. Back-to-back bursts give the ADC frames per baseband frame, rounded to the even 2R.
  After a gap, when the writer was refused bursts, the burst is taken as the one nearest to the
  frames captured since its last burst. The environment counts the ADC frames sent while
  CTRL.CAPTURE_EN is set, from the APB writes it sees. Only bursts answered OKAY change the tags,
  and a write into the ring by any other ID marks its words as foreign.
- **Reads.** Every R beat of the resampler's ring port (ID 1) is kept with the tag its word
  carried when the data was read.
- **Jobs.** At the B response of a descriptor write-back (ID 9, descriptor plus 0x40) the beats
  kept since the last write-back belong to that job, because the sequencer takes the next
  descriptor only after the write-back. The job's first beat is its lowest frame, the preamble
  span with the pass and block 0 without it, and is placed nearest to the completion's t_pre.
  Every beat is then placed within the ring that starts four frames below it. A beat whose tag is
  not the frame so placed is an error, and the first eight of each job are printed with slot,
  wanted frame and tag.

The run fails on any such error, on a failed write-back with beats waiting, and on beats that no
write-back has claimed when the run ends. The summary line ``env: ring tags`` gives the jobs and
beats checked.

The placing holds while the writer issues a burst within half a ring of its newest frame, the
first read of a job lies within half a ring of t_pre, and a job reads no more than a ring from
four frames below its first read. The claim rules give the last, and every current test meets the
other two by a wide margin. A job whose reads break them shows as a run of errors, not as a pass.

Tests
~~~~~

The four tests run on the shared bench. Two checks were added to older tests: ``post_missing``
holds packet 0's t_pre at the common offset to the model with packet 1's times (0.125 samples)
and its t_post to 0, and ``status_errors`` holds the LLR byte count of descriptor 1, whose LLR
writes are all refused, to 0. ``topscene.check_no_postamble`` now requires t_post 0 in every
NO_POSTAMBLE completion, as the interface specification's completion half gives it.

.. list-table::
   :header-rows: 1

   * - Test
     - Scenario
     - Checks
   * - ``ring_error``
     - three one-block packets of the ``status_errors`` mode (N 256, R 2, QPSK, 15 dB, four
       paths, scale 0.5%), 300 fb samples apart, on a ring of 2^14 frames that does not wrap in
       the test. The memory answers SLVERR to the ring burst of frames 640 to 647, inside packet
       0's block, and to every write into descriptor 1's LLR buffer from byte 256 on
     - The failed burst lies in packet 0's frames (device frame indices from packet 2's times
       against the model's). Packet 0 completes OVERRUN with no block and no output, packet 1
       completes AXI_ERROR with 256 LLR bytes and its first 256 LLRs agree in sign with the
       model, and packet 2 is held to ``Checker.check_packet``. One ring burst has an error
       response and DROP_FRAMES is 8, DROP_PACKETS is 0, RingError, Overrun, JobDone and JobError
       are raised and QueueFull, DescError, NoPost and CaptureGap are not
   * - ``det_drop``
     - the ``e2e_sv`` mode at R 1 (fb 192 kS/s, fc 60 kHz) with one block, pseudo-noise
       references, gaps of 300 fb samples on both sides of the block (L_nom 1,304) and
       post_margin 1,200, so a packet's postamble window runs from 90 to 2,518 samples after its
       preamble. Packet 0 has no postamble, packet 1 starts 1,064 samples after it and packet 2
       1,306 samples after packet 1, which cuts packet 1's postamble. Packet 2's preamble arrives
       while packets 0 and 1 are open, after both blocks and before packet 0's window closes.
       Packet 3 follows packet 2's slot after 300 samples
     - The bench replays the detector's two slots on the model's correlations (preamble peaks,
       blanking up to the newest packet's window, a close at a postamble peak in the window or
       at its end, a drop for a preamble that finds both slots open) and requires three packets
       and one drop. DROP_PACKETS must equal the drops and DROP_FRAMES be 0. Packets 0 and 1
       complete NO_POSTAMBLE, packet 3 is held to ``Checker.check_packet`` in descriptor 2, all
       four times keep one offset to the model within 0.125 samples, no fourth job appears
       (``settle``), and JobDone, JobError, NoPost and QueueFull are raised and Overrun,
       RingError, DescError, CaptureGap and NoDesc are not
   * - ``claim_edge_up``, ``claim_edge_down``
     - the ``refine_abort`` mode (one block, HFM references of 128) with W_r 96 (OSR·Lg + 32),
       post_margin 2 and the smallest ring that the REFINE rule allows (2^11 frames). One packet
       at a plant scale of +0.99% or -0.99% (± 5e-5), so its postamble lies about 2.4 samples
       inside the far or the near edge of its window. The descriptor is posted once the writer
       has run 200 frames past the claim start plus the ring
     - Before the posting STATUS shows a claim held and no job, DROP_FRAMES is above 0 and
       DESC_HEAD is 0. The job completes OK, its refined interval lies within 0.025 samples of
       the model's and its scale within 1e-4 of the plant's, status, LLRs, OMP response and
       latency are held to ``Checker.check_packet``, and the model's coarse interval lies within
       3 samples of the window's edge. JobDone, NoDesc and Overrun are raised, and JobError,
       RingError, QueueFull, DescError, NoPost and CaptureGap are not

Results
~~~~~~~

Seed 1 of each ran through ``dv/run_tests.py``, at most two simulations at a time, on one bench
built from this tree and on a machine shared by several other simulations. The wall and processor times below are from that machine,
so an unloaded core takes less than the processor time.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles
     - Wall, processor (s)
     - Frame tags
     - Outcome
   * - ``ring_error``
     - 1,942,161
     - 678, 301
     - 2 jobs, 2,564 beats, none wrong
     - fails, listed: packet 1 reports 294 LLR bytes, all of its LLRs, against 256
   * - ``det_drop``
     - 1,841,261
     - 551, 271
     - 1 job, 1,278 beats, none wrong
     - fails, listed: the NO_POSTAMBLE jobs report t_post 687,616 and 960,512 against 0
   * - ``claim_edge_up``
     - 1,472,073
     - 459, 224
     - 1 job, frames 122 to 1,283, 3,634 beats, none wrong
     - passes
   * - ``claim_edge_down``
     - 1,468,375
     - 375, 209
     - 1 job, frames 120 to 1,259, 3,572 beats, none wrong
     - fails, listed: 7 of 8 OMP pairs within 1 dB (worst +2.38 dB)
   * - ``post_missing``
     - 2,521,082
     - 784, 372
     - 1 job, 2,556 beats, none wrong
     - fails, listed: packet 0 reports t_post 395,008 against 0, and the OMP pair listed before
   * - ``post_equal``
     - 3,379,874
     - 483, 477
     - 1 job, 2,556 beats, none wrong
     - fails, listed: the NO_POSTAMBLE job reports t_post 1,084,672 against 0
   * - ``status_errors``
     - 2,867,971
     - 417, 410
     - 4 jobs, 4,404 beats, none wrong
     - fails, listed: packet 1 reports 294 LLR bytes against 0

The figures behind the outcomes are these.

- ``ring_error``: packet 0 completed OVERRUN with no block, the failed burst lay in its frames 169
  to 1,069, DROP_FRAMES read 8 and the causes were 0x645 (JobDone, Overrun, RingError, Commit,
  JobError). Packet 1 completed AXI_ERROR, and its first 256 LLRs agree in sign with the model on
  all 183 strong ones. Packet 2 refined to +0.005193 against the model's +0.005195, with sign
  agreement 1.000 on 219 LLRs, 0.14 LSB mean difference and OMP 8 of 8.
- ``det_drop``: the slot replay opened packets at positions 168, 1,234 and 4,277 and dropped the
  preamble at 2,542. DROP_PACKETS read 1, DROP_FRAMES 0, and the causes were 0x721. The two
  NO_POSTAMBLE t_pre values and packet 3's times lay within 0.055 samples of one offset to the
  model, which is the check of the t_pre definition. Packet 3 gave +0.001950 against the model's +0.001982, sign agreement 1.000
  on 151, 0.26 LSB and OMP 8 of 8. A first version at R 2 took 3.46 M cycles, and its packet 3
  was 7.7e-5 from the model's scale with one OMP pair outside 1 dB.
- ``claim_edge_up``: the writer had dropped 184 frames when the descriptor was posted, with STATUS
  0x30 and the causes NoDesc and Overrun. The model's coarse interval was 775.58 samples against
  the window's edge at 778. The refined scale +0.0098572 lay 0.0005 samples of interval from the
  model's +0.0098566 and 9e-6 from the plant, with sign agreement 1.000 on 213 LLRs and OMP 8 of 8.
- ``claim_edge_down``: 192 frames dropped before the posting, coarse interval 760.46 against the
  edge at 758, refined -0.0098470 against the model's -0.0098396 (0.0057 samples) and 2.6e-5
  from the plant, sign agreement 1.000 on 178 LLRs with 0.28 LSB, and one OMP pair at +2.38 dB.
- ``post_missing``: packet 0's t_pre lay +0.966 samples from the model's preamble peak and packet
  1's times +1.048 and +1.001, a spread of 0.083 samples.

The check also ran clean in ``held_wrap`` (1 job, 4,888 beats, the writer held at the widened
claim), ``status_queue`` (4 jobs, 5,122 beats, the last one read at frames 7,419 to 8,059 on a
ring of 4,096 after the writer had been refused bursts for several rings), ``reset_core`` (the
job after the core reset, 3,846 beats) and ``refine_abort`` (the aborted job's 768 beats of its
preamble span and the next job's 3,618), and all four passed, as did ``faults``.

To show that the frame-tag check fires, the ``post_missing`` stimulus of seed 1 was made again in
a scratch folder with descriptor 1's scratch area moved into the ring, so that its resampled
block of slot 0 lands on ring frames 2,304 to 2,623, inside packet 1's second block, and run on
the same model. The job wrote its first block's output over those frames before it read them for
the second block. The check reported 802 of 2,556 beats with another frame's data, the first
being ``ring slot 2304 read for frame 2304 holds frame -2``, and the run failed. The older
generation check of ``eu_tb_cpl_chk`` reported 14 of the frames as well. The same stimulus
without the move gave none.

Findings
~~~~~~~~

Three failures belong to other units. Each test stays in and is listed in
``dv/known_issues.txt``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Stimulus
     - Expected
     - Seen
   * - eu_job_seq
     - ``post_missing``, ``post_equal`` and ``det_drop`` seed 1, packets whose postamble window
       closes empty
     - a NO_POSTAMBLE completion with t_post 0
     - t_post is 256 times the window's last position (395,008 in ``post_missing``, 1,084,672 in
       ``post_equal``, 687,616 and 960,512 in ``det_drop``), the DetTimeout event's time
   * - eu_dma
     - ``ring_error`` seed 1, SLVERR on every LLR write of descriptor 1 from byte 256 on, and
       ``status_errors`` seed 1, DECERR on every LLR write of descriptor 1
     - AXI_ERROR and the bytes ahead of the first refused burst, 256 and 0
     - AXI_ERROR and 294 LLR bytes in both, every LLR of the packet
   * - eu_omp
     - ``claim_edge_down`` seed 1, plant at -0.987%
     - at least 95% of block-channel pairs within 1 dB of the double-precision OMP
     - 7 of 8, worst +2.38 dB

The first two are the completion definitions that the interface specification is being given,
and the RTL for them had not reached this tree.

Weak points
~~~~~~~~~~~

- The claim tests put the postamble 2.4 samples inside the edge of the window widened by
  post_margin. They do not reach the larger scale that the claims are sized for, a first crossing
  at the window's end with the peak a hold window later on a later path.
- ``det_drop`` drops one packet. Two drops in one cycle, a preamble refused because its slot is
  still closing, and a queue-full drop next to a DetDrop are not made at the top level.
- ``ring_error`` fails a burst while only its own packet is open, and ``ring_error_span`` one in the
  postamble span of a job that has started its pass. A failed burst that touches a queued job is
  not covered at the top level.
- The frame-tag check takes a job's first read as its lowest frame and works the written frame
  out from the ADC frames. A design that read below its first read, or a bench that played ADC
  frames with capture disabled and enabled through another path than CTRL, would give errors that
  are the check's own.

End-to-end test on the signal models
------------------------------------

``dv/top/e2e_sv`` runs the receiver on samples that the SystemVerilog transmitter, plant and ADC
models make while the simulation runs, and checks the device against the NumPy reference receiver
run on those same samples. It is the run-time counterpart of ``e2e_qpsk``, which plays a file made
by the Python plant.

Design
~~~~~~

``gen.py`` draws the channel with ``toptest.standard_plants`` and writes ``scene.txt`` next to the
usual ``config.txt`` and ``dumps.txt``. The testbench reads the scene, builds two transmitter and
plant pairs from the same seeds and streams the noisy pair through ``eu_tb_tdm_drv.attach``.
``check.py`` then runs ``receiver.receive`` on ``adc.hex``, ``process_packet`` on ``adc_clean.hex``
at the model's own times and scale, writes ``expected.npz`` and ``expected.json`` with
``toptest.save_expected`` and compares the dumps with ``topcheck.Checker``.

.. list-table::
   :header-rows: 1

   * - File
     - Written by
     - Contents
   * - ``scene.txt``
     - ``gen.py``
     - transmitter and plant seeds, packets, lead, gap and tail in fb samples, SNR, one line per path (delay, gain, phase, scale, fading rate and depth)
   * - ``adc.hex``
     - testbench
     - every frame of the noisy stream, the frames after the last job included
   * - ``adc_clean.hex``
     - testbench
     - the same stream without noise, made before the driver starts
   * - ``tx_bits.txt``
     - testbench
     - the bits of each packet, one line per packet

The scenario is the ``e2e_qpsk`` mode with two blocks per packet instead of three: N 256, OSR 2,
R 2, ZP with Lg 32, QPSK, eight hydrophones at 15 dB, four paths inside Lg - Lpc with the first
at a scale of 0.5% ± 0.02% and the others fading at 2 Hz (depth 0.3), two packets 160 fb samples
apart after a lead of 160. The third block would add about a third to the simulation time.

Notes on the testbench:

- The LLR gain is fixed at 13/256 in ``scene.py``, because it is written with the configuration. ``check.py`` requires the median reference LLR of every packet to lie between 8 and 64 LSB, so that neither rounding nor saturation hides a difference.
- The noise-free plant uses the plant seed of the noisy one and has ``noise_on`` cleared. Its faders are drawn in ``start`` before any noise sample, so both plants see the same fading.
- The simulation ends when the second job is done, about 1,100 frames before the end of the plan. The testbench then stops the driver, waits 80 bit clocks and takes the remaining frames from the link itself, so ``adc.hex`` holds the whole plan and the model finds the second postamble. It checks ``done()`` afterwards.
- The testbench fails on an incomplete stream, a missing packet or any clipped ADC sample. ``check.py`` fails when the model misses a packet or decodes more than 1% of the transmitted bits wrong, before it looks at the device.

Checks
~~~~~~

Every packet is held to the rules of ``topcheck.Checker.check_packet``, as in ``e2e_qpsk``:
completion status OK, every block processed, scale within 5e-5 of the model and 2e-4 of the
plant, LLR signs on 98% of the strong bits and a mean difference of at most 6 LSB, the OMP
response within 1 dB of the model's in 95% of the block-channel pairs, and the last LLR within the
packet's air time of the postamble.

One check is new. The four peak times (t_pre and t_post of both packets) must keep the same offset
to the model's within half an ADC frame (0.125 samples). The capture start is not pinned against
the stream, so the offset itself is free. A frame lost or repeated between the link and the lines
moves the later peaks by a quarter sample. We checked this by deleting one frame between the
packets of a finished run, which gives a spread of 0.249 samples and a failure. Negating a quarter
of the LLR bytes of packet 0 fails the LLR checks (sign agreement 0.743, mean difference
12.9 LSB).

Results
~~~~~~~

``python3 dv/run_tests.py -j 1 '^e2e_sv$'`` runs seed 1. We ran seeds 2 and 3 by hand with the
binary of the first build (the testbench has changed only in layout since), ``gen.py`` and
``check.py``. The model decoded every transmitted bit of all six
packets (post-EQ SNR 17.1 to 18.7 dB), with a median LLR of 20 to 23 LSB.

.. list-table::
   :header-rows: 1

   * - Seed
     - Packet
     - Scale (device, model, plant)
     - LLR sign, mean difference
     - OMP pairs within 1 dB, worst excess
     - Latency (cycles)
   * - 1
     - 0
     - +0.005014, +0.005017, +0.005005
     - 1.0000 on 416, 0.27 LSB
     - 16 of 16, +0.24 dB
     - 163,604
   * - 1
     - 1
     - +0.005008, +0.004983, +0.005005
     - 1.0000 on 399, 0.37 LSB
     - 15 of 16, +1.16 dB (fails)
     - 161,525
   * - 2
     - 0
     - +0.004918, +0.004923, +0.004905
     - 1.0000 on 378, 0.19 LSB
     - 16 of 16, +0.06 dB
     - 163,915
   * - 2
     - 1
     - +0.004929, +0.004937, +0.004905
     - 1.0000 on 377, 0.16 LSB
     - 16 of 16, +0.03 dB
     - 162,389
   * - 3
     - 0
     - +0.004845, +0.004861, +0.004834
     - 1.0000 on 409, 0.27 LSB
     - 16 of 16, +0.61 dB
     - 166,164
   * - 3
     - 1
     - +0.004813, +0.004837, +0.004834
     - 1.0000 on 402, 0.40 LSB
     - 15 of 16, +2.30 dB (fails)
     - 169,944

The air time of a packet is 5.11 M cycles. The device's peak times sit 1.00 to 1.08 samples
before the model's, as in ``e2e_qpsk``, with a spread of at most 0.036 samples in a run. Every
testbench checker held, and nothing clipped.

Seeds 1 and 3 fail the OMP response check on packet 1, on one pair each:

- Seed 1, block 0, channel 1. The device stops at three atoms (delays 16, 27 and 60 half-samples) and the model takes a fourth at 58 with a gain of 0.036, which leaves the device 1.16 dB further from the true channel. In this packet the device takes one atom fewer than the model in 4 of 16 pairs, and in packet 0 the counts agree in 15 of 16. A run with the statistics records enabled on the same samples gives noise fields within 0.08 dB of the model, SNR sums within 0.012 dB and CFO offsets within 3/256, so the noise estimate does not explain the earlier stops. The model run again at the device's scale still misses in two pairs.
- Seed 3, block 0, channel 2. The device takes delays 16, 30, 44 and 53, the model 16, 54, 44, 30 and 52, 2.30 dB apart. The model run at the device's scale (2.4e-5 from its own, inside the 5e-5 limit) is within 1 dB in all 16 pairs, so here the scale difference decides.

With two blocks a packet the 95% rule allows no miss in 16 pairs, where ``e2e_qpsk`` allows one
in 24. We have left the test failing, and it is not listed in ``dv/known_issues.txt``.

Run time on the loaded machine (load average about 20 on 8 cores):

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time
   * - build
     - 229 s and 376 s
   * - ``gen.py``
     - 6 s
   * - simulation (2.76 M core cycles, 15,356 frames)
     - 185 s and 235 s alone, 420 s and 440 s with two runs at once
   * - ``check.py``
     - 4 s

The last ``run_tests.py`` call took 569 s, of which 376 s were the build.

Weak points
~~~~~~~~~~~

- One seed per run, and two blocks per packet. With 16 block-channel pairs per packet the 95% rule of the OMP check allows no miss.
- The capture start is not pinned, so absolute times against the model are not checked.
- The plant is the same for both packets, and no hydrophone is dead or overdriven.
- The test does not compare the lines with ``adc.hex`` itself. ``tbm_link`` does, for the same driver code, and the time check above catches a slip.
- The LLR gain is not adapted to the channel. A scenario at another SNR needs a new gain in ``scene.py``.

Text for the verification plan
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: rst

   * - ``dv/top/e2e_sv``
     - the ``e2e_qpsk`` mode with two blocks per packet, four paths (three fading at 2 Hz), 15 dB, two packets, made at run time by ``eu_tb_sig_pkg`` and streamed through the driver's link, with a noise-free copy from the same seeds
     - LLRs, Doppler, OMP response and latency per packet against the reference receiver run on the testbench's own ``adc.hex`` and ``adc_clean.hex``, peak times at one offset to the model, plus every checker

   The reference receiver runs on the samples that the testbench models made, so the check
   covers the chain from the SystemVerilog plant to the memory dumps without the Python plant.
   The testbench writes the noisy and noise-free captures and the transmitted bits, and the
   LLR gain is fixed in the test's configuration.

Top-level tests on the signal models
------------------------------------

Every top-level test with signal stimulus runs on the shared bench in ``dv/top/bench``, whose
transmitter, plant and ADC models make the samples while the simulation runs. A test folder
holds ``gen.py``, ``check.py``, a file ``bench`` and, where needed, ``plusargs`` and ``seeds``.
``dv/run_tests.py`` builds the bench once per build folder, so the tests share one Verilator
model and cost simulation time only. ``smoke_regs`` has no signal stimulus and keeps its own
testbench. The tests under ``dv/top/long`` still play files made by the Python plant.

``gen.py`` draws the mode and the channel, fixes the LLR gain and writes ``scene.txt``,
``config.txt``, ``dumps.txt``, ``grid.txt`` and ``modes.json`` through ``dv/model/benchtest.py``.
``check.py`` builds the modes again from ``modes.json``, runs the reference receiver on the
bench's ``adc.hex``, ``adc_clean.hex`` and ``tx_bits.txt``, writes the expected values with
``toptest.save_expected`` and compares the dumps with ``topcheck.Checker`` under the same rules
as before the move.

Scene keys
~~~~~~~~~~

The converted tests use these keys besides those of ``e2e_sv``, and ``reset_core`` also sets
``jobs``, the number of completions to wait for. Every key is optional, and a scene without them
runs as before.

.. list-table::
   :header-rows: 1

   * - Key
     - Values
     - Effect
   * - ``pinned``
     - 0 or 1
     - capture is started by ``start_pinned`` on the grid of ``grid.txt`` rather than by ``config.txt``
   * - ``wait_cycles``
     - cycles
     - time allowed for the jobs after the last stimulus frame, 1,000,000 by default
   * - ``missing_post``
     - packet
     - the packet is sent without its postamble
   * - ``level``
     - hydrophone, factor
     - gain of the hydrophone after the noise, 0 for a dead one and above 1 for an overdriven one, whose clipped samples are then allowed
   * - ``next_mode_from``, ``change_frame``
     - packet, ADC frame
     - packets from this one on are built in the mode that ``config.txt`` followed by ``config_next.txt`` leaves, and the bench plays ``config_next.txt`` once this many frames are sent
   * - ``tdm_reset``
     - ADC frame, frames held
     - TDM reset alone, asserted on bit 32 of a frame and released on bit 62 of the last frame held. CAPTURE_GAPS must then read 1 and the ring writer must write within 40 frames
   * - ``core_reset``
     - ADC frame, cycles
     - core and memory reset in the first W burst from this frame on. The AXI port must stay quiet for twelve frames, then the bench plays ``config_after.txt``
   * - ``settle``
     - 0 or 1
     - after the jobs the rest of the stimulus and 200,000 more cycles must leave DESC_HEAD at the job count
   * - ``final_config``
     - file
     - a configuration file played after the jobs, for its read checks

The events run in the order of the table, before the bench waits for the jobs, and the bench
fails when one of their checks fails.

Changes from the Python stimulus
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The intent and the checks of each test are those it had with ``adc.hex`` from the Python plant.
The stimulus differs in these points:

- One plant carries every packet of a test. The Python scenarios drew a plant per packet.
- The LLR gain goes out with the configuration before any sample exists, so ``gen.py`` fixes it. We took the gain that ``toptest.choose_llr_gain`` gave on seed 1 of the old scenario. ``check.py`` fails the scenario, before it looks at the device, when the median reference LLR of a packet lies outside 8 to 64 LSB or the model decodes more than 1% of the bits wrong.
- Gaps between packets are counted in transmit time, without the extra millisecond that ``stimulus.build_scenario`` put in.
- ``lat_long_short`` uses one channel of five paths inside the short mode's guard at 20 dB, because a single plant must suit both modes. The Python scenario had 16 paths for the long packet and three for the short one.
- ``faults`` sets hydrophone 3 to level 0 and hydrophone 5 to level 40 for the whole stream, as the Python plant did, and the model runs on channel mask 0xD7.
- ``mode_change`` checks the active reference lengths with a read line of ``final.txt`` and the absence of an extra packet with ``settle``. The reset sequences of ``reset_tdm`` and ``reset_core`` moved unchanged into bench tasks.
- The line coverage of ``rtl/top`` is now asked for by ``dv/top/bench/coverage_lines``, so every test on the bench adds to it, where it came from ``e2e_qpsk`` alone.

Results
~~~~~~~

Each test ran once with its seeds through ``python3 dv/run_tests.py --build-dir DIR TESTS``,
at most two simulations at a time, on a machine with a load of about 15 on its eight cores.
``e2e_sv`` ran once after the bench had gained the keys above and passed (170 s). Wall times
are the simulation's own, from the Verilator report, and the cycles are core cycles to the end of
the run. On an idle machine the runs take about half as long.

The table records the first runs on the bench. Two changes came after them. The time check then
compared the completion with the model's times before the sweep-bias correction, which made
``bclk_real``, ``lat_n256``, ``omp_dense_dict`` and ``lat_long_short`` fail on peak times; it
now uses the model's job times, and in the last full CI run ``lat_n256`` and ``omp_dense_dict``
pass, ``bclk_real`` fails on its scale alone and ``lat_long_short`` on its latency and scale.
``cp_modes`` passed all three seeds there, and ``ring_wrap`` missed one OMP pair (22 of 24,
worst +1.55 dB), which is listed.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Simulation
     - Figures
   * - ``e2e_qpsk``
     - pass
     - 477 s, 3.85 M cycles
     - scales +0.004999 and +0.005001 (model +0.004993 and +0.005011, plant +0.005005), LLR signs 1.000, mean difference 0.12 and 0.20 LSB, OMP 24 of 24 pairs in both packets, last LLR 236 k and 232 k cycles after the postamble
   * - ``guard_edge``
     - pass
     - 340 s, 2.19 M
     - OMP 24 of 24 (worst +0.50 dB), mean LLR difference 0.28 LSB. The model's atoms in block 0, channel 0 include delays 0 and 32, the two ends of the dictionary
   * - ``stats_snap``
     - pass
     - 233 s, 2.20 M
     - OMP 23 of 24 (worst +1.57 dB), path counts equal to the model's in 24 of 24 pairs, noise within 0.069 dB, SNR sum within 0.017 dB, CFO offset within 2/256, snapshot post-EQ SNR 17.38 dB against 17.34 dB
   * - ``cp_modes``
     - seeds 1 and 2 pass, seed 3 fails
     - 227 s, 204 s and 254 s, 1.69 M to 1.72 M
     - BPSK and 16-QAM: OMP 16 of 16, mean LLR difference 0.07 and 0.14 LSB. 64-QAM at 22 dB: OMP 15 of 16 (worst +3.05 dB), so the 95% rule fails. Its LLR signs agree (1.000, 0.42 LSB)
   * - ``lat_n256``
     - fails
     - 70 s, 1.41 M
     - peak times +0.366 and +0.355 samples from the model. Last LLR 0.72 M cycles after the postamble against 2.66 M of air time, OMP 16 of 16 (worst +0.74 dB), mean LLR difference 0.34 LSB
   * - ``lat_long_short``
     - fails
     - 411 s, 2.73 M
     - long packet: last LLR 1.40 M cycles after its postamble against 4.77 M of air time, OMP 32 of 32. Short packet: 1.24 M cycles against 0.83 M (the known limit), scale 1.22e-4 from the model. Peak times +0.376 and +0.373 samples (long) and +0.589 and +0.640 samples (short) from the model, where the limit is 0.25 from a whole sample
   * - ``omp_dense_dict``
     - fails
     - 165 s, 1.07 M
     - peak times +0.406 and +0.404 samples from the model. OMP 16 of 16 within 1 dB (the device's error is up to 1.15 dB lower than the model's), LLR signs 1.000, mean difference 0.37 LSB
   * - ``bclk_real``
     - fails
     - 180 s, 1.38 M
     - scale +0.003803 against the model's +0.003891 (8.8e-5) and the plant's +0.004155 (3.5e-4), peak times +0.674 and +0.638 samples from the model. OMP 8 of 8, mean LLR difference 0.27 LSB, last LLR 63 k cycles after the postamble
   * - ``faults``
     - pass
     - 541 s, 4.03 M
     - packet 0 NO_POSTAMBLE, packet 1 on channel mask 0xD7 with OMP 18 of 18 (worst +0.30 dB) and mean LLR difference 0.16 LSB
   * - ``ring_wrap``
     - pass
     - 457 s, 4.26 M
     - OMP 23 of 24 (worst +1.39 dB), mean LLR difference 0.50 LSB
   * - ``mode_change``
     - fails
     - 652 s and 336 s (two runs), 5.07 M
     - packet 0 OMP 22 of 24 (worst +3.44 dB), peak times -0.305 and -0.306 samples (packet 0) and -1.427 and -1.398 samples (packet 1) from the model. Packet 1 OMP 16 of 16, the second mode's reference lengths active at the end and no further packet found
   * - ``reset_tdm``
     - pass
     - 542 s, 4.92 M
     - 5.66 ADC frames lost against 5 or 6 allowed, packet 1 OMP 24 of 24
   * - ``reset_core``
     - pass
     - 561 s, 4.93 M
     - reset after beat 1 of a W burst, packet 1 OMP 24 of 24, mean LLR difference 0.13 LSB

Findings
~~~~~~~~

- Every test that pins the capture start at R = 1 (``bclk_real``, ``lat_long_short``, ``omp_dense_dict``) has both peak times of each packet 0.37 to 0.67 samples from the model's, about one ADC frame (half a sample) plus the interpolator bias described under Pinned capture start. The testbench that ``bclk_real`` had before the move, run on the current RTL with the Python ``adc.hex`` from the same ``gen.py`` seed, gives the same +0.64 and +0.63 samples (its scale and LLRs pass), so the offset comes from the device's decimation grid, not from the bench. With the model run on the bench's samples delayed by one frame, the offsets of ``bclk_real`` become +0.144 and +0.171 samples, inside the limit.
- In ``mode_change`` (R = 2) packet 0 lies -0.305 samples from the model, one ADC frame (0.25 samples) plus -0.055, and packet 1 in the second mode lies -1.43 and -1.40 samples off. Both ends of packet 1 move together, so its scale still agrees with the model's within 1.2e-5.
- The short packets of N 128 with 64-sample references are the hardest case for the scale check. In ``bclk_real`` the model's own estimate lies 2.6e-4 from the plant on a channel with four fading paths of gains 0.47 to 0.57 within ten samples of the first. The Python plant gave 7.8e-5 on the same seed.
- A later run of ``bclk_real`` on the model with the specified fine timing has the device's t_pre and t_post both exactly +1.0000 sample from the model's, so the interval (417.58203 samples) and the scale (+0.003803) are equal. The 8.8e-5 between them before was the model's former 32-tap Kaiser interpolator, whose peaks on the same samples still give +0.003891. Both scales lie 3.52e-4 from the plant's +0.004155, against the check's 2e-4. This is the noise of the coarse estimate and not a fault of either side. On the bench's noise-free samples the model's detector gives 1.4e-5, and over 200 redraws of the bench's own noise (each channel's noise from another channel, shifted in time) the specified detector rules give a 95th percentile of 2.9e-4 and exceed 2e-4 in 28 draws. The test stays listed. ``dv/top/bclk_real/trace.py`` on the test's build folder prints these figures.
- The same redraws show that ``receiver.detect`` does not follow Different paths at the two ends (Preamble detector, Special cases). In 53 of the 200 draws its two peaks lie on different paths, about 19 samples apart, while the specified rules keep one path in every draw. Its hold window also ends one position early (positions s to s + det_hold - 1 against s to s + det_hold), and it clips the hold window at the close of the postamble window. These do not change the bench's own draw, where device and model agree, but a seed that splits the paths would fail the scale check against the model. The model's detector has not been changed, because every top-level test takes its expected values from it.
- ``omp_dense_dict`` no longer fails its OMP check on the current RTL (16 of 16 pairs, the device's error up to 1.15 dB below the model's), and ``cp_modes`` seed 2 passes where seed 3 now misses one pair.
- The first run of ``lat_n256`` had sixteen paths at the standard gains. The normalized preamble peak reached only 0.23 against the threshold of 0.25, so both the model and the device took the postamble for a preamble and reported NO_POSTAMBLE. With the threshold at 0.15 the model synchronized on a later path and decoded 5 of 448 bits wrong at a post-EQ SNR of 6.7 dB. The later paths now have half the standard gain.

Python transmitter and plant
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests above use only three pieces of the Python stimulus: ``transmitter.build_block_symbols``
to map the bench's bits to symbols, ``stimulus.read_adc_hex`` and the ``plant.Path`` and
``plant.Plant`` records that ``Checker`` reads the plant's scale from. ``transmitter.transmit``,
``plant.propagate``, ``plant.add_noise_and_quantize`` and ``stimulus.build_scenario`` are still
used by these studies and tests:

- ``dv/model/sweep.py`` (``make sweep``) and ``dv/top/sweep/run.py``
- ``dv/model/doppler_trials.py`` (``make doppler``)
- ``dv/model/selftest.py``, run by ``model_selftest``
- the tests under ``dv/top/long`` (``make top-long``), through ``toptest.run_model``
- ``dv/model/toprefine.py``
- ``tbm_tx``, which compares the SystemVerilog transmitter with ``transmitter.transmit``

Weak points
~~~~~~~~~~~

- Every test but ``cp_modes`` runs one seed, and the LLR gains were chosen on seed 1 of the Python scenarios. A seed whose channel moves the median reference LLR out of 8 to 64 LSB fails as a scenario fault, not as a device fault.
- One plant carries every packet of a test, so two packets of one test see correlated channels.
- On this loaded machine ``mode_change``, ``reset_core``, ``reset_tdm``, ``faults``, ``ring_wrap`` and ``e2e_qpsk`` simulate for 7.5 to 11 minutes, more than the five minutes a CI case should take. Their cycle counts (3.85 M to 5.07 M) are those of the Python scenarios they replace.
- The coverage configuration of ``dv/run_tests.py`` does not leave the testbench out. Its pattern ``*/dv/tb/*`` misses the paths Verilator records (``dv/top/bench/../../tb/eu_tb_env.sv``), so the coverage files also hold line and branch points of ``dv/tb`` and of Verilator's ``verilated_std.sv``. The cost is small all the same. We ran the ``lat_n256`` scene on coverage builds of the bench in pairs, both runs of a pair at once. With the test plan's cover points alone the run took 111.1 s of CPU, and with the lines as ``dv/run_tests.py --coverage`` asks for them 112.9 s. A second pair gave 98.4 s against 103.1 s for the lines of ``rtl/top`` with the testbench files left out.
- ``benchtest.py`` repeats the bit reading and the plant record of ``topscene.py`` and ``toprefine.py``, which other bench tests use. The three should become one.

OMP stop decisions at the top level
-----------------------------------

Several top-level tests lose one block-channel pair in the OMP response check, and in most of
them the device takes one atom more or fewer than the model. We traced the stop decisions to
find out whether the noise estimate or the residual energy of the device is biased against the
model's. The loop stops when E falls below T = eta P sigma^2, so both operands were compared at
every step.

Trace
~~~~~

The shared bench built with ``-D OMP_TRACE`` writes ``omp_trace.txt``. For every channel block
it holds the noise word, y_exp, the initial energy, the threshold and the P pilots that eu_omp
read, and the energy after every atom. The reference run now also stores the model's pilots
(Y / s at the pilot bins), its noise estimate and its residual energies in ``expected.npz`` and
``expected.json``. ``dv/model/omptrace.py`` compares the two, after taking the model's pilots to
the device's mantissa units with the best complex scale, because the rotation origins differ. It
also runs a double-precision OMP on the device's own pilots and threshold, which separates the
estimator's arithmetic from its inputs. We ran::

    python3 dv/run_tests.py -D OMP_TRACE mode_change cp_modes
    python3 dv/model/omptrace.py RUN_FOLDER

Results
~~~~~~~

The figures are from ``mode_change`` (both packets, 40 pairs) and ``cp_modes`` (16 pairs a
seed, seeds 1 and 2 at 15 dB together, seed 3 with 64-QAM at 22 dB). The E/T comparison at the
decision is made where the atoms agree up to it. Relative figures are against the model, or
against the double-precision OMP on the device's inputs where the row says so.

====================================  =====================  =====================  ======================
Quantity                              mode_change            cp_modes seeds 1, 2    cp_modes seed 3
====================================  =====================  =====================  ======================
pairs that stop with the model        39 of 40               30 of 32               7 of 16
pairs that stop with an OMP on the    40 of 40               32 of 32               16 of 16
device's inputs
E against that OMP, mean and largest  +2.8e-5, 4.4e-4        +1.3e-5, 3.1e-4        +8.6e-5, 1.8e-3
noise, mean and sd                    -0.00%, 0.48%          +0.08%, 0.35%          +0.46%, 3.6%
E/T at the decision, mean and sd      -0.6%, 1.8%            -0.2%, 1.3%            -2.6%, 7.6%
E/T at the decision, largest          4.7%                   3.6%                   12%
pilots, share of P sigma^2            0.1% to 1.4%           0.04% to 0.6%          3% to 11%
====================================  =====================  =====================  ======================

Findings
~~~~~~~~

- The noise estimate is not biased. Over the 40 pairs of ``mode_change`` it differs from the
  model's by -0.00% on average with a standard deviation of 0.48%, and its truncated mantissa
  costs at most 2^-23.
- The residual energy follows the double-precision OMP on the device's own inputs to 4.4e-4 in
  ``mode_change`` and 1.8e-3 in ``cp_modes``, and that OMP stops where the device does in all
  88 pairs. The stops that differ from the model's therefore come from the OMP inputs, that is
  the pilots and null bins out of the device's DDC, resampler and FFT.
- Those inputs differ at random. The device's pilots lie 0.1% to 1.4% of the noise energy away
  from the model's in ``mode_change`` and 3% to 11% in the 64-QAM seed at 22 dB, where the
  implementation noise counts for more. E/T falls by 0.1 to 0.3 per atom near the stop, so a
  scatter of a few percent moves the decision whenever the model's E/T lies close to 1. Of the
  twelve pairs that stop differently, ten have the model's E/T within 4% of 1 (the two at 15 dB
  at 1.0015 and 1.0108), and the other two (0.94 and 1.11) are in the 64-QAM seed.
- ``mode_change`` fails on two pairs of packet 0. In block 2, channel 2 the device stops after
  seven atoms at E/T 0.981 where the model goes on at 1.024 (+1.07 dB). In block 2, channel 4
  both take five atoms, but the model ranks atom 36 over atom 30 by a correlation ratio of 0.965
  and the device ranks them the other way at 0.960 (+3.49 dB).
- ``cp_modes`` passed all three seeds in both runs (16 of 16 pairs within 1 dB each), although
  nine pairs of seed 3 stop differently, so whether seed 3 passes depends on where the near ties
  fall. It already runs 64-QAM.
- The estimator has one bias of its own, which is far too small to matter here. The QR unit
  takes P as the squared norm of every atom, while the CORDIC phasors have a mean squared
  magnitude about 2.3e-6 below 1.0 (mostly the rounding of the inverse gain, 318,375 against
  318,375.43, found with a Python copy of eu_cordic). The energy removed per atom comes out low
  by that share, so E ends high by about 2.3e-6 of ||y||^2. That is 4e-4 of T in the unit test
  at 25 dB and 2e-5 to 2.5e-4 of T at the top level, a hundredth of the input scatter. We left
  it, because it lies in eu_cordic and eu_omp_qr.

``omp_stop`` replays the recorded inputs of ``mode_change`` packet 0 (seed 1) and of
``cp_modes`` seed 3 (seed 2) on eu_omp with eu_fft. Every E/T must lie within 5e-3 of the
double-precision reference on the same inputs while the atoms agree, and the design must stop
where the reference does unless the reference's E/T lies within 5e-3 of 1. Atoms, gains and H
are held to the limits of the other estimator tests. Both seeds pass, with the E/T of the design
at most 4.3e-4 and 1.6e-3 from the reference, the figures of the top-level runs. With the
threshold of the design raised by 0.38% (23'd41943 added to the mantissa of eta P in eu_omp, on
a copy of the tree) both seeds fail at the first step of every channel block.

Stage trace
~~~~~~~~~~~

The shared bench built with ``-D STAGE_TRACE`` also writes the ring to ``ring.hex``.
``dv/model/stagetrace.py`` runs the reference receiver on the run's ADC samples and compares the
front end of one packet stage by stage: the ring against the model's baseband, the resampled
blocks in scratch against the model's resampler on the device's ring and job times, and Y and
the pilot array against the model's CFO rotation and FFT, each as an error share of the signal
after the best complex gain. Without a pinned capture start, the model's DDC runs again from the
ADC frame that puts it on the ring's decimation grid. Hybrid runs of the model, each with one
input taken from the device (its ring, its job times or its CFO offset), split the pilot
difference by stage, and the OMP is run on the pilots of every variant. Only the last two blocks of a packet are still in scratch,
and a folder holds the last seed that ran in it::

    python3 dv/run_tests.py -D STAGE_TRACE cp_modes
    python3 dv/model/stagetrace.py RUN_FOLDER

On ``cp_modes`` seed 1 the stage trace split the pilot difference of 0.0090% of P·σ² (0.0067%
to 0.0145% over the 16 channel blocks) as follows. The ring lies within 3.3e-7 to 4.4e-7 of the
model's baseband and the resampled blocks within 4.5e-7 of the model's resampler on the device's
ring, the 16-bit rounding level at a baseband of -33 dBFS. The CFO offsets were the same. The
largest part was the job's start, 1.33e-6 of the signal and 0.0064% of P·σ² on the pilots,
because the device rounds t_pre to 1/256 sample as the specification's job record says and the
model did not. With only that rounding in the model, its failing pair (block 0, channel 5, two
atoms ranked 0.9989 apart) picks the device's atom and its excess falls from +1.46 dB to 0.00 dB.
The model now rounds t_pre and t_post to 1/256, and the results after that change are in the
known issues. The remaining difference still decides near ties within about 1e-3 of E/T.

Weak points
~~~~~~~~~~~

- ``mode_change`` and ``cp_modes`` were traced through OMP, and ``cp_modes`` stage by stage.
  ``ring_wrap``, ``post_missing``, ``ring_error`` and ``claim_edge_down`` were not traced.
- On ``dop_scale`` seed 2 the pilots differ by about 2.9% of P·σ², from a scale 8.0e-6 from the
  model's and a t_pre 0.037 frames away after the pass kept the coarse ratio, not from the front
  end's arithmetic (0.03%).

Doppler scale trials
--------------------

The target is a scale estimate within 2e-5 of the plant's scale in 95% of trials, for packets of
0.5 s at 5 dB SNR per hydrophone, across the test plan's sweep. The detector alone gives only the
coarse estimate, so the trials run the floating-point form of the whole specified method: the
detector's peak rules on the hydrophone sum, the sequencer's sweep-bias correction and the
refinement pass on every hydrophone. The figures below are for the reference model, and the
trials on the RTL with the refinement pass follow them. The CI test ``doppler_trials`` runs the
test plan's points on the RTL streaming and refinement path (see "Trials on the RTL with the
refinement pass"). ``doppler_coarse``, in ``make regress``, runs the detector and the sequencer alone in RTL
on 12 trials, so it measures the coarse scale only, and reports the floating-point refinement of
the same trials beside it.

Mode and references
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - B, OSR, fb
     - 4 kHz, 2, 8 kS/s (R = 24)
   * - fc
     - 140 kHz (fc/B = 35, the largest of the sweep) and 10 kHz
   * - N, Lg, Lpc, nblk
     - 256, 64, 8, 3 (ZP)
   * - packet
     - 4,000 samples at fb, exactly 0.5 s
   * - preamble and postamble
     - the same hyperbolic sweep of 512 samples (64 ms) over 3,150 Hz (0.39 fb), 8-bit
   * - gaps
     - 528 samples after the preamble and before the postamble
   * - L_nom, d0
     - 3,488 and 1,040
   * - det_theta, det_hold, post_margin
     - 0.08, 128, 80
   * - sweep_delay
     - 23,011.56 samples per unit scale at 140 kHz (raw 5,890,958), 1,881.40 at 10 kHz (raw 481,638)
   * - W_r
     - 160

The references are hyperbolic sweeps. The passband period of the sweep falls linearly with time
from 1/(fc - Bs/2) to 1/(fc + Bs/2) over the L samples, so a dilation moves the sweep in time and
changes nothing else. The baseband reference is ::

   r(n) = exp(j2π (-ln(1 - κ f_L t) / κ - fc t)),   t = n / fb,   f_L = fc - Bs/2,   f_H = fc + Bs/2
   κ = (1/f_L - 1/f_H)·fb / L

quantized to 8 bits with the largest component at 127 (``refine.hfm_reference``). For such a
sweep the peak shift per unit scale follows from the reference alone, and the host programs ::

   sweep_delay = L·f_H / (f_H - f_L)

A linear chirp gains a quadratic phase error under dilation that grows with its length, which
the hyperbolic sweep avoids. At 140 kHz the carrier Doppler still moves the received sweep by
1,400 Hz against its reference in the detector, and only 55% of the band overlaps. The refinement pass removes the carrier Doppler before
it correlates, so there the whole sweep overlaps.

We kept 512 samples after trying 256 and 1,024 (see "Tries"). A frequency offset f moves a
sweep's peak by f·L/Bs samples, so the fading of the paths moves the peaks in proportion to L,
while the noise on each peak falls with the square root of L. At 5 dB per hydrophone with eight
hydrophones the two are close at 512 samples. Sweeps of 1,024 samples were worse at every point,
also because the references then take more of the 0.5 s packet and L_nom shrinks to 2,976. Sweeps
of 256 samples did better in the two-path case (0.83 against 0.585), but they let a noise crossing
through the threshold of 0.08 (one packet of 1,200 lost) and left three more multipath trials
just outside 2e-5, so they need a higher threshold that has not been run yet. Every sweep must keep the gap rule of the packet
format. At 512 samples the peak moves by 230 samples at 1%, inside the 528-sample gaps.

Plant
~~~~~

The plant is that of the earlier trials. Each path reads the transmitter's baseband at
(t - τ)/(1 + a) with a 48-tap Kaiser sinc and turns it by the carrier, fading is a sum of
sinusoids drawn separately for every path and hydrophone, and noise follows the ambient power law
inside the DDC passband at 5 dB below the mean packet power on each hydrophone. Samples are scaled
to 3,000 LSB rms and rounded to 16 bits.

- Multipath: a direct path with fading depth 0.1 and a spread of 0.2 to 1 Hz, and two or three
  surface paths 1 to 8 ms later, of amplitude 0.2 to 0.5, depth 0.5 and spread 1 to 3 Hz.
- Two paths: two paths of equal power 2 ms (16 samples) apart, each fully faded (depth 1, spread 1
  to 3 Hz), the case of the design review. The scale is drawn uniformly in [-1%, 1%], with a tenth
  of the trials at each of -1%, 0 and +1%.

Method
~~~~~~

For every trial the model forms:

- spec: the coarse estimate by the specified detector rules (hydrophone sum shifted right by 3,
  first crossing and hold window, postamble window, same-path rule, 8-tap fine timing);
- ideal: the same integer peaks with an 81-tap Kaiser-sinc interpolator, which separates the fine
  timing from the signal;
- refined: the refinement pass of the specification on top of spec, from the sweep-corrected
  coarse times, with the model's resampler and the mode's prototype;
- refined ideal: the refinement with the 81-tap interpolator on the summed fine power in place of
  the 8-tap grid.

The path each end was taken on is the path whose arrival lies nearest the peak, with the true
sweep bias removed, so a split is counted when the two ends sit on different paths.

``make doppler`` runs ``dv/model/doppler_trials.py``, 200 trials at each of a = -1%, 0 and +1%
for both carriers and 200 two-path trials, on three processes. It writes
``build/doppler/model_summary.txt`` and ``model_trials.json``. ``--design`` runs the earlier
harness of the detector and the sequencer in RTL instead, and ``--diagnose N`` runs N trials at
a = ±1% for each plant variant.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Point
     - Trials
     - Spec
     - Ideal
     - Refined
     - Refined ideal
     - Refined p95 of \|error\|
     - Refined largest \|error\|
   * - 140 kHz, a = -1%
     - 200
     - 0.405
     - 0.385
     - 1.000
     - 1.000
     - 1.1e-05
     - 1.7e-05
   * - 140 kHz, a = 0
     - 200
     - 1.000
     - 1.000
     - 1.000
     - 1.000
     - 1.1e-05
     - 1.8e-05
   * - 140 kHz, a = +1%
     - 200
     - 0.405
     - 0.365
     - 1.000
     - 1.000
     - 1.2e-05
     - 1.8e-05
   * - 10 kHz, a = -1%
     - 200
     - 0.990
     - 0.990
     - 1.000
     - 1.000
     - 1.1e-05
     - 1.6e-05
   * - 10 kHz, a = 0
     - 200
     - 1.000
     - 0.995
     - 1.000
     - 1.000
     - 1.1e-05
     - 1.9e-05
   * - 10 kHz, a = +1%
     - 200
     - 0.990
     - 0.990
     - 1.000
     - 1.000
     - 1.3e-05
     - 1.9e-05
   * - 140 kHz, two paths
     - 200
     - 0.110
     - 0.120
     - 0.585
     - 0.570
     - 7.8e-05
     - 7.9e-05
   * - 140 kHz, all three
     - 600
     - 0.603
     - 0.583
     - 1.000
     - 1.000
     - 1.1e-05
     - 1.8e-05
   * - 10 kHz, all three
     - 600
     - 0.993
     - 0.992
     - 1.000
     - 1.000
     - 1.2e-05
     - 1.9e-05

The figures are fractions of trials within 2e-5, from ``make doppler`` on seed 7 (32 minutes on
three processes of the shared machine). The refined estimate meets the target at every point of
the sweep, in all 1,200 multipath trials, with a 95th percentile of 1.1e-5 to 1.3e-5 and a
largest error of 1.9e-5. The coarse estimate alone gets 0.405 at 140 kHz and a = ±1%. The ideal
interpolator does no better than the specified 8-tap grid in either pass, so the fine timing is not
the limit. The refined preamble time lies within 0.46 sample of the true start at 140 kHz
(standard deviation 0.15) and within 0.15 sample at 10 kHz.

``doppler_coarse`` (``make regress``, 12 trials at 140 kHz on seed 1, the detector and the sequencer in RTL)
gives 9 of 12 for the RTL coarse estimate, the same 9 as the floating-point coarse estimate (the
two agree within 2.8e-6), and 12 of 12 for the floating-point refinement of the same trials. It
has no refinement pass, so it stays a known issue. The target is checked on the RTL by
``doppler_trials``.

Two-path case
~~~~~~~~~~~~~

In 200 trials with two equal, fully faded paths 2 ms apart, 9 packets were not detected, because
both paths faded at once at the preamble and the hydrophone sum fell under the threshold. Of the
191 detected packets, the coarse peaks sat on different paths at the two ends in 69 (36%). The
refined estimate took both ends on one path in all 191, and 117 of them (0.585 of all 200 trials)
are within 2e-5. The rest miss by up to 7.9e-5 (p95 5.0e-5) because the fading of each path moves
both sweep peaks (see "Tries", two paths without fading). Aligning power profiles instead of
amplitudes left 6 of 191 split.

Tries
~~~~~

Each try below is a run of ``doppler_trials.py`` with the options shown, seed 7.

.. list-table::
   :header-rows: 1

   * - Try
     - Options
     - Result
   * - 512-sample sweeps, alignment on power profiles
     - ``--ref-len 512 --points fc140k_two_path --refine-options '{"compress": "power"}'``
     - two paths: refined 0.575 of 200, 6 of 191 detected trials split at the two ends
   * - 512-sample sweeps, alignment on amplitude profiles, every point (the final method)
     - none (``make doppler``)
     - every multipath point 200 of 200 (refined p95 1.1e-5 to 1.3e-5, largest 1.9e-5); coarse
       0.405, 1.000 and 0.405 at 140 kHz; two paths: refined 0.585, no split, 69 coarse splits,
       9 packets not detected
   * - 1,024-sample sweeps, one block (L_nom 2,976)
     - ``--ref-len 1024 --nblk 1 --points fc140k_a+1,fc10k_a+1,fc140k_two_path --trials 100 --two-path 100``
     - 0.99 at 140 kHz +1%, 0.98 at 10 kHz +1% (largest 2.2e-5 and 2.5e-5); two paths 0.28,
       16 packets not detected
   * - 256-sample sweeps, same points
     - ``--ref-len 256 --points fc140k_a+1,fc10k_a+1,fc140k_two_path --trials 100 --two-path 100``
     - 1.00 at 140 kHz +1% and at 10 kHz +1% (largest 1.7e-5 and 1.5e-5); two paths 0.80,
       2 packets not detected
   * - 256-sample sweeps, every point
     - ``--ref-len 256``
     - 0.995, 1.000 and 0.990 at 140 kHz, 0.995, 1.000 and 1.000 at 10 kHz (p95 1.1e-5 to 1.4e-5);
       one 10 kHz packet lost to a noise crossing at 0.095 against the threshold of 0.08, three
       trials at 2.03e-5 to 2.20e-5; two paths 0.830, no split, 5 packets not detected
   * - 256-sample sweeps, two paths without fading
     - ``--ref-len 256 --points fc140k_two_path_steady --two-path 100``
     - refined 100 of 100 (largest 1.8e-5), coarse 0.69, no split

The first try is the method as first written, with the profiles aligned as powers like the
detector's same-path rule. Amplitudes removed the six splits at no cost elsewhere. Going from 512
to 1,024 samples made every point worse. Going to 256 samples helped the two-path case most, but
the detector threshold of the test plan is then too low for the shorter reference (the noise
metric of a 256-sample correlation is about twice that of a 512-sample one), so we kept 512. The
last try shows that the two-path misses come from fading and not from the path choice. A fully
faded path turns by up to its spread of 1 to 3 Hz, which moves a 512-sample sweep's peak by up to
0.5 sample at each end.

Weaknesses
~~~~~~~~~~

- The figures are for the floating-point model. Profiles, alignment scores and the fine grid are
  floating point there, and the RTL will round them. The trials must be repeated on the RTL harness
  (detector, ring writer, memory model, eu_job_seq, resampler and eu_dop_refine) once it exists.
- The plant is at baseband after an ideal mix. The passband cross-check of the earlier trials was
  not repeated with the refinement.
- The plant's hydrophones are 0.2 µs apart and share the path gains, so at 10 kHz their carrier
  phases nearly agree and the coarse estimate already has array gain there.
- The spans are centred with the coarse scale, so a coarse split moves both spans (see the window
  rule). W_r = 160 covers splits up to about 38 samples with these references. Wider splits rely
  on the detector's same-path rule.
- The trials use only B = 4 kHz at OSR 2, the hardest point for the scale. Other bandwidths of the
  sweep have not been run with the refinement.

Trials on the RTL with the refinement pass
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The test ``doppler_refine`` runs the Doppler scale trials through the streaming half and the
refinement pass in RTL. Baseband frames from the model's plant are injected at the capture
output and go both to the detector and to the ring writer. The ring lives in the memory port
model, and the refinement pass reads its spans back through the resampler. We check the job
record that the sequencer recomputes from the refined times against the plant's scale and
against the floating-point refinement of the same trials. The CI test ``doppler_trials`` runs
the same testbench on the points of the test plan, and ``doppler_coarse`` measures the coarse
estimate alone.

Testbench
^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Unit
     - Connection
   * - ``eu_detector``
     - baseband frames, reference tables, reference read port to ``eu_dop_refine``
   * - ``eu_ring_wr``
     - baseband frames, memory port 0, commit pointer to the sequencer and the resampler,
       protection from the sequencer
   * - ``eu_job_seq``
     - detector events, ring drop and error, refinement request and answer, descriptors and
       completions from the testbench
   * - ``eu_resampler``
     - span requests of the pass, memory ports 1 (read) and 2 (write), block command port tied
       off
   * - ``eu_dop_refine``
     - the head job on ``job_o``, start and answer with the sequencer, abort from ``job_abort_o``
   * - ``eu_tb_mem_port``
     - three ports, random latency of 2 to 24 cycles and 70% ready

The block stages are stubbed as in ``doppler_coarse``. Each stub takes one block command at a
time and answers it after 2 to 8 cycles, so every job completes and releases its claim. The
resampler's own block command port stays idle, because the stub stands in for it on the
sequencer side.

The mode is that of the Doppler trials (hyperbolic sweeps of 512 samples, L_nom 3,488, nblk 3,
64 resampler taps). The testbench sets the fields below on ``mode_i`` directly.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``refine_enable``, ``refine_win``
     - 1, 160
   * - ``ring_base``, ``ring_log2``
     - 0x00_4000_0000, 14 (16,384 frames, so the ring wraps in every run)
   * - ``rs_bank``
     - 0, prototype words from ``regmap.proto_words``
   * - ``det_mask``, ``hydro_mask``
     - all eight channels
   * - ``job_watchdog``
     - 0 (off)

Frames are injected at one every 136 cycles, the pace that ``doppler_coarse`` uses for the
detector's correlator. ``gen.py`` builds the stream with ``doppler_trials.build_case``, which also
stores the model's coarse and refined estimates of every trial in ``truth.json``.

Checks
^^^^^^

The testbench logs the job record when the pass takes the request (coarse values), the answer
of the pass with its cycle count, and the record that goes with the first block command
(refined values). It fails the run on an abort, a no-peak answer, a span AXI error, a ring drop,
a scratch write or block done from the resampler, a block command offered while the pass is busy,
a pass still busy at the end, or counts of passes, answers, first blocks and good completions
that differ. ``check.py`` then compares every trial as follows.

.. list-table::
   :header-rows: 1

   * - Check
     - Bound
     - Reason
   * - refined scale against the plant
     - 2e-5
     - the target
   * - refined scale against the model's refined scale
     - 4e-6
     - the two passes start from coarse times up to 0.03 sample apart and each end is kept to
       1/256 sample
   * - refined t_pre and rs_start against the model's
     - 0.1 sample
     - a slip in the residual sweep correction moves both by sweep_delay·(a' - a), 0.23 sample
       for 1e-5 at 140 kHz
   * - refined t_pre against the nearest path arrival
     - 1 sample
     - the model stays within 0.46 sample
   * - pass status, one job per trial, completion carrying the refined ratio
     - exact
     -

The model's expected values come from its own coarse pass, never from the design's. As a
diagnosis only, ``check.py`` also prints the model refinement started from the design's coarse
record (column "stage"). It was within 1.2e-6 of the design on every trial we ran.

Results
^^^^^^^

``make regress``, 4 trials at 140 kHz on seed 1:

.. list-table::
   :header-rows: 1

   * - Trial
     - Scale
     - Coarse error
     - Refined error
     - Model refined error
     - Design minus model
     - t_pre error (sample)
     - Pass cycles
   * - 0
     - +0.000236
     - -1.3e-6
     - +9.9e-7
     - +1.1e-6
     - -8.5e-8
     - -0.012
     - 629,534
   * - 1
     - -0.010000
     - +9.3e-6
     - +3.1e-7
     - +1.1e-6
     - -7.6e-7
     - 0.000
     - 629,576
   * - 2
     - 0
     - -1.1e-6
     - -1.1e-6
     - -1.2e-6
     - +6.0e-8
     - +0.012
     - 629,515
   * - 3
     - +0.010000
     - +1.6e-5
     - +6.4e-6
     - +6.7e-6
     - -2.7e-7
     - -0.164
     - 629,543

All four are within 2e-5 in the design and in the model, and the design stays within 7.6e-7 of
the model. Three runs took 129 s, 200 s and 246 s on the loaded machine. The stimulus takes
about 17 s, the simulation 53 to 78 s and the check 4 s, and the rest is the build.

Longer runs with ``sweep.py`` (10 trials a simulation, two simulations at a time):

.. list-table::
   :header-rows: 1

   * - Point
     - Trials
     - Within 2e-5, design
     - Within 2e-5, model
     - p95 of \|error\|
     - Largest \|error\|
     - Largest design minus model
     - Pass cycles
   * - 140 kHz, multipath, seed 11
     - 20
     - 1.000
     - 1.000
     - 7.0e-6
     - 1.2e-5
     - 1.3e-6
     - 629,477 to 629,594
   * - 10 kHz, multipath, seed 11
     - 20
     - 1.000
     - 1.000
     - 1.6e-5
     - 1.7e-5
     - 9.7e-7
     - up to 629,611
   * - 140 kHz, two paths, seed 11
     - 20 (19 detected)
     - 13 of 20
     - 13 of 20
     - 5.1e-5
     - 6.4e-5
     - 1.4e-6
     - up to 629,592

   * - 140 kHz, multipath, seed 12
     - 40
     - 1.000
     - 1.000
     - 1.2e-5
     - 1.4e-5
     - 1.7e-6
     - 629,493 to 629,599

Over the 80 multipath trials the design is within 2e-5 on every one, as is the model, and the
largest difference between the two is 1.7e-6, about 0.006 sample over L_nom.

In the two-path runs the design misses on exactly the trials on which the model misses, and by
the same amount, because the fading of each path moves both sweep peaks (see "Two-path case").
One packet was not detected by either. 13 of the 19 refined jobs took the later path, 2 ms
(16 samples) after the first, at both ends, which is a correct choice with equal paths. The
design's refined t_pre and rs_start stayed within 0.043 sample of the model's in every run.

The pass takes 629.5 k cycles (1.9 ms at 333 MHz) at W_r = 160, L = 512 and 64 taps, with a
spread of about 130 cycles from the memory latency. This is above the 0.5 M cycles that the
refinement unit's notes give as their rough figure for this mode, and within the 0.65 M of the
Doppler notes.

Trials of the test plan in CI
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``doppler_trials`` builds the ``doppler_refine`` testbench from the same RTL files and runs the
points of the test plan on it: fc 140 kHz (seed 1) and 10 kHz (seed 2) at B 4 kHz and OSR 2,
0.5 s packets, the multipath plant at 5 dB per hydrophone, and a = -1%, 0 and +1% in a random
order, ``TRIALS_PER_SCALE`` trials at each. ``gen.py`` calls the generator of ``doppler_refine``
with that list in place of its drawn scales, so the stream, the tables and the expected values
come from ``doppler_trials.build_case`` in both tests.

``check.py`` keeps every check of ``doppler_refine`` except the bound of each trial against the
plant, which becomes the target itself. At every point, a carrier and a scale, at least 95% of the
trials must be within 2e-5 of the plant, which with one or two trials means all of them. A trial
without a refined job counts as a miss.

With the pass on the MAC lanes a trial took about 17 s on the shared machine (15 s of simulation,
2 s of stimulus and check). With the pass on eu_fft the testbench simulates about 2.7 times
slower, 43 to 45 s a trial, so CI runs one trial a point, six in all, in about 5 minutes plus the
build (80 s). The table gives both runs. Each pair of columns is one run of both seeds.

.. list-table::
   :header-rows: 1

   * - Point
     - MAC lanes, 2 a point: within 2e-5
     - Largest \|error\|
     - eu_fft, 1 a point (CI): within 2e-5
     - \|error\|
   * - 140 kHz, -1%
     - 2 of 2
     - 2.6e-6
     - 1 of 1
     - 3.1e-7
   * - 140 kHz, 0
     - 2 of 2
     - 6.7e-6
     - 1 of 1
     - 1.1e-6
   * - 140 kHz, +1%
     - 2 of 2
     - 4.2e-6
     - 1 of 1
     - 4.8e-6
   * - 10 kHz, -1%
     - 2 of 2
     - 1.9e-6
     - 1 of 1
     - 5.3e-6
   * - 10 kHz, 0
     - 2 of 2
     - 1.1e-6
     - 1 of 1
     - 7.8e-6
   * - 10 kHz, +1%
     - 2 of 2
     - 7.0e-6
     - 1 of 1
     - 5.9e-6

The design stayed within 1.7e-6 of the model's refinement in every run. The pass took 629,527
to 629,593 cycles on the MAC lanes and 414,484 to 414,559 on eu_fft. The eu_fft design was also
run with two trials a point and gave the same refined errors as the MAC lanes, to the two
digits printed, on all twelve trials. Its figures come from a tree in which that design was still being changed.

Long run
^^^^^^^^

``make doppler-refine`` runs ``dv/unit/doppler_refine/sweep.py``, which builds the bench once into ``build/doppler_refine`` and runs
the multipath points at 140 kHz and 10 kHz and the two-path point, 40 trials each by default, in
simulations of 10 trials on two processes. It writes ``summary.txt`` and ``trials.json`` there.
``--simulator`` reuses a binary, ``--rescore`` checks existing simulations again, and
``--points``, ``--trials``, ``--per-run`` and ``--seed`` select the run. A run of 120 trials
takes about 25 minutes on the shared machine. The two-path point is expected to miss as the
model does, so the script returns non-zero whenever it is included.

Weak points
^^^^^^^^^^^

- The capture chain is bypassed, so the DDC and the capture-enable phase are not part of these
  trials. The top-level tests with the pass (``dop_scale``, ``refine_*``, ``faded_direct``,
  ``held_wrap``) use short packets, and 0.5 s packets run only in ``make top-doppler``.
- The memory port model stands in for ``eu_axi_mgr``, so the span reads never compete with the
  block stages, the DMA or a slow ring writer for the AXI port.
- The block stages are stubs and the resampler's block pass is not run, so rs_start and the
  carrier steps are checked only as numbers in the record, not through resampled blocks.
- Channel health is tied to zero, so every trial refines on all eight channels. The channel
  mask of the pass is covered by the unit tests of eu_dop_refine only.
- Packets are 1,100 frames apart, so a second packet never waits in the queue while the pass
  runs, and neither an abort nor the job watchdog is exercised here.
- ``doppler_refine`` (in ``make regress``) has 4 trials at one carrier, and in CI ``doppler_trials``
  runs one trial at each of the three points at fc 140 kHz, so the 95% rule is not measured as a
  fraction there. The two-path case is in
  the long run only.
- The bound against the model (4e-6) is a little over twice the largest difference seen
  (1.7e-6), so a design error of a few 1/256 sample at one end would still pass.

Refinement unit tests
---------------------

The dr_* tests drive eu_dop_refine alone, with the real eu_fft on its transform port (port B
idle) and a scratch memory model with random latency and ready on its two memory ports. The bench
plays the resampler and the detector's reference port. A span request with ``to_scratch`` set is
answered by writing the span's samples into the memory model at the request's base and stride,
and every scratch read and write of the pass must stay inside the area that the interface
specification's scratch layout gives the mode. gen.py builds span samples of eight hydrophones with the model's HFM or
random-phase references, two paths, fading between the ends and noise, and runs
``refine.refine_profile`` on the same integer samples. The bench serves every span request from
those samples and checks that the request is a whole number of steps into one of the two spans,
stays inside it and carries the job's step, carrier step and mask. The reference port is ready at
random (25% to 60% of cycles) and answers two cycles later. The points come with random gaps.
check.py compares the design with the model. ``dr_plateau`` instead reads its spans with the
model's resampler from a packet of the model's transmitter through a one-path plant.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Rule
   * - profiles
     - every entry of both within 2^-10 of the profile's largest entry, the rounding of the
       transforms (1e-3 + 2^-10 in ``dr_resampled``)
   * - alignment, chosen lags
     - equal, or a shift whose largest floored score under that profile bound reaches the least
       floored score of the model's shift (lags likewise), which no case needed
   * - fine grids
     - normalized to their maxima, within 1e-3
   * - fine offsets
     - within 1/256 sample
   * - refined times
     - exact value of t_c + (lag + u/256)·(1 + a) to within half a unit of 1/256 sample
   * - stopped passes
     - status, response at most 200 cycles after the abort or the last span's end, no span
       request after an abort, and a clean pass afterwards that meets every rule above

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
   * - ``dr_basic``
     - seed 1: one chunk (W_r 24, L 256); seed 2: two chunks, unequal reference lengths, banks
       swapped; seed 3: three chunks with a last chunk of five lags, four hydrophones,
       random-phase references, ratio below 1; seed 4: two paths 7 samples apart that swap by
       9 dB between the ends, where an alignment on powers takes the wrong path; seeds 6 and 7:
       a postamble path 50 lags after and 45 lags before the preamble path against an interval
       bound of 48 lags, the first answered RefineNoPeak with the coarse times after four span
       requests and the second refined
   * - ``dr_abort``
     - aborts in the preamble span, the postamble span, the preamble correlation, the preamble
       fine timing and the postamble snapshot, AXI errors on a span and on the preamble snapshot,
       and SLVERR on the spectrum writes and on the span reads of the scratch memory, and two
       aborts while the preamble snapshot request is offered (seed 13 has the span taken in
       the abort's own cycle), each followed by a clean pass
   * - ``dr_cycles``
     - W_r 1,024, L 4,096, eight hydrophones, one point per 128 cycles (64 taps); the pass must
       take at most 4.06 M cycles (the specification's cost formula plus 10%) and match the model
   * - ``dr_xcorr``
     - eu_dr_xcorr alone with the real eu_fft, memory and reference-port models with random
       ready and latency: (L, W) from (64, 4) to (4,096, 1,024), masks of one, eight and random
       channels, small sample amplitudes, slow power ready, aborts before the span is ready and
       in mid-stream, SLVERR on a read and on a write, an empty mask. Every power is compared with
       the exact integer correlation in NumPy within 2^-10 of the channel's largest power plus
       1e-3 of itself plus 1, and the lag, first and last order is checked
   * - ``dr_plateau``
     - one-block CP packets (N 512, OSR 2, Lpc 4, 128-sample references 3 samples from the block
       window), one path at 17 dB. Seeds 1 and 2 are Lg 118 at W_r 268 (the commit rule's least
       window) and 277 (a = +0.4%), seed 3 is Lg 118 at 277 (-0.4%), seed 4 is Lg 110 at 255
       (+0.4%) and seed 5 is Lg 122 at 291 (-0.4%). The block data beside each reference forms
       plateaus that, without the floor, win the alignment at a shift near -W inside the interval
       bound; gen.py refuses a seed where the rule without the floor would find the true peaks
   * - ``rs_span_scratch``
     - spans written to scratch (counts of 1 to 16,384, masks with gaps, 16 and 64 taps, random
       memory latency and ready, a read error, a write error, an abort) against the resampler
       model, and no write outside the span arrays of the masked channels
   * - ``dr_resampled``
     - the pass on the real resampler, which reads a ring of two arrivals per reference with the
       carrier Doppler put on from the memory model (W_r 20 and 70, 16 taps, eight and six
       hydrophones); the model reads the same ring with the resampler's positions, phases and
       prototype; profiles within 1e-3 of their peak, lags equal, fine offsets within 2/256
   * - ``doppler_wide_window``
     - the ``doppler_refine`` testbench with N 128 at OSR 4, one block, hyperbolic references of
       128 samples 8 samples from the block, one path at 30 dB and a = 0, -0.4% and +0.4%, with
       W_r 280, 300 and 220 (seeds 1 to 3). At the two wider windows both profiles hold wide plateaus
       of block data, which the alignment floor keeps out, and every trial refines. Each job must keep its exact coarse record where the
       model refuses the interval. Otherwise its scale must lie within the interval bound of the
       coarse scale, within 0.014 samples over L_nom of the model's and within 2e-5 of the plant.
       The coarse scale must be within 1e-4 of the plant
   * - ``doppler_plateau``
     - the ``doppler_refine`` testbench with N 512 CP at OSR 2, Lg 118, one block, hyperbolic
       references of 128 samples with the first block window 3 samples after the preamble, one
       path at ±0.4%, 17 dB (signal 8,500 and noise 1,200 LSB rms), W_r 268 (odd seeds, the
       commit rule's least window) and 277 (even). Each job must follow the model's pass on its
       own coarse record, within 0.014 samples over L_nom. A refined scale must be within 2e-4 of
       the plant, and a kept job keeps its exact coarse record. Seeds 1 to 4 run in CI (about 50 s)
       and 5 to 8 in ``make regress``. All eight pass, every refined scale within 1.1e-5 of the
       plant. On the RTL without the floor 10 of 16 trials completed OK with 1 + a between 0.807
       and 0.826
   * - ``rs_span``
     - three spans of 189 points at step 1 + a against the resampler model (seed 1); an abort in
       mid-span, then a fresh span (seed 2)
   * - ``rs_span_error``
     - a span whose reads meet SLVERR reports it, the spans around it are exact
   * - ``rs_span_abort_error``
     - a span whose reads meet SLVERR, then a span aborted before its setup ends (0, 3 and 7
       cycles after it is taken) that must issue no read and report no error, then a fresh
       span that must be exact
   * - ``det_*``
     - every detector case runs with random reads on the reference port, each checked against the
       tables, and its events must still match the model

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Quantity
     - Result
     - Measured by
   * - profile error against the model
     - at most 2.45e-5 of the peak (``dr_basic``), 1.04e-5 (``dr_cycles``)
     - ``dr_basic``, ``dr_cycles``
   * - powers by transforms against the exact correlation
     - at most 5.05e-4 of the channel's largest power, on a noise-only channel at Nf 8,192
     - ``dr_xcorr``
   * - alignment and lags
     - equal in every case
     - ``dr_basic``, ``dr_abort``, ``dr_cycles``, ``dr_resampled``
   * - fine offsets
     - equal to the model in every case
     - ``dr_basic``, ``dr_abort``, ``dr_cycles``, ``dr_resampled``
   * - profile error with the resampler in the loop
     - at most 2.1e-5 of the peak
     - ``dr_resampled``
   * - reference reads granted beside the busiest correlator case
     - 86% of offered reads, detector events unchanged
     - ``det_throughput``
   * - pass at W_r 1,024 and L 4,096
     - 3.66 M cycles (19.94 M with the profiles on MAC lanes)
     - ``dr_cycles``
   * - correlation of one span by transforms, Nf 8,192, eight channels
     - 246,948 cycles after the span is in scratch
     - ``dr_xcorr``
   * - span output against the resampler model
     - largest error 1.03 LSB, rms 0.35 LSB
     - ``rs_span``
   * - line and branch coverage of the refinement unit
     - 96.6% of 1,104 lines, 93.9% of 442 branches
     - every test with ``--coverage`` in ``make ci``, then ``dv/coverage/report.py``
   * - line and branch coverage of the resampler with spans
     - 98.2% of 488 lines, 95.7% of 185 branches
     - every test with ``--coverage`` in ``make ci``, then ``dv/coverage/report.py``

Sequencer tests of the pass
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A stub of the pass in the testbench answers each request after a random delay with the status
and times that the test plans, and shortens its work to a drain when it sees ``job_abort_o``.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - seq_refine
     - 60 random jobs a seed, two thirds refined: the coarse record and the record at the first
       block against exact rationals in check.py, including the residual sweep correction, the
       postamble span's last read in claim_end when the pass runs and the block reads' end when
       it is skipped, and a refined interval of exactly 256·L_nom giving a zero scale; no block before the answer; one request per job with the pass and none without;
       RefineNoPeak keeps the coarse record and pulses once; the completion reports the refined
       values
   * - seq_refine_stop
     - host abort while the pass runs and before it takes the request (the request still
       offered in the cycle of the abort and withdrawn in the next), watchdog during the pass,
       AXI error from the pass, abort while an AXI error answer is on its way, watchdog and abort
       during the recomputation; each ends with the expected status, no block, no claim and an
       idle pass, and the next job completes with every block
   * - seq_refine_overrun
     - a ring drop or a failed ring write in the frames that a running pass has still to read,
       and drops while a packet closes: the running job stops through the abort path and
       completes OVERRUN with no block, and a closing packet carries the drop into its job
   * - seq_capture_stop
     - CTRL.CAPTURE_EN cleared, with the capture's skip and next index driven, while a queued
       job or a running pass still needs frames past the burst the ring writer is filling: each
       completes CAPTURE_GAP with no block, its claim released, and a job whose frames were all
       captured runs on
   * - seq_capture_drain
     - stops with G at the exact claim end and around it, queued and during the pass, capture
       gaps with and without capture off, a quick resume with no skip, a skip in the last off
       cycle and in the resume cycle, a second queued job reaching the head after and before the
       resume, packets that close across a stop and open after one with the first read around
       G + 22, and stops in the cycle of a DetPreamble and of a push: each status, the claim
       release and the mark two cycles after the stop input
   * - seq_refine_claims
     - burst-aligned widened claim of open and queued packets against the claim formula, job
       start held until the committed pointer reaches the postamble span's last read at scale 1
       and 1.005, a refined block end past the coarse claim end kept as RefineNoPeak,
       the claim moving to the next widened claim at completion, and no widening without the
       pass
   * - regs_refine
     - the W_r commit rule at OSR·Lg + 32 and one below at OSR 2 and 4, at 1,024 and 1,025, the
       ring-fit limit and one frame over, the sweep term, the rule ignored while disabled,
       shadow and active read-back and the REFINE_NO_PEAK counter

Formal proofs
-------------

We prove with SymbiYosys the properties that random simulation reaches least reliably: ordering,
exclusive ownership, nothing lost or duplicated, and bounded waits. Each proof runs at a small size
on an unchanged RTL module, inside a harness in ``dv/formal`` that drives the ports from free inputs
and keeps the environment legal with a few assumptions or small client models. Yosys reads the RTL
and the harness with ``read_slang -D FORMAL``. The modules' own concurrent assertions are kept and
proved along with ours, except in the AXI manager and ring writer proofs (see below). Note that
``read_slang`` defines ``SYNTHESIS``, so assertions under ``ifndef SYNTHESIS`` (as in ``eu_blk_sched``
and ``eu_ring_wr``) are not part of a proof.

The FIFO and skid buffer proofs follow one symbolic word. The harness holds an arbitrary value and
allows it into the unit again only after it has left. A scoreboard records how many words are ahead
of it when it enters and counts them down on every pop. The word must appear at the output exactly
when that count reaches zero, and never at any other pop, which covers loss, duplication, corruption
and reordering of every word at once.

The ring writer proof reads the writer's protection check, issue queue and the burst at its AW
through the hierarchy. The AW properties bind every burst, whenever its claim appeared: no AW is
raised, and none is taken, while ``protect_valid_i`` is high for a burst whose last frame is at or
past protect_ptr + 2^ring_log2. The one exception is an AW that was already raised when the claim
appeared and has stayed raised since, because a raised AW must be held until it is taken. A
further property checks exactly that hold, so the exception cannot cover a withdrawn and raised
again AW.

The checker also keeps a copy of the issue queue in which every queued burst carries the burst
number that was compared with the limit and a flag, set when the burst was compared while a claim
was held and cleared in every entry in the first cycle without a claim. Six step properties on
this copy cover the first compare: the limit is taken from the pointer of the cycle before, a
flagged decision used a limit no higher than the held claim's, the result and the queued address
follow from the compared burst, and every flagged entry and the burst being fed stay below the
limit while the pointer grows. The AW properties need no step of their own and are proved with
these by k-induction (``smtbmc yices``, depth 4, four slots).

``python3 dv/formal/run_formal.py`` runs every proof and ends with ``N passed, N failed``. A proof
that errors, times out (600 s each) or ends undecided counts as failed. Work files go to
``build/formal``. An optional argument selects proofs by name.

Results
~~~~~~~

Run on the shared build machine under load, with the wall-clock time that the runner reports.
PDR (``abc pdr``) and k-induction proofs are unbounded. The BMC proof (``abc bmc3``) holds for the
stated number of cycles from reset.

.. list-table::
   :header-rows: 1

   * - Proof
     - Module and size
     - Properties
     - Engine
     - Depth
     - Time
     - Result
   * - ``fifo_flops_d4``
     - ``eu_fifo``, flops, Depth 4, Width 4
     - followed word on time and once, count, full, empty, count bound
     - PDR
     - unbounded
     - 12 s
     - pass
   * - ``fifo_flops_d3``
     - ``eu_fifo``, flops, Depth 3, Width 4
     - as above, pointers wrapping at a depth that is not a power of two
     - PDR
     - unbounded
     - 6 s
     - pass
   * - ``fifo_ram_d4``
     - ``eu_fifo``, RAM with output stage, Depth 4, Width 4
     - as above, plus the module's own ``ram_feeds_output``
     - PDR
     - unbounded
     - 9 s
     - pass
   * - ``rr_arb_n4``, ``rr_arb_n9``
     - ``eu_rr_arb``, N 4 and N 9
     - one-hot grant, grant only to a requester, a grant whenever any request, a held request loses at most N - 1 rounds
     - PDR
     - unbounded
     - 2 s each
     - pass
   * - ``skid``
     - ``eu_skid``, 4-bit data
     - followed word on time and once, valid and ready match occupancy (at most two words), output held while stalled
     - PDR
     - unbounded
     - 1 s
     - pass
   * - ``axi_mgr``
     - ``eu_axi_mgr``, all 10 ports, MemOutstanding 4, order FIFO depth 8, bursts of 1 to 4 beats
     - W beats in AW order, one owner per AW, AR, W, B and R, B and R only to a port with that transfer outstanding, at most 4 reads and 4 writes outstanding per port, ring writer first on AW
     - BMC
     - 15 cycles
     - 25 s
     - pass
   * - ``blk_sched``
     - ``eu_blk_sched``, jobs of 1 to 6 blocks
     - blocks issued in order and one at a time per stage, slot equals block parity, no block into an occupied X, Y, pilot or H slot, no stage before its inputs are done, slot credits of the X, Y, pilot and H arrays between 0 and 2 and at least 1 under an offered command
     - PDR
     - unbounded
     - 209 s
     - pass
   * - ``ring_wr``
     - ``eu_ring_wr``, four slots (MemOutstanding 2), rings of 2^7 to 2^20 frames
     - no AW raised or taken under a claim for a burst whose last frame is at or past protect_ptr + 2^ring_log2, for every burst but one whose AW was raised before the claim appeared, a raised AW held until taken, and the six steps
     - k-induction
     - unbounded
     - 30 s
     - pass

The whole run took 4 minutes 57 seconds at a load average of about 25. Without its credit
properties the ``blk_sched`` proof took 167 s at the same load. The W order property of the AXI
manager is stated at its memory ports: when the oldest granted write burst with beats left belongs
to port P, every W beat taken comes from P. The harness picks the followed burst freely at any AW
handshake.

Environment of each proof
~~~~~~~~~~~~~~~~~~~~~~~~~

- ``eu_fifo``: no push while full and no pop while empty, as the module's own assertions require.
  Flush is free.
- ``eu_skid``: an offered input word is held until taken. The sink is free.
- ``eu_rr_arb``: requests and ``advance_i`` are free.
- ``eu_axi_mgr``: every port runs a client that keeps the internal memory port rule. A client raises
  a request at will, holds it until taken, presents its W beats back to back once its AW is granted
  and keeps ``r_ready`` and ``b_ready`` high. Each port has one burst length, chosen freely.
  Addresses are zero. The AXI subordinate is free except that B and R carry the ID of an open burst
  and hold while stalled.
- ``eu_blk_sched``: each stage takes one command at a time and answers it after any delay, in order.
  ``clear_i`` is held low, so a proof covers a single job.
- ``eu_ring_wr``: frames come in index order from a free first index, at least two cycles apart.
  The ring size and base are free and held, within the register rules. AW and W ready and the B
  response are free, but a B comes only for a burst whose AW and last W beat have gone. The
  protection pointer and its valid flag are free, except that the pointer never moves back while
  the flag stays high, which is what the claims give. When the flag rises, the pointer may take any
  value.

Limits
~~~~~~

- The AXI manager proof is bounded at 15 cycles. PDR did not converge within 300 s on it. In 15
  cycles a port reaches its limit of four writes and the order FIFO fills.
- The manager's own assertions are removed from its proof with ``chformal``, because their wide
  past-value comparisons tripled the solver time. They still run in every simulation.
- The AXI side of the manager (AW ID equal to the port, W order on the bus) is not proved. The skid
  buffers that carry it are proved on their own.
- ``clear_i`` of the block scheduler is covered in simulation only.
- A claim that appears under an AW that is already raised cannot stop it. The writer reports
  such a burst lost when it reaches past the limit, and ``formal_sva_ring_wr`` checks that report,
  but the proof does not. A burst whose AW was taken before the claim appeared is written without
  a report.
- The design before the second compare at the AW fails the AW properties after 25 cycles (two
  slots, ``abc bmc3``, depth 32). In the trace a claim is released and rises again with pointer 0
  in the cycle of the AW of burst 133,664, in a ring of 2^19 frames.
- The AW address and the AW's burst against the burst in the copy of the issue queue, and the FIFO
  checks inside the writer, are left out of the ring writer proof with ``chformal``, because their
  induction needs the writer's slot order, which no step states. The step on the queued address is
  proved. A bounded run with the address property and the FIFO checks (two slots, ``abc bmc3``, 40
  cycles, before the queued-address step and the second compare were added) passed in 200 s, and
  both AW checks run in ``formal_sva_ring_wr``.
- The ring writer proof runs at four slots, because at the default eight the induction step had
  not finished when it was stopped after 700 s (the earlier proof, without the second compare,
  took 207 s there).

Simulation of the same properties
---------------------------------

Every proved property is also written as concurrent SVA (with implications and ``disable iff``) in
a checker module, ``eu_<unit>_props`` in ``dv/formal``. The proof reads the same module with
``FORMAL`` defined, which selects the single-expression form that Yosys accepts. Six unit tests
instantiate these checkers next to the design, with random legal stimulus and a reset under traffic:

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Minimum activity required
   * - ``formal_sva_fifo``
     - flop FIFO (Depth 5) and RAM FIFO (Depth 4), four followed values each, random rates and flushes
     - 100 followed words out of each FIFO
   * - ``formal_sva_skid``
     - random source and sink rates, four followed values
     - 500 followed words out
   * - ``formal_sva_rr_arb``
     - N 5, requests held until served at random
     - 10,000 rounds and a wait of exactly N - 1 rounds reached
   * - ``formal_sva_axi_mgr``
     - the proof clients on all ports, ``eu_tb_axi_mem`` as subordinate
     - 1,000 followed bursts, ports at their write limit, the ring writer holding back other ports
   * - ``formal_sva_blk_sched``
     - 60 jobs of 1 to 24 blocks, random stage delays and enable
     - every job finished, and every array once without a free slot
   * - ``formal_sva_ring_wr``
     - eight slots, a ring of 2^7 frames, frames at least two cycles apart, memory latency up to 60
       cycles, a pointer that creeps toward a lag behind the writer drawn anew now and then, claims
       that appear from 48 frames below to 24 above the oldest frame the ring holds, and a reset
       under traffic
     - 500 AWs under a claim, 20 of them within 8 frames of the limit, 20 claims, 50 drops and 10
       bursts voided at the AW. Every voided burst, and every burst past the limit whose AW was
       raised before its claim appeared, must be reported dropped within 20,000 cycles. Seeds 1 to 3
       reach 899 to 1,176 AWs under a claim, 402 to 582 close to the limit, 505 to 532 claims,
       3,259 to 3,496 drops and 28 to 33 voided bursts. Each seed has 3 to 6 AWs already raised
       when a claim appeared, two of them past its limit, and every owed drop is reported

Coverage
--------

We measure line and branch coverage of the shipped RTL with Verilator's own instrumentation, on
the normal test run. ``dv/run_tests.py --coverage`` adds ``--coverage-line --coverage-user`` to the
single Verilator build of each test, and every simulation of a test writes
``coverage_<seed>.dat`` into the test's build folder (``+verilator+coverage+file``). Nothing is
built twice, and the option does not change how a test passes or fails. Coverage runs get three
times the normal timeout, because instrumented builds of the whole design take much longer.
Verilator 5.052 has no separate branch option: its line coverage already places a point on each
arm of an ``if`` (the implicit ``else`` included), each ``case`` item and each arm of a ``?:``.

``dv/coverage/report.py`` then merges every coverage file with ``verilator_coverage --write`` and
keeps the points in the files of ``rtl/eu_uam_rx.f``, so the testbench in ``dv/`` and the macro
models in ``rtl/macros`` are left out. Points of one source line are summed over instances and
parameter sets. The figures are:

- line coverage, the source lines inside the statement spans of the points, a line being covered
  when a point that spans it has a count above zero;
- branch coverage, the ``if``, ``else``, ``case`` and ``?:`` arms, each counted once.

A unit is a folder under ``rtl/`` and passes when both figures reach 90%. The report fails a unit
with a file that contains procedural code but no points, and counts every simulation that left
no coverage file as one failure. It ends with ``N passed, N failed``. The merged database, the
list of every uncovered area (``uncovered.txt``) and, with ``--annotate``, annotated sources are
written to ``build/coverage_report``.

.. code-block:: sh

   python3 dv/run_tests.py --coverage -j 4
   python3 dv/coverage/report.py

The report also takes the build folder of another run (``--build-dir``), test name patterns as
``dv/run_tests.py`` does, to expect only the simulations of those tests, and ``--unit`` to score
only the named units. With ``--unit`` the exclusions of other units are not checked, and the
cover points are checked only when a top-level test is among those selected.

Continuous assignments carry no line points in Verilator, only their ``?:`` arms do, so logic
written as ``assign`` is measured through its conditional arms alone.

Results
~~~~~~~

The figures below come from the eight-job ``.ci/run`` of this release (see CI budget), whose tree
differed from the final one only in documents and the flow configuration. Top-level builds count the test plan's cover points (``dv/coverage/eu_cov_points.sv``, bound
into ``eu_uam_rx``), and the shared bench, which carries a ``coverage_lines`` marker, also counts
the lines and branches of ``rtl/top`` alone, because line coverage of the whole block in every
top-level build would take too long for CI.

=========  ===================  ===================  =====  ===  ======
Unit       Lines                Branches             Excl.  ret  Result
=========  ===================  ===================  =====  ===  ======
common     496/502 (98.8%)      185/189 (97.9%)      3      2    pass
regs       400/406 (98.5%)      107/113 (94.7%)      0      6    pass
axi        114/114 (100%)       35/37 (94.6%)        0      0    pass
dma        392/394 (99.5%)      174/177 (98.3%)      0      0    pass
capture    561/582 (96.4%)      387/410 (94.4%)      1      0    pass
ring       194/195 (99.5%)      85/86 (98.8%)        0      0    pass
detector   1198/1216 (98.5%)    550/566 (97.2%)      0      0    pass
jobseq     909/915 (99.3%)      310/317 (97.8%)      3      0    pass
resampler  528/537 (98.3%)      206/214 (96.3%)      0      0    pass
doprefine  1114/1158 (96.2%)    446/477 (93.5%)      0      2    pass
fft        1543/1557 (99.1%)    1203/1212 (99.3%)    24     1    pass
cfo        903/915 (98.7%)      382/392 (97.4%)      2      4    pass
omp        1245/1292 (96.4%)    490/518 (94.6%)      13     11   pass
combiner   670/690 (97.1%)      314/335 (93.7%)      4      19   pass
top        26/26 (100%)         9/9 (100%)           0      0    pass
total      10293/10499 (98.0%)  4883/5052 (96.7%)    50     45
=========  ===================  ===================  =====  ===  ======

The ``Excl.`` column counts excluded points. ``pkg`` holds only the shared package and is not
scored (see the limits below), and the packages of the units (``eu_ram_shape_pkg``,
``eu_regs_pkg``, ``eu_det_pkg``, ``eu_job_seq_pkg``, ``eu_dr_pkg``, ``eu_cfo_pkg``, ``eu_omp_pkg``,
``eu_omp_qr_pkg``) are not instrumented. All 292 simulations wrote a coverage file. The 30 cover
points and the 15 status and mode points of the report were all hit by the CI set, N 8,192 by
``n8192_osr2`` and OSR 4 and the scales of ±1% by ``scale_edges``.

The ``ret`` column counts missed arms whose statement is a ``return``. Verilator 5.052 never
increments such a point: a function whose ``case`` items each return a value shows every item at
zero, while the same function written with assignments counts correctly. We leave these arms in
the figures, so they are lower bounds, and the functions can be rewritten if the arms
matter.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds one rule a line, a file and a location followed by the
reason. A location is a line or range, a regular expression on the line text, ``function:name``
or ``SYNTHESIS`` (every ```ifndef SYNTHESIS`` region of the file). The report fails a rule that
matches no point, and a rule whose code ran, except for the assertion regions, because those are
meant to run.

.. list-table::
   :header-rows: 1

   * - Excluded
     - Reason
   * - macro shape functions of ``eu_ram_sp`` and ``eu_ram_1r1w``
     - constant functions that choose the macro tiling, evaluated only while elaborating, so no simulation cycle reaches them
   * - ``step_angle`` and ``inverse_gain`` in ``eu_cordic``
     - CORDIC constants computed in real arithmetic while elaborating
   * - state machine ``default`` arms in ``eu_ddc``, ``eu_cfo``, ``eu_cfo_spectrum``, ``eu_comb_weights``, ``eu_combiner``, ``eu_fft_agu``, ``eu_doppler_est`` and ``eu_job_seq`` (three)
     - each ``case`` lists every member of its state enum, so the default is reached only from an illegal encoding, which reset rules out
   * - ```ifndef SYNTHESIS`` regions of ``eu_omp``, ``eu_omp_qr`` and ``eu_combiner``
     - bookkeeping and immediate assertions that exist only for the checks and are not synthesized

Each state machine default was checked against its enum before it was listed. The defaults in
the other units have not been reviewed, so they still count as missed where they are.

Combiner
~~~~~~~~

In the run above the combiner missed 90% branch coverage, with 32 missed arms. 21 of them are
``return`` arms in the demapper and weight functions (``level_label``, ``level_used``,
``axis_bits``, ``scale_square`` and the LLR rounding), which ``comb_modes`` does run with 16-QAM
and 64-QAM. We added three tests on the combiner's unit bench for the other arms.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Result
   * - ``comb_abort_state``
     - abort in the first cycle of ``StInfo``, ``StWeights``, ``StFold``, ``StNorm``, ``StStats``
       and ``StWait``, and a command offered while abort is asserted. The bench raises abort on
       the falling edge at which it sees the state, and fails a block whose done comes without it.
       Each aborted job is followed by one that must be correct
     - pass, seeds 1 and 2
   * - ``comb_limits``
     - path counts of 64, 1,000 and 65,535 in the info word, channels whose noise variance is
       2^90 or 2^100 times the drawn one (``gen.py`` refuses a block whose changed channel is not
       more than 64 exponent steps from the block maximum), an infinite noise variance
       (exponent 255) on an active channel, and the LLR port ready in 10% of cycles, so the
       packer's output queue is full when the end marker comes
     - pass, seeds 1 and 2
   * - ``comb_low_noise``
     - an active channel with zero noise variance, and a single channel with a variance
       2^-100 times the drawn one
     - fails, see below

The checks take a path count above 63 as 63 in the statistics record, which is what
``eu_comb_fetch`` does. The specification does not state this clamp, and the interface gives
the field a whole byte. An infinite noise variance is expected as 0x7FFF in the noise field, the
largest signed 8.8 value, and its channel adds nothing to the model's sums.

We measured the unit on the combiner's tests alone, because no other test counts its lines:

.. code-block:: sh

   python3 dv/run_tests.py --coverage --build-dir BUILD -j 2 '^comb_'
   python3 dv/coverage/report.py --build-dir BUILD --unit combiner '^comb_'

It gives 650/670 lines (97.0%) and 295/317 branches (93.1%), so the unit passes. The 22 arms
still missed are the 21 ``return`` arms and the rounding overflow of ``float_to_fixed`` in
``eu_comb_pkg``, which needs an equalized symbol within 2^-15 of 512 constellation units. No
combiner arm is excluded beyond those in the table above.

``comb_low_noise`` fails. Once the LLR scale g den scale^2 reaches 2^30 (a float exponent above
156), every LLR of the bin is 0 where the specification saturates it to +-127. This happens with a
channel of zero noise, which the specification takes as 2^-127, and with any channel whose den
is as large, 482 of 482 LLRs of the two jobs. The ``saturate`` function of ``eu_comb_demap``
compares its shift, a signed ``int`` that is negative here, with the unsigned ``ProdWidth``, so
the comparison is unsigned and takes the zero return. The test is listed in
``dv/known_issues.txt``.

The top level has no figure, because none of its tests had finished.

The largest gaps in the units that pass:

.. list-table::
   :header-rows: 1

   * - Unit
     - Uncovered
   * - jobseq
     - the Doppler estimator's refusal of an interval outside the ratio range 1/2 to 2 (``eu_doppler_est`` ``StCheck``, 11 lines), a negative first offset, a detector event for a slot that is closing
   * - capture
     - 21 entries of the DDC sine table, which the tests' carrier phases never reach, a CIC ratio of 0 and a clip count at its ceiling
   * - cfo
     - ``cfo_refine`` or ``cfo_step`` of 0, ``cfo_count`` of 0, an empty channel mask, saturation of the spectrum terms, a zero hold power
   * - omp
     - abort in ``StLoad`` and ``StPrep``, and ten ``return`` arms of the MAC helpers
   * - detector
     - a preamble and postamble tracker finishing on the same peak with the preamble larger, the slot 1 timeout, a full event queue
   * - fft
     - ``clamp_log2n`` out of range and saturation in the butterfly
   * - resampler
     - output saturation in ``eu_rs_core``, one store arm in ``eu_rs_store``
   * - regs
     - the table depth function (six ``return`` arms) and the default arm of the mode update
   * - ring
     - a protection limit that arrives during ``CheckCompare``
   * - dma
     - a B error on the completion write-back and the completion state machine's default
   * - common
     - CORDIC output saturation, two leading-zero ``return`` arms

The full list, with line numbers, is written to ``build/coverage_report/uncovered.txt``.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are ``cover property`` statements in
``dv/coverage/eu_cov_points.sv``, bound into ``eu_uam_rx`` in every top-level coverage build. The
report counts a run only if ``dv/run_tests.py`` passed it (its ``verdicts.txt``), for lines and
branches as well as cover points, and lists the KNOWN and failed runs it leaves out. It fails a
point that no passed simulation hit, unless the point's label is listed in
``dv/known_issues.txt``, and a listed point that one hit. On a run of selected tests it still fails the points that those tests
do not reach.

Cost
~~~~

We built and ran seven tests twice, once plain and once with coverage, each into its own build
folder, and then ran one seed's simulation of each binary twice more, alternating the two. The
machine carried a load of 10 to 14 on eight cores from other runs, so single figures vary by
about 30%.

===========  ==================  ==================  ======================  ======================
Test         Build and run,      Build and run,      Simulation, plain       Simulation, coverage
             plain (s)           coverage (s)        (s, two runs)           (s, two runs)
===========  ==================  ==================  ======================  ======================
det_mode     156                 236                 75.1, 66.2              126.4, 72.9
omp_cycles   220                 510                 16.9, 13.8              24.2, 15.9
det_chirp    118                 271                 3.6, 3.7                6.6, 4.9
regs_rules   194                 285                 0.1, 0.1                0.1, 0.4
comb_modes   91                  100                 0.2, 0.1                0.2, 0.3
fft_snr      50                  109                 0.3, 0.7                0.8, 0.5
common_fifo  58                  51                  0.07, 0.07              0.08, 0.08
===========  ==================  ==================  ======================  ======================

Simulation slows by a factor of 1.3 to 1.6 on the three tests that simulate for more than a few
seconds (mean of the two runs, 1.1 to 1.4 on the faster run of each). Most tests are dominated by
the C++ compile, which grows more: the seven tests took 887 s plain and 1,562 s with coverage, a
factor of 1.8. Collecting coverage on the normal test run costs less than a second run of the
suite would, but it makes the test step slower, mostly in compiling the larger designs.

Limits
~~~~~~

- Data from a simulation that fails is still merged when the file was written. A simulation that
  ends in ``$fatal`` writes no file and counts as a failure.
- Packages (``eu_pkg``, ``eu_det_pkg``, ``eu_cfo_pkg``, ``eu_omp_pkg``) got no points, their
  functions being called from continuous assignments or constant expressions. They are listed and
  not scored. ``eu_comb_pkg`` functions, called from ``always`` blocks, are scored with the
  combiner.
- A rule written as a regular expression follows its line when the file changes, but it can
  start matching a new line. The check on excluded code that ran catches most such cases.

Synthesis and layout
--------------------

The receiver is taken through the stock OpenROAD flow on the ASAP7 PDK from one configuration
(syn/config.mk) and one constraint file (syn/constraint.sdc). The same pair serves the whole block
eu_uam_rx and any single unit, because the top is taken from DESIGN and every port that a unit may
lack is looked up with ``get_ports -quiet``. The RAM wrappers map every array above 4,096 bits onto
the platform's fakeram macros (one port) and fakeregfile macros (one read and one write port). The
macros are black boxes from their LEF and Liberty views, so the simulation models in rtl/macros
are never given to synthesis.

Running the flow
~~~~~~~~~~~~~~~~

``make synth`` synthesizes the whole block by parts and times the linked netlist. ``make pnr``
takes the units listed in PNR_UNITS (or the one named by DESIGN) through placement, clock tree and
detailed routing, one at a time, and fails when a unit has an unrouted net, a router DRC
violation or a negative setup or hold slack at either corner. After each unit it writes one line
into ``$FLOW_WORK/pnr_summary.txt`` with syn/pnr_summary.py, which reads the route timing report
and the flow's metrics of the detailed route. A missing report or a line it cannot parse makes
the script, and so ``make pnr``, fail with the name of the file.

.. code-block:: sh

   make synth
   make pnr PNR_UNITS="eu_ring_wr eu_axi_mgr"
   make synth CFG_SIZE=reduced FLOW_WORK=/path/to/work NUM_CORES=1
   make lint CFG_SIZE=reduced
   python3 syn/pnr_summary.py $FLOW_WORK eu_ring_wr

syn/run_flow.sh copies rtl/ and syn/ into the work folder before it starts, so that edits in the
tree cannot change the sources between stages. The flow then runs there, never inside the
repository.

=============  ======================  ====================================================
Variable       Default                 Meaning
=============  ======================  ====================================================
DESIGN         eu_uam_rx               Top module, the block or one unit
CFG_SIZE       full                    ``reduced`` builds the package's reduced configuration
FLOW_WORK      /tmp/eu_uam_rx_flow     Work folder, one subfolder per design
NUM_CORES      3                       Cores given to the flow
SYNTH_JOBS     2                       Units that ``make synth`` runs at once
PNR_UNITS      DESIGN, or eu_ring_wr   Units that ``make pnr`` lays out
=============  ======================  ====================================================

Every run leaves its timing summary in
``$FLOW_WORK/<design>/reports/asap7/<design>/base/synth_timing.rpt`` or ``route_timing.rpt``.

Reduced configuration
~~~~~~~~~~~~~~~~~~~~~

Units of more than about 40,000 cells do not route on this machine in reasonable time (about
30,000 cells route in an hour, and 60,000 cells take 18 GB), so the block is laid out at a reduced
size that changes only eu_cfg_t. ``CFG_SIZE=reduced`` defines EU_CFG_REDUCED, under which the
package gives EuCfgDefault its second value, for the lint targets and for every flow run alike.

=================  ==========  ==========  ==================================================
Field              Full        Reduced     Arrays and logic it sizes
=================  ==========  ==========  ==================================================
MaxPilotsLog2      11          9           OMP's pilot arrays, 512 pilots at most
RefineWinMax       1,024       512         the refinement unit's two profiles
MemOutstanding     4           2           bursts in flight per memory port
=================  ==========  ==========  ==================================================

Every other field keeps its full value. The range rules of eu_regs_check read the struct, so a
commit above a reduced maximum is refused, and every reset value of the mode registers lies
within the reduced maxima. RsTaps stays at 64, because the host loads the prototype table at 64
words a phase (the interface specification's layout) whatever the mode's tap count, and a reduced
value of 32 refused word 2,080 of that table. Three more fields could not be lowered without
changes to the units themselves:

- RefMaxLog2 stays at 12, because the detector's history of 4,096 samples is fixed in its own
  package and eu_det_corr stops elaboration for any other value.
- FftMaxLog2 stays at 13. The refinement pass takes a transform of L + 2 W_r - 1 points, 8,192
  for the longest references, and no range rule ties it to the largest transform. At 10,
  eu_combiner takes bits 12:0 of a map index of FftMaxLog2 + 1 bits and eu_dr_xcorr bits 11:0
  of a point index of the same width, which Verilator reports as selections out of range (at 12
  both are clean).
- MaxPaths stays at 32. It cannot go under 16, the reset value of S_MAX, and at 16
  eu_omp_qr_seq subtracts two 4-bit path indices into a 6-bit count, which Verilator reports as
  a width warning.

Flow settings
~~~~~~~~~~~~~

- The SystemVerilog is read by slang (``SYNTH_HDL_FRONTEND = slang``) and mapped with
  ``SYNTH_ARGS = -noabc`` and an empty ADDER_MAP_FILE. Synthesis keeps the hierarchy of modules
  above 1,000 gate equivalents.
- Timing is checked at two corners, WC (slow, 0.63 V, 100 C) and BC (fast, 0.77 V, 25 C).
  Synthesis maps against WC, and the repairs after placement look at both. Each corner's Liberty
  list also holds the macro views.
- All 18 macro shapes are listed in ADDITIONAL_LEFS and ADDITIONAL_LIBS, with a 2 um halo
  around each. The wrappers take only the shapes of 4,096 bits or more, so eu_ram_1r1w maps
  to fakeregfile_128x64 and fakeregfile_64x64, picked by footprint for each array shape.
- SYNTH_MEMORY_MAX_BITS is 33,792. The only arrays above 4,096 bits that reach synthesis are
  constant tables, which become gates because ASAP7 has no ROM macro: the FFT twiddle ROM (three
  copies of 1,024 x 33) and the DDC sine and cosine ROMs (512 x 17 each). Every RAM above
  4,096 bits goes through a wrapper.
- Recovery and removal checks are switched off in floorplanning and global placement, because
  the reset nets are not buffered until the resizer runs after placement. Only data pins are
  timed until then. Every later stage starts a new OpenROAD process with the checks on, and the
  route report stops if they are off and gives the worst recovery (WC) and removal (BC) slack.

Constraints
~~~~~~~~~~~

=============  ===========  ===============================================================
Clock          Period       Source
=============  ===========  ===============================================================
clk            3,000 ps     clk_i, core clock, also APB and AXI
tdm_bclk       40,690 ps    tdm_bclk_i, ADC bit clock, asynchronous to clk
=============  ===========  ===============================================================

==============================  ===========  ==========  =============  ======================
Ports                           Max delay    Min delay   Clock          Exception
==============================  ===========  ==========  =============  ======================
apb_req_i, apb_rsp_o            1,200 ps     150 ps      clk
axi_rsp_i, axi_req_o            1,200 ps     150 ps      clk
irq_o                           1,200 ps     150 ps      clk
a unit's own ports, alone       1,200 ps     150 ps      clk
tdm_fsync_i, tdm_data_i         12,207 ps    2,035 ps    tdm_bclk
rst_ni                          1,200 ps     150 ps      clk            false path to synchronizers
tdm_rst_ni                      12,207 ps    2,035 ps    tdm_bclk       false path to synchronizers
==============================  ===========  ==========  =============  ======================

The APB and AXI neighbours are assumed to be registered, so 40% of the period is given to each
side of a port. The AXI channels are one flattened bus in each direction, so they share one
figure. The two resets are asserted asynchronously and released through eu_rst_sync, whose flops
are timed from their own clock. Each reset port reaches only the reset pins of synchronizer flops
(every instance is named ``*rst_sync*``), so only paths into and through those pins are cut, and the
SDC stops if it finds none. Any other path from a reset port stays timed against the port's delays.

Every path between the two clocks ends in a synchronizer of two or three flops: the Gray-coded pointers of
eu_async_fifo in eu_capture, the capture's event toggles and the reset releases. The FIFO's words
are read only after the write pointer has passed its synchronizer. These paths are held to one
core period (``set_max_delay 3000 -ignore_clock_latency`` in both directions) rather than cut, so
that the pointer bits reach their synchronizers within one core cycle of each other, and hold
between the two clocks is cut.

Results
~~~~~~~

We ran on a shared machine with three cores for the flow and a load average between 9 and 14
from other jobs, so every run time below is longer than on an idle host.

Whole block
^^^^^^^^^^^

One Yosys run over the whole of eu_uam_rx did not finish in 48 minutes, so ``make synth`` now
synthesizes it by parts: every unit alone, two at a time, the top with the units as empty boxes,
and the linked netlists timed as one design. The README's synthesis table gives the figures of
the full size and of the reduced configuration.

Units
^^^^^

Every unit was synthesized alone (``DESIGN=<unit> NUM_CORES=2 bash syn/run_flow.sh synth``) and
timed at WC, data pins only, with ideal clocks and no wires, on a host with a load average of 15
to 27 on 8 cores. The ports carry 1,200 ps of external delay, so a path from one port to another
leaves 600 ps for the unit's own logic, and the last column is the worst slack between two flops
of the unit (``report_checks -from [all_registers] -to [all_registers]``). The README's synthesis
table gives the figures. Several units were changed by other work while they ran. eu_omp was run
with one channel, before the second channel's arrays were added (2 h 04 min of wall time, 40 min
of CPU in ABC), and eu_resampler with a change of the wrappers' tiling rule that is not in this
release.

Yosys spends 63 to 87% of its time in ABC in every unit. The large modules are arithmetic and
flop arrays:

- The coarse pass leaves 347 multiply cells. Yosys sums the partial products in rows of adders,
  and the flow maps every adder to a Kogge-Stone carry tree, so an 18 x 18 product with its
  registers comes out at 2,111 cells and takes 109 s to synthesize. eu_omp_mac (32 such
  products) reached ABC with 166,369 nodes.
- Thirteen CORDIC copies of 13,700 to 16,400 cells each are mapped separately, because slang
  keeps one module per instance.
- 117 kbit of arrays of up to 4,096 bits sit in flops at about five cells a bit, most of them in
  the CFO FIFOs, the DDC histories, the DMA buffers and the OMP write FIFO.

The remaining negative slack is on paths from an input port through logic with no register:
eu_omp (-1,390.6 ps from ``job_i`` to ``rd_req_o``, and -1,058.6 ps from ``job_i`` to the stop
threshold's multiplier), eu_cfo (-722.8 ps from ``job_i`` through the feed's address adder to
``rd_req_o``), eu_detector (-190.7 ps from ``mode_i``, which is a flop output in the block) and
eu_job_seq (-113.3 ps from ``commit_ptr_i`` to ``desc_take_o``). The combiner's worst path
(-393.1 ps, from the job's modulation into the demapper) was fixed by a registered copy of the
modulation, and the unit now meets timing with +193.6 ps.

Twiddle ROM
^^^^^^^^^^^

The earlier block run warned that bits 0 to 15 of ``word`` in each eu_fft_twiddle_rom copy have
no driver. The cause lay in the memory passes. The 1,025-entry case on an 11-bit address became
a ROM of 2,048 words, bit 16 of sin is zero in every entry, so the ROM was narrowed to 33 bits,
and ``memory_dff`` merged the sin output register into its read port only in part. The remaining
register cell still named ``word[15:0]``, which the ROM no longer drove. The netlist was correct:
the three ROM copies of the eu_fft netlist, simulated in Icarus with the ASAP7 cell models
against the RTL at all 1,025 addresses, gave no mismatch. ``make elab`` runs no memory pass, so
it never showed the warning.

``gen_twiddle_rom.py`` now writes a table of 1,024 entries on ``addr_i[9:0]`` with sin in 16
bits, so every word bit comes from the ROM, and address 1,024 (pi/4) is a registered select of
the constant 46,341. The eu_fft run has no warning, the new netlist matches the RTL at all 1,025
addresses, and the area is unchanged (3,740 cells a copy against 3,759). ``fft_snr``,
``fft_cycles``, ``fft_clients`` and ``fft_reset`` give bit-identical outputs before and after,
and ``e2e_qpsk`` and ``stats_snap`` pass with the new table.

Unit layout
^^^^^^^^^^^

Each run below is ``make pnr`` with ``NUM_CORES=4`` on a clone of d4f6682, one run at a time
except that eu_axi_mgr started while eu_ring_wr was in detailed routing, with the summary line of
syn/pnr_summary.py. The three units' RTL, the RAM models they use and syn/ are the same in the final
tree. The runs follow the change of eu_rst_sync, which drives its output from its last flop in
synthesis, and of the constraint file, whose reset false path now covers only paths into and
through the reset pins of the synchronizers. No ECO was made, because each unit was laid out
again. Slack is taken on parasitics extracted by OpenRCX after detailed routing, with propagated
clocks. Cells, area, utilization, macros and power are the flow's metrics after global routing.

=================  ============  ============  ============
Measure            eu_ring_wr    eu_axi_mgr    eu_regs
=================  ============  ============  ============
target use         40%           7%            40%
standard cells     16,652        19,059        46,105
area               2,529 um2     1,829 um2     10,610 um2
utilization        43.5%         10.2%         41.9%
macros             2             0             4
setup WNS, WC      +1,002.7 ps   +50.5 ps      +712.7 ps
setup TNS, WC      0 ps          0 ps          0 ps
hold WNS, BC       +8.1 ps       +37.3 ps      +36.4 ps
hold WNS, WC       +27.1 ps      +73.1 ps      +81.1 ps
setup WNS, BC      +1,442.4 ps   +342.1 ps     +1,248.2 ps
recovery, WC       +2,392.6 ps   +2,535.1 ps   +1,929.2 ps
removal, BC        +41.5 ps      +89.4 ps      +57.9 ps
routed nets        16,805        19,763        44,723
router DRC         0             0             0
power              12.1 mW       7.1 mW        7.5 mW
result             pass          pass          pass
=================  ============  ============  ============

The router needed three iterations on eu_ring_wr and four on eu_axi_mgr and eu_regs. The runs
took 38 minutes (eu_ring_wr, 24 of them in detailed routing, 6.2 GB at its peak), 48 minutes
(eu_axi_mgr, 27 in detailed routing, 11.5 GB) and 94 minutes (eu_regs, 55 in detailed routing,
14.9 GB), beside the tests and the block synthesis. The worst recovery and removal paths of every
report start at a unit's reset synchronizer flop. The reset check from X passes on the routed
netlists of all three (see Gate-level runs).

At the reduced size ten of the thirteen units stay above 40,000 cells (see the README's reduced
configuration table), so no unit of the reduced block was hardened and the block was not
assembled.

Not run
~~~~~~~

- Layout of every unit above 40,000 cells, at full or reduced size, and of the block from
  abstracts of its units (the flow's BLOCKS list).
- Synthesis of the linked block on the previous release's final RTL (0fd656b) (see above).
- The gate-level runs of the reduced block (see Gate-level runs).
- The flow's latch check on the block netlist. ``make elab`` covers latches on the RTL.

Gate-level runs
---------------

Two checks are made on netlists. The reset check starts a netlist from X in Icarus Verilog and
shows that it leaves reset with every control output known. The top-level test runs a short
packet through the netlist of the reduced block in Verilator and holds it to the reference model
and to the RTL run. Both are outside CI. ``make gates`` runs them and fails when a netlist or a
tool is missing.

.. code-block:: sh

   make gates GATE_UNIT_FLOW="<unit FLOW_WORK> ..." GATE_BLOCK_FLOW=<reduced FLOW_WORK>
   python3 dv/gate/run.py eu_ring_wr --unit-flow <FLOW_WORK>
   python3 dv/gate/top.py --gates eu_ring_wr=<netlist> --gates eu_regs=<netlist>

=================  ======================================================================
Variable           Meaning
=================  ======================================================================
GATE_UNIT_FLOW     FLOW_WORK folders of the full-size unit runs, searched in order
GATE_BLOCK_FLOW    FLOW_WORK of the reduced block, synthesized by parts with CFG_SIZE=reduced
=================  ======================================================================

A unit's netlist is its ``6_final.v``, or else the netlist of ``5_route.odb``, which the runner
writes with OpenROAD because the route stage of ``syn/run_flow.sh`` stops there, or else
``1_2_yosys.v``. The reduced block is the linked ``1_2_yosys.v`` of eu_uam_rx when it exists, and
otherwise the glue netlist and the thirteen unit netlists of the run by parts. Netlists are never
committed.

Reset check
~~~~~~~~~~~

Each of eu_ring_wr, eu_axi_mgr, eu_regs and eu_uam_rx has a bench in ``dv/gate``. The netlist runs
on the ASAP7 RVT cell models, whose flops are UDPs that start at X, and on the macro models of
``rtl/macros``. The benches read the port structs from a copy of ``eu_pkg`` without its
configuration values, which Icarus 13 cannot parse.

- The reset falls an eighth of a period after time zero, is held for four rising edges and
  rises at a falling edge. The design leaves reset one rising edge later (a unit) or three
  (the block).
- Through the reset every input offers a transfer: the clients of eu_axi_mgr raise AW, W and AR,
  the memory side is ready, eu_ring_wr is given frames and eu_regs and the block hold an APB
  access phase. Until the design leaves reset every ready, valid and strobe output must be 0,
  and so must the interrupt of eu_regs. The B and R readies and the block's interrupt need only
  be known, because no response can be valid in reset.
- After reset every control output must be 0 or 1 at every sample, a quarter period after each
  clock edge. A payload field (address, data, response) must be known whenever its valid is set,
  and the active set and descriptor registers of eu_regs at all times.
- Every macro enable under the netlist's top must be known after reset, and its address while it
  is set. The runner finds the macro instances in the netlist and writes this check, because the
  models treat an unknown enable as low.
- Each bench then makes a short transfer and checks its result against the interface
  specification: three ring bursts with their addresses, beats and committed pointer, one write
  and one read through eu_axi_mgr with their AXI fields, ID, VERSION and CTRL on APB with their
  wait states, and on the block a transfer started in the first cycle after the release (at most
  three wait states) and 8,000 cycles of capture with every ring burst held to the AXI rules.

``dv/gate/run.py`` first runs each bench on the RTL in Verilator, so a result that differs on the
netlist is the netlist's. It then runs the netlist twice, once as above and once with the reset
never asserted. The second run must fail on an unknown output, which shows that the checks see the
X state. Errors are counted as unknown, reset (accepted in reset) and result, and a kind listed in
``dv/known_issues.txt`` as ``gate_<design>_<kind>`` or ``gate_rtl_<design>_<kind>`` is reported as
known.

Icarus 13 returned true from ``$isunknown`` on a known concatenation of 145 bits in one run of the
ring writer's bench, so the checks use a reduction XOR compared with X instead.

Top-level test
~~~~~~~~~~~~~~

``dv/gate/top.py`` runs a test of the shared bench on the RTL with ``run_tests.py``, then builds the
same bench with netlists in place of the block or of single units, and runs the test's generator,
simulation and check again. The check must pass, and every memory dump of ``dumps.txt``, the
interrupt log and the ring burst log must equal those of the RTL run byte for byte, because the
seed fixes the stimulus and the netlist keeps every cycle.

- Verilator has no sequential UDPs, so the cells come from the Liberty functions of the RVT TT
  libraries (Yosys ``read_liberty`` and ``write_verilog``). Cells without a function, the clock
  gates, are left out, and a netlist that used one would not build.
- A swapped module keeps its name through a stand-in in ``dv/gate/wrap`` with the RTL's
  parameters and ports. It instantiates the netlist's top, renamed to ``<module>_netlist``, and
  fails at elaboration if the instance's configuration is not the synthesized one. The unit
  stand-ins also give the top's assertions the unit's own reset and, for eu_regs, IRQ_ENABLE
  from the names of its flops.
- The test is ``e2e_reduced``, the e2e_sv mode with one packet of one block and 32 taps per
  phase, which fits the reduced configuration. It simulates 987,884 cycles.

Results
~~~~~~~

The full-size eu_ring_wr came from the layout run, synthesized and then routed. eu_axi_mgr
(9,976 cells) and eu_regs (32,964 cells, 16 macros) at full size were synthesized alone for these
runs with ``syn/run_flow.sh synth``, because their layout had not started. The reduced netlists
come from the reduced block's run by parts. The three rows with a tree name are the routed netlists
of this release's full-size layouts (``python3 dv/gate/run.py eu_axi_mgr --unit-flow`` and the
same for eu_regs and eu_ring_wr, on the flow folder of those runs). The rows without a tree name
are those of earlier RTL. The RTL run of a unit's reset check is at full size
in every row.

==========================================  ==============  ======================================
Run                                         Netlist         Result
==========================================  ==============  ======================================
reset check, eu_ring_wr                     1_2_yosys.v     pass, 252 cycles after reset, 2 macros
reset check, eu_ring_wr                     5_route.odb     pass, 252 cycles after reset, 2 macros
reset check, eu_axi_mgr                     1_2_yosys.v     pass after the fix below (RTL and a new netlist)
reset check, eu_regs                        1_2_yosys.v     pass, 141 cycles after reset, 16 macros
reset check, eu_axi_mgr (d4f6682)           5_route.odb     pass, routed at full size
reset check, eu_regs (d4f6682)              5_route.odb     pass, routed at full size, 4 macros
reset check, eu_ring_wr (d4f6682)           5_route.odb     pass, routed at full size, 2 macros
reset check, reduced eu_ring_wr, eu_regs    1_2_yosys.v     pass
reset check, reduced eu_axi_mgr             1_2_yosys.v     failed as below, not run again
reset check, reduced eu_uam_rx              1_2_yosys.v     RTL passes (8,073 cycles, 2 ring
                                                            bursts), netlist refused (memory)
``e2e_reduced``, three full-size units      1_2_yosys.v     pass, outputs equal the RTL run's
``e2e_reduced``, routed eu_ring_wr          5_route.odb     pass, outputs equal the RTL run's
``e2e_reduced``, reduced block              1_2_yosys.v     RTL fails, see Findings
==========================================  ==============  ======================================

Every run without reset failed on an unknown output within one cycle, and on the RTL each reset
check gives the same result as on its netlist. The run of ``e2e_reduced`` with the synthesized
netlists of eu_ring_wr, eu_axi_mgr and eu_regs in the full-size RTL block simulated its 987,884
cycles in 177 s of processor time against 65 s for the RTL, with sign agreement 1.000 on 211
strong bits, a mean difference of 0.01 LSB from the model and every OMP pair within 1 dB. Its
descriptor, LLR, CIR and scratch dumps, interrupt log and ring burst log equal the RTL run's. The
same holds with the routed eu_ring_wr in place of its synthesized netlist, beside the same two.

Findings
~~~~~~~~

- eu_axi_mgr takes a request in reset. With every client port offering AW, W and AR and the AXI
  side ready through the reset, port 0 (MemRingWr) sees ``aw_ready`` and ``ar_ready`` high in
  every reset cycle, while AWVALID and ARVALID stay low. A request offered in reset would be
  taken and lost. The RTL did the same. In the block every client is in reset on the same
  edges and offers nothing, but the rule is that no port accepts a transfer while the logic
  behind it is in reset, so the manager now masks every client request while it is in reset.
  The RTL reset check and the check on a new synthesized netlist of eu_axi_mgr then pass
  (``python3 dv/gate/run.py eu_axi_mgr``).
- The reduced configuration refused the resampler prototype as the interface specification
  lays it out. ``e2e_reduced`` on the RTL built with EU_CFG_REDUCED loads 4,160 words (index
  phase·64 + tap) into table 4, and the write of word 2,080 ended with PSLVERR, because the
  reduced value had 32 taps a phase. The reduced value now keeps RsTaps at 64, as the table's
  layout needs. ``e2e_reduced`` was not run again on the reduced RTL.

Not run
~~~~~~~

- The reduced block's netlist, in both checks. The reset check does not fit on the shared
  machine. Icarus 13 took 5.3 GB and 78 s to compile the 58 MB netlist of the reduced eu_omp and
  2.0 GB to run it, about 95 bytes for every byte of netlist, so the linked block of 222 MB needs
  about 20 GB, and 10 GB were available. The runner refuses such a compile and fails with the
  estimate. Stripping the timing checks and attributes from the cell models and the netlist saved
  under 3%. The top-level test stops in the RTL run on the prototype table above, and its
  Verilator build of the whole netlist has not been tried.
- ``e2e_reduced`` with the routed netlists of eu_axi_mgr and eu_regs from this release's layouts.
  Its build stops in the stand-in of ``dv/gate/wrap``, which reads the unit's synchronized reset
  by the net name ``rst_n`` that synthesis keeps and the routed netlist has buffered under another
  name. The reset checks of both routed netlists pass (see Results), and the block run with their
  synthesized netlists passed in the previous release.
