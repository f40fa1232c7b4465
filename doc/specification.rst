Eutin-UAM receiver specification
================================

The receiver turns eight hydrophone channels into 8-bit log-likelihood ratios in system memory. It works in two halves. The streaming half runs at the ADC rate while capture is enabled. It deserializes the TDM lines, mixes each channel to complex baseband, decimates it, writes every baseband frame into a ring in DRAM and watches the hydrophone sum for preambles and postambles. The packet half starts once a postamble is found. It reads the packet back out of the ring, removes the Doppler scale and processes the packet one OFDM block at a time through the residual CFO search, the FFT, OMP channel estimation, MMSE combining and demapping.

The two halves meet in the job queue, which carries one record per detected packet, and in the ring pointers, which keep the writer from overwriting samples that a job still needs.

.. code-block:: text

    tdm_bclk domain        | core clock domain (333 MHz)
                           |
    TDM lines -> eu_tdm_rx -> async FIFO -> eu_ddc -+-> eu_ring_wr --------------> AXI
                           |                         +-> eu_detector -> eu_job_seq
                           |   ring -> eu_resampler -> scratch                  |
                           |   scratch -> eu_cfo <-> eu_fft <-> eu_omp -> scratch
                           |   scratch -> eu_combiner -> eu_dma -> AXI
                           |   APB4 -> eu_regs           eu_axi_mgr: every AXI client

The ports, registers, tables and memory formats are given in the interface specification. This document gives the behaviour behind them.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - job
   * - eu_capture
     - TDM deserializer, async FIFO, NCO mixer, CIC, compensating FIR, channel health
   * - eu_ring_wr
     - writes baseband frames into the DRAM ring, owns the committed pointer
   * - eu_detector
     - hydrophone sum, normalized correlation, peak pick, postamble window, fine timing
   * - eu_job_seq
     - Doppler scale, job queue, ring claims, descriptor binding, block scheduler, errors
   * - eu_resampler
     - reads the ring back, removes the carrier Doppler, polyphase resampling by OSR(1 + a)
   * - eu_fft
     - shared memory-based FFT and IFFT, 32 to 8,192 points, block floating point
   * - eu_cfo
     - residual CFO rotation, ZP overlap-add or CP removal, null-energy search, demodulation
   * - eu_omp
     - OMP over the comb pilots, incremental QR in floating point, CIR and frequency response
   * - eu_combiner
     - noise variance, MMSE combining, max-log demapper
   * - eu_dma
     - descriptor ring, output writers, completion write-back
   * - eu_axi_mgr
     - every memory port onto the AXI4 manager
   * - eu_regs
     - APB4 registers, shadow and commit, subcarrier map, interrupt

Every module takes the configuration struct ``eu_cfg_t`` of build-time maxima and the request and response structs of its ports as type parameters. Reduced builds for layout change only the struct.

Clocks and resets
-----------------

There are two clock domains. The core clock (333 MHz) runs everything except the TDM shift registers, and the APB port is synchronous to it. The TDM bit clock (24.576 MHz) comes in with the data. Each domain has its own active-low asynchronous reset, deasserted synchronously inside the block.

- The asynchronous FIFO between the domains is flushed on both sides when either reset is asserted, so its pointers can never disagree.
- A TDM reset alone leaves the core running. The capture counts a gap, and every open packet completes with status CAPTURE_GAP.
- A core reset alone makes the deserializer wait for the next frame sync before it writes again.
- The core reset is also the ARESETn of the AXI port and the PRESETn of the APB port. AXI defines its reset for both ends of the interface, so the interconnect and the memory must drop their outstanding transactions with it. A memory that did not see the reset would take the next burst's W beats as the rest of a burst cut off by it.
- AXI and APB accept nothing while the core is in reset. The first APB access and the first AXI handshake may come in the first cycle after the reset ends.

Rates and ranges
----------------

All rates are ratios to the ADC frame rate fs. One frame is 64 bit clocks, so fs is 384 kS/s at 24.576 MHz, and the block never needs a rate in hertz. The commit logic checks every rule below on the shadow registers and refuses a commit that breaks one, with the code of the rule in COMMIT_STATUS.

.. list-table::
   :header-rows: 1
   :widths: 20 60 20

   * - quantity
     - rule
     - code
   * - decimation
     - fb = fs / (2 R), CIC ratio R any integer from 1 (bypass) to 64, FIR always decimates by 2
     - DECIMATION
   * - oversampling
     - OSR = fb / B is 2 or 4
     - OSR
   * - carrier
     - NCO word fc/fs in 32 bits, 0.99 fc - B/2 > 0 and 1.01 fc + B/2 < 0.45 fs
     - CARRIER
   * - subcarriers
     - N = 2^n from 128 to 8,192
     - SUBCARRIERS
   * - guard
     - Lpc < Lg, ZP or CP
     - GUARD
   * - pilots
     - P pilots at signed subcarriers k0 + p Dp for p = 0 to P - 1, all from -N/2 to N/2 - 1, Dp a power of two from 2, 32 <= P <= min(2,048, N / Dp)
     - PILOTS
   * - sparsity
     - 1 <= S_max <= min(32, P / 4)
     - SPARSITY
   * - dictionary
     - O in {1, 2, 4} with O <= Dp, and Lg < N / Dp
     - DICTIONARY
   * - references
     - preamble and postamble lengths 64 to 4,096 samples at fb
     - REFERENCE
   * - packet
     - the packet, from the preamble to the end of the postamble window, fits in the ring
     - PACKET
   * - ring
     - 2^k frames of 32 bytes, k from 7 to 20, base aligned to the ring size
     - RING
   * - ring change
     - ring base and size change only while capture is disabled and no claim is held
     - RING_BUSY
   * - CFO grid
     - 1 to 32 candidates, spacing at most 1/2 subcarrier, at most 12 refinement steps
     - CFO_GRID
   * - resampler
     - 1 to 64 taps per phase
     - RESAMPLER

The carrier rule includes the ±1% carrier Doppler, because the host must design the DDC FIR to pass B/2 + 0.01 fc. The dictionary rule keeps the correlation IFFT at F = O N / Dp <= N points and keeps any two atoms from aliasing onto one delay on the comb. The ring-change rule exists because a resize at a packet boundary would let the writer compute slots with the new size while a queued job still reads with the old one.

Packet format
-------------

A packet is, at the baseband rate fb, a preamble of Lpre samples, a gap, Nblk OFDM blocks and a postamble of Lpost samples. The references must tolerate the carrier Doppler of the mode. At fc = 140 kHz and a = 1% a 64 ms reference turns through about 90 cycles of residual carrier, which leaves no correlation peak for a pseudo-noise sequence, so such modes must use frequency sweeps. A sweep's peak moves with the frequency offset, by sweep_delay a samples, and the sequencer takes that shift out of both peak times. With equal sweeps in the preamble and postamble the shifts cancel in M but not in t_pre, which sets every block window. The host loads the preamble and postamble references (8-bit complex, at fb) and the subcarrier map. L_nom is the nominal distance from the preamble start to the postamble start and d0 the distance from the preamble start to the nominal start of block 0, both in fb samples.

Each block has N subcarriers at rate B = fb / OSR and a guard of Lg samples. Block b starts nominally at sample b (N + Lg) at rate B, counted from the start of block 0.

- **ZP.** The block is N samples of the IFFT output followed by Lg zeros.
- **CP.** The block is the last Lg samples of the IFFT output followed by the N samples.

Subcarrier f is a signed index from -N/2 to N/2 - 1, at frequency f B / N, and it sits in FFT bin f mod N. Every delay, atom and frequency response below uses the signed index, because a fractional delay gives a different phase on bin k and on its alias k - N. The map holds, for every bin, null, pilot or data, and for a pilot its QPSK bits. Pilots must lie exactly on the comb f = k0 + p Dp, with k0 signed, so the comb is contiguous across DC and stays inside the used band. The band edges (near f = ±N/2) are nulls, because the resampler's transition band lies there.

Constellations
~~~~~~~~~~~~~~

Data symbols have unit mean energy and Gray mapping. Bit b0 is the first bit of a symbol in the LLR stream.

.. list-table::
   :header-rows: 1

   * - modulation
     - bits
     - in-phase level
     - quadrature level
     - scale
   * - BPSK
     - b0
     - 2 b0 - 1
     - 0
     - 1
   * - QPSK
     - b0 b1
     - 2 b0 - 1
     - 2 b1 - 1
     - 1/sqrt(2)
   * - 16-QAM
     - b0 b1 b2 b3
     - b0 b1: 00 -3, 01 -1, 11 +1, 10 +3
     - b2 b3 as b0 b1
     - 1/sqrt(10)
   * - 64-QAM
     - b0 to b5
     - b0 b1 b2: 000 -7, 001 -5, 011 -3, 010 -1, 110 +1, 111 +3, 101 +5, 100 +7
     - b3 b4 b5 as b0 b1 b2
     - 1/sqrt(42)

A pilot with map bits b0 b1 carries s = ((2 b0 - 1) + j (2 b1 - 1)) / sqrt(2).

Streaming half
--------------

Capture
~~~~~~~

The deserializer shifts two 32-bit slots on each of the four lines and keeps the top 24 bits of each slot. Channel c is slot c mod 2 of line c / 2. A frame of eight samples is written into the FIFO on the last bit of the last slot. A frame sync that arrives early or late is a framing error, the partial frame is dropped and counted, and the capture reports a gap.

The DDC runs the 16 real streams through shared arithmetic. One 32-bit NCO phase is shared by every channel so the array stays coherent, and each sample is mixed by exp(-j 2 pi phase). A fifth-order CIC decimates by R, its gain R^5 is removed by a right shift of cic_shift, and a 32-tap FIR with host-loaded taps decimates by 2 and corrects droop and fine gain. The output is 16-bit I and Q per channel at fb, with a 48-bit frame index that counts baseband frames and is the time base of every later unit.

Each channel counts samples near full scale and measures the energy of a window of ADC frames. A channel over the clip count or under the dead-energy floor is flagged in status and raises the health interrupt. A job excludes every channel flagged between its preamble and its postamble, on top of the host's hydrophone mask, because a dead channel has no noise and would take all the MMSE weight.

Ring writer
~~~~~~~~~~~

Frame i is written at ring_base + 32 (i mod 2^k), eight frames to an aligned 16-beat burst, so no burst crosses the ring end or a 4 KB line. The committed pointer advances on B responses only. The writer compares each burst with the protection pointer from the job sequencer and drops a frame that would overwrite a claimed frame. Dropped frames are counted, raise the overrun interrupt, and mark every open packet or queued job whose claim they touch with status OVERRUN.

Detector
~~~~~~~~

The channels in det_mask are summed and correlated against the preamble reference. Detection fires where |c|^2 >= theta E_x E_ref, with E_x the window energy over the reference's own length. The history stores a wrapping cumulative energy C(n) beside each sample, and the energy over a length L is C(n) - C(n - L), so a commit that changes a reference length leaves no stale terms.

The peak is the maximum of the normalized metric in a hold window after the first crossing. The complex correlation is kept for ±4 samples around the peak and evaluated at 1/16-sample offsets by an 8-tap fractional-delay interpolator, and a parabola on that fine grid gives the peak time with 8 fractional bits.

After a preamble, preamble detection is blanked until the packet's postamble window [t_pre + 0.99 L_nom - m, t_pre + 1.01 L_nom + m] opens, so echoes of the preamble are not taken as packets. Inside the window both references are correlated, interleaved, so a preamble that starts in the window is not lost. When both references peak at the same position inside a postamble window, only the larger normalized peak is kept and a tie goes to the postamble, so a host that loads one waveform as both references still gets every packet. At most two packets are open. A window that closes without a postamble peak gives a timeout event.

Jobs and the Doppler scale
--------------------------

At the postamble peak the sequencer computes M = t_post - t_pre in 1/256 samples and, with one sequential division, the ratio 1 + a = M / (256 L_nom) with 32 fractional bits. From it:

- the resampler step OSR (1 + a), with 32 fractional bits;
- the carrier Doppler step. A packet dilated by 1 + a arrives with its carrier at fc / (1 + a), so after mixing with fc the ring samples turn by -a / (1 + a) fc / fb cycles per fb sample. The job holds that step, -(a / (1 + a)) (fc / fb) = (1 / (1 + a) - 1) (fc / fb), from the second division 256 L_nom / M and fc / fb = nco_word 2 R / 2^32, and the resampler removes it before its filter. Measured at the output rate the same turn is -a fc / B per sample;
- the corrected peak times t - sweep_delay a, where sweep_delay is the host-set peak shift per unit scale of a reference whose correlation peak moves with a frequency offset (a chirp). It is zero for references without that bias;
- the input position of output 0, t_pre + (d0 - OSR Lpc)(1 + a).

A job record holds these values, t_pre, t_post, the active channel mask, the status and a copy of every active configuration field and table bank select. Processing units read only the job record. The queue is four deep. A timeout, an overrun or a capture gap still creates a job, with its status and no processing, so the host sees it in the descriptor ring. A packet that closes while the queue is full is dropped, counted and reported, and its claim is released.

Jobs run one at a time in arrival order. A job starts when the head of the queue has a prefetched descriptor and the committed pointer covers every frame the job will read. Each open packet and queued job holds a ring claim, from its preamble minus the filter margin. The protection pointer is the oldest claim, and it advances block by block as the resampler finishes with the samples. A claim is released at abort, timeout, drop and completion.

Packet half
-----------

Each block goes through four stages, and the stages work on different blocks at once.

Resample
~~~~~~~~

Output n of the job (rate B) lies at input position t_pre + (d0 + OSR (n - Lpc)) (1 + a), kept by a phase accumulator with 32 fractional bits that runs across the blocks of a job, so the output count and final phase over a packet match the exact ratio. Input frame i is first rotated by exp(-j 2 pi c (i - i0)), where c is the job's carrier Doppler step per fb sample and i0 the integer part of t_pre, which removes the carrier Doppler ahead of the filter. Without this step a band shifted by a fc would be cut by the filter's transition band, which at fc = 140 kHz, B = 4 kHz and |a| = 1% loses a third of the subcarriers. The prototype has 65 phases of up to 64 taps, host-loaded, with coefficients interpolated linearly between phases once per output and shared by the eight channels. The host designs it for 60 dB image rejection at the mode's OSR.

Block b's window holds outputs b (N + Lg) to b (N + Lg) + N + Lg - 1, which start Lpc samples before the block's nominal start. Paths from Lpc before the sync path to Lg - Lpc after it fall inside the guard.

Residual CFO and demodulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With w[m] the block window of one channel, a candidate offset e (in subcarriers) rotates it to v[m] = w[m] exp(-j 2 pi e m / N). For ZP the FFT input is z[m] = v[m] + v[m + N] for m < Lg and v[m] otherwise. For CP it is z[m] = v[m + Lg]. The null energy of a candidate is the sum of |Z[k]|^2 over null bins and active channels. The grid has up to 32 host-set candidates spaced at most 1/2 subcarrier, and the best is refined to 1/256 subcarrier by a golden-section search of at most 12 further evaluations.

The demodulation pass applies the chosen offset, writes Y of every active channel to scratch with a block exponent, writes the pilot array Y[k0 + p Dp] / s_p (s_p the pilot symbol), and writes the mean null-bin energy of each channel as its noise variance. Map entries that disagree with the comb are flagged in the block statistics.

OMP
~~~

Atom q, for q = 0 to Lg O, is the delay q / O samples at rate B, with pilot response exp(-j 2 pi (k0 + p Dp) q / (O N)) on the signed pilot subcarrier k0 + p Dp. The correlation of the residual with every atom is, up to a phase per atom, an IFFT of F = O N / Dp points of the residual zero-padded from P, so the argmax over atoms not yet chosen needs one transform per iteration. The R factor of the chosen atoms is extended in floating point, and Q is never stored. The Gram entries of a new atom are sums of P twiddle phasors, forward substitution gives the new column of R, and a reciprocal square root gives the diagonal. The residual energy is updated as ||r||^2 - |z_k|^2, which cannot increase. The loop stops at S_max atoms or when ||r||^2 falls below eta P sigma^2. The gains come from back substitution, the next residual r = y - A x is summed directly at the P pilots, and H over all N subcarriers is written to scratch as sums over the chosen paths, H(f) = sum x_i exp(-j 2 pi f q_i / (O N)) for signed f, stored in bin f mod N.

Two invariants are checked by assertion in every run: the residual energy never increases, and no atom is picked twice.

Combine and demap
~~~~~~~~~~~~~~~~~

For each data subcarrier the combiner forms num = sum H* Y / sigma^2 and den = sum |H|^2 / sigma^2 over the active channels and takes x = num / den with a pipelined reciprocal. The max-log LLR of bit b is

    LLR_b = sat8(round(g den (min over s with b = 1 of |x - s|^2 - min over s with b = 0 of |x - s|^2)))

with g the host gain (unsigned 8.8) and saturation to -127 to +127, so a positive LLR means bit 0. LLRs go out in increasing bin order within a block, b0 first within a symbol, and blocks in order.

Scratch memory and ordering
---------------------------

Every job's descriptor gives a scratch area in DRAM. It holds two slots each of the block info, the resampled block, Y, the pilot array and H, every array aligned to 256 bytes. Slots pass from stage to stage by credits in the job sequencer. AXI gives no order between a write and a later read with another ID, so these rules apply:

- a slot is handed to the next stage only after every write into it has its B response;
- a slot is given back to its writer only after every read from it has returned its last R beat;
- the completion write-back of a descriptor is issued only after every output write of the job has its B response, and the job-done interrupt is raised only after the write-back's own B response;
- the resampler never reads a ring frame at or beyond the committed pointer.

Every internal memory port follows one rule that keeps the shared AXI channels free of waits between clients: a write burst is requested only when all its beats are buffered, and a read burst only when there is room for all its beats, so W data and R acceptance never depend on another client.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - signal
     - format
   * - ADC sample
     - 24-bit signed
   * - baseband, ring, resampled, Y, H in scratch
     - 16-bit I and Q, with an exponent per block and channel for Y and H
   * - correlator reference
     - 8-bit I and Q
   * - FFT internal
     - 18-bit I and Q, 18-bit twiddles, shared exponent per transform
   * - OMP QR
     - sign, 8-bit exponent, 23 fraction bits, no denormals, round to nearest even
   * - time stamps
     - 48-bit frame index plus 8 fractional bits
   * - resampler phase and step
     - 32 fractional bits
   * - LLR
     - 8-bit signed, saturating, positive means bit 0

Status codes
------------

.. list-table::
   :header-rows: 1

   * - code
     - name
     - meaning
   * - 0
     - OK
     - every block processed
   * - 1
     - NO_POSTAMBLE
     - the postamble window closed without a peak
   * - 2
     - OVERRUN
     - ring frames of the packet were dropped or a ring write failed
   * - 3
     - CAPTURE_GAP
     - a framing error, FIFO overflow or TDM reset while the packet was open
   * - 4
     - AXI_ERROR
     - SLVERR or DECERR on the job's own traffic
   * - 5
     - ABORTED
     - host abort
   * - 6
     - TIMEOUT
     - the job watchdog expired

Errors and abort
----------------

.. list-table::
   :header-rows: 1

   * - event
     - result
   * - postamble not found in its window
     - job with NO_POSTAMBLE, no output, claim released, interrupt
   * - ring overrun
     - frames dropped and counted, packets they touch complete with OVERRUN, interrupt
   * - framing error, FIFO overflow or TDM reset
     - gap counted, open packets complete with CAPTURE_GAP, interrupt
   * - AXI error on a job's traffic
     - the job stops issuing, drains what is outstanding, completes with AXI_ERROR
   * - AXI error on a ring write
     - ring error interrupt, the frames count as dropped
   * - AXI error on a descriptor fetch
     - the sequencer halts with a global error until the host clears it, interrupt
   * - no descriptor when a job reaches the head
     - the job waits, status bit and interrupt, claims hold
   * - host abort
     - the running job stops, drains its bursts, completes with ABORTED, queued jobs go on
   * - job watchdog expires
     - as abort, with TIMEOUT
   * - packet closes while the job queue is full
     - packet dropped and counted, claim released, interrupt
   * - commit breaks a range rule
     - commit refused, shadow set kept, COMMIT_STATUS names the rule

No AXI transaction is ever abandoned. A job that stops early drains its bursts before its descriptor is written back.

Known limits of this release
----------------------------

Jobs run one at a time, so a short packet queued behind a long one waits for it, and its latency can exceed its own air time. Decoding two packets concurrently is later work.
