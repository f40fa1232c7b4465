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
                           |   ring -> eu_resampler -> eu_dop_refine -----------+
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
   * - eu_dop_refine
     - optional second Doppler pass on resampled spans around both peaks, refined peak times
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
- A TDM reset alone leaves the core running. The capture counts a gap, and every open packet and every job that reads frames from both sides of the gap completes with status CAPTURE_GAP.
- A core reset alone makes the deserializer wait for the next frame sync before it writes again.
- The core reset is also the ARESETn of the AXI port and the PRESETn of the APB port. AXI defines its reset for both ends of the interface, so the interconnect and the memory must drop their outstanding transactions with it. A memory that did not see the reset would take the next burst's W beats as the rest of a burst cut off by it.
- AXI and APB accept nothing while the core is in reset. The first APB access and the first AXI handshake may come in the first cycle after the reset ends.

The core reset net from the top's two-flop synchronizer would otherwise reach every flop of the block, so it is released in a second step. Each unit passes it through one flop of its own (``eu_rst_sync`` with ``Stages`` = 1), and the top does the same for its cycle counter. The net then reaches one flop per unit and has a whole cycle to get there. Assertion stays asynchronous in every unit, because every synchronizer flop is cleared by the reset at once.

- Every unit leaves reset on the same edge, the third rising edge of ``clk_i`` after ``rst_ni`` rises. An assertion in eu_uam_rx compares the internal resets of the thirteen units with the top's own.
- A unit leaves reset on the first rising edge after its ``rst_ni`` port rises. Every rule of a unit that counts cycles after reset counts from that edge.

Port registering
----------------

Every unit is synthesized alone with 1,200 ps of external delay on each side of every port at 333 MHz, so it assumes that the far side of each port takes at most 40% of the cycle. That budget holds when two units are joined only if at least one of them registers the connection, because two unregistered sides may each take up to 60%. We count a port as registered at the input when it reaches flip-flop or RAM inputs with no logic between, and as registered at the output when it comes straight from a flip-flop or a RAM output. A valid/ready pair counts as registered on the source side when the source's valid and data come from flops, even though the sink's ready is combinational.

The first audit was taken with Yosys on the previous release's RTL. Each unit was read alone with ``read_slang``, flattened and optimized so that enables fold into the flops, and the cell next to every port bit was read from the netlist. The top was then read with its units kept whole, and every unit output bit was followed through the top's own logic to the unit inputs it reaches. That audit found 26 connections registered on neither side. In this release each of them got a register on one side, and each changed unit was read again alone in the same way, which showed the new port bits driven by flops (or, for an input, reaching only flops). The walk through the top was not taken again. The walk over the netlists is not kept as a project script, because the project keeps no lint tool of its own. Struct ports are judged bit by bit, so a port in the table below may be registered except for its handshake bits. Clocks and resets are left out.

.. list-table:: Ports registered at the unit boundary
   :header-rows: 1
   :widths: 14 30 56

   * - Unit
     - Registered at the input
     - Registered at the output
   * - eu_capture
     - ``tdm_data_i``, ``tbl_wr_i``
     - ``bb_valid_o``, ``bb_frame_o``, ``bb_skip_o``, ``bb_next_index_o``, ``health_o``, ``gap_count_o``
   * - eu_ring_wr
     - none
     - ``commit_ptr_o``, ``drop_o``, ``drop_index_o``, ``error_o``, ``mem_req_o``
   * - eu_detector
     - ``mode_i``, ``tbl_wr_i``, ``bb_frame_i``
     - ``evt_o``, ``boundary_o``, ``ref_rsp_o`` except ready
   * - eu_job_seq
     - ``desc_i``
     - ``protect_valid_o``, ``protect_ptr_o``, ``claims_held_o``, ``bank_use_o``, the four ``*_cmd_valid_o`` and ``*_cmd_o``, ``job_o``, ``job_active_o``, ``job_abort_o``, ``cpl_valid_o``, ``refine_req_valid_o``, ``refine_no_peak_o``, ``irq_events_o``, ``drop_o``
   * - eu_dop_refine
     - none
     - ``rsp_valid_o``, ``rsp_o``, ``busy_o``, ``span_valid_o``, ``span_o``, ``ref_req_o``, ``rd_req_o``, ``wr_req_o``
   * - eu_resampler
     - ``tbl_wr_i``
     - ``done_valid_o``, ``done_o``, ``point_valid_o``, ``point_o``, ``span_done_o``, ``span_error_o``, ``rd_req_o``, ``wr_req_o``
   * - eu_fft
     - ``a_req_i`` and ``b_req_i`` except out_ready
     - ``a_rsp_o``, ``b_rsp_o``
   * - eu_cfo
     - ``job_i``, ``map_rsp_i``
     - ``done_valid_o``, ``done_o``, ``map_req_o``, ``rd_req_o``, ``wr_req_o``
   * - eu_omp
     - ``job_i``
     - ``done_valid_o``, ``done_o``, ``rd_req_o``, ``wr_req_o``, ``cir_o``
   * - eu_combiner
     - ``map_rsp_i``
     - ``done_valid_o``, ``done_o``, ``stats_valid_o``, ``stats_o``, ``snap_valid_o``, ``snap_data_o``, ``rd_req_o``, ``llr_o``, ``map_req_o``
   * - eu_dma
     - ``cycle_i``, ``job_i``, ``job_active_i``, ``stats_i``, ``cpl_i``
     - ``desc_head_o``, ``desc_valid_o``, ``desc_o``, ``desc_error_o``, ``desc_failed_o``, ``cpl_done_o``, ``rd_req_o``, ``wr_req_o``
   * - eu_axi_mgr
     - none
     - ``mem_rsp_o`` except aw_ready, w_ready and ar_ready, ``axi_req_o`` except b_ready and r_ready
   * - eu_regs
     - ``refine_no_peak_i``
     - ``apb_rsp_o``, ``mode_o``, ``capture_en_o``, ``det_en_o``, ``tbl_wr_o``, ``desc_base_o``, ``desc_count_o``, ``desc_tail_o``, ``desc_clear_o``, ``abort_o``, ``irq_o``

Every other port meets logic inside its unit. Most of that logic is shallow, such as a state decode, a FIFO's empty flag or the select of a port struct, but the rule asks for a register and not for a small cone. The ready half of a valid/ready pair meets the rule wherever the source's valid and data are registered, so the AXI manager's aw_ready, w_ready and ar_ready count for every client's request port, the FFT clients' out_ready counts for eu_fft's registered results, and the command readies of eu_resampler, eu_cfo, eu_omp and eu_combiner count for the sequencer's registered commands.

The registers added in this release and the cycles they moved are below. A next-state flop takes the value that the decode will have on the next edge, so its port changes on the same edge as before.

.. list-table:: Registers added at unit ports
   :header-rows: 1
   :widths: 34 36 30

   * - Connection
     - Register
     - Cycles moved
   * - eu_ring_wr ``mem_req_o`` aw_valid, w_valid
     - AW valid loaded a cycle ahead from the claim compare, W beats through an output register
     - AW after a claim release one cycle later, W still one cycle after its AW
   * - eu_cfo ``rd_req_o``, ``wr_req_o``
     - eu_skid on AR, AW and W
     - one cycle on each channel
   * - eu_dma ``rd_req_o`` ar_addr, ``wr_req_o`` aw_valid and w_valid
     - next-state flops
     - none
   * - eu_omp ``rd_req_o``, ``wr_req_o``
     - eu_skid on AR, AW and W
     - one cycle on each channel
   * - eu_dop_refine ``wr_req_o`` w_valid, w_last
     - next-state flops
     - none
   * - eu_resampler ``wr_req_o`` aw_len, w_valid
     - aw_len loaded with aw_valid, eu_skid on W
     - W one cycle later
   * - eu_cfo, eu_dop_refine and eu_omp ``fft_req_o`` to eu_fft
     - command and input points registered in eu_fft (eu_fft_port)
     - ``cmd_ready`` on the third cycle of a request at the earliest, input points one cycle later
   * - eu_fft ``a_rsp_o``, ``b_rsp_o``
     - eu_skid per port, one port's result shown at a time
     - results one cycle later
   * - eu_dop_refine ``busy_o``
     - next-state flop
     - none
   * - eu_job_seq ``job_o``
     - head record held in a register equal to the head entry
     - none
   * - eu_job_seq ``job_abort_o``, ``job_active_o``, ``cpl_valid_o``
     - next-state flops
     - none
   * - eu_job_seq ``refine_req_valid_o``
     - flop
     - a stop withdraws the request one cycle later
   * - eu_dma ``desc_valid_o``, ``desc_error_o``, ``desc_failed_o``
     - next-state flops
     - none
   * - eu_cfo ``done_valid_o``
     - flop
     - done one cycle later
   * - eu_cfo and eu_combiner ``map_req_o``, eu_regs ``map_rsp_a_o`` and ``map_rsp_b_o``
     - request flops and entry flops in each client, eu_regs unchanged
     - the entry is used two cycles later. eu_cfo holds each bin two more cycles, and the combiner's map queue grew from 4 to 8 entries
   * - eu_combiner ``llr_o``
     - two-entry slice (eu_comb_slice) in place of the packer's output FIFO, emptied by an abort
     - none
   * - eu_combiner ``snap_valid_o``, ``snap_data_o``
     - two-entry slice after the snapshot queue
     - one cycle per symbol
   * - eu_omp ``cir_o``
     - output register in eu_omp_cir
     - one cycle per entry
   * - eu_dop_refine ``span_valid_o``, ``span_o``
     - flop
     - span request one cycle later, an abort withdraws it one cycle later
   * - eu_resampler ``point_valid_o``, ``point_o``
     - one-entry output register, cleared by an abort
     - points one cycle later
   * - eu_dop_refine ``ref_req_o``
     - one-entry register after the correlation and snapshot select
     - each reference read one cycle longer
   * - eu_detector ``boundary_o``
     - flop, set only when the boundary holds, no decision is queued and no hold window opens on the next edge
     - the flag rises one cycle later
   * - eu_regs ``apb_rsp_o``
     - response decided in the first access cycle and driven from flops in the second
     - one wait state on every read

The AXI manager's B and R valids were decoded from the response ID after its skid buffers, which put logic on both sides of every client's response port. They leave through a register per port, so a response reaches its client one cycle later (see the interface specification, AXI4 manager).

Table writes
~~~~~~~~~~~~

The table-write bus ``tbl_wr_o`` of eu_regs also spans the block, so eu_capture, eu_detector and eu_resampler register it at their inputs. A TBL_DATA write leaves eu_regs one cycle after its APB transfer completes and reaches the unit's table logic one cycle later. The register keeps the order and spacing of the writes, so the merge rules of the detector and the resampler (one write a cycle in table order, one every other cycle in any order) hold as before.

A commit cannot overtake a table write. Counting clock edges from the one on which a TBL_DATA transfer completes:

- the DDC's tap register takes the write on edge 2, and the merge of the detector or the resampler writes the RAM on edge 3 at the latest,
- the next APB transfer completes on edge 3 at the earliest, and a set committed by it passes three checker stages and the pending register, so it becomes active on edge 7 at the earliest.

The register block also refuses a write into a bank of the active set, a pending set or a job, so a delayed write never lands in a bank in use. A table write that completes less than three cycles before a core reset can be lost, because the reset clears the bus registers and the merges.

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
     - at least one block, the blocks within L_nom and the packet within 4 s. The ring is not checked. A ring shorter than the packet is accepted, and the packet then loses frames and completes OVERRUN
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
   * - refinement window
     - with the refinement pass enabled, W_r covers the path spread and the coarse peak error, stays within the build maximum, and the widened claim of one packet fits in the ring
     - REFINE
   * - postamble window
     - the scales that the window with its margin can produce stay within ±1/4, so the worst-case claim stays bounded
     - WINDOW

The carrier rule includes the ±1% carrier Doppler, because the host must design the DDC FIR to pass B/2 + 0.01 fc. The dictionary rule keeps the correlation IFFT at F = O N / Dp <= N points and keeps any two atoms from aliasing onto one delay on the comb. The ring-change rule exists because a resize at a packet boundary would let the writer compute slots with the new size while a queued job still reads with the old one.

Packet format
-------------

A packet is, at the baseband rate fb, a preamble of Lpre samples, a gap, Nblk OFDM blocks and a postamble of Lpost samples. The references must tolerate the carrier Doppler of the mode. At fc = 140 kHz and a = 1% a 64 ms reference turns through about 90 cycles of residual carrier, which leaves no correlation peak for a pseudo-noise sequence, so such modes must use frequency sweeps. A sweep's peak moves with the frequency offset, by sweep_delay a samples, and the sequencer takes that shift out of both peak times. With equal sweeps in the preamble and postamble the shifts cancel in M but not in t_pre, which sets every block window. Because the peak can move by up to 0.01 \|sweep_delay\| samples, the host must leave a gap of more than that, plus the correlation's own width, between each reference and the nearest block samples, or block energy leaks into the correlation window.

A linear chirp gains a quadratic phase error under dilation that grows with its length, so sweeps longer than a few hundred samples should be hyperbolic (HFM), with a passband period that falls linearly in time from 1/(fc - Bs/2) to 1/(fc + Bs/2) over the L samples of the sweep, Bs being the swept band. A dilation then only moves the sweep, and the host programs its peak shift per unit scale as::

    sweep_delay = L (fc + Bs/2) / Bs

in fb samples. Both references must sweep in the same direction, so that their shifts cancel in M.

The host loads the preamble and postamble references (8-bit complex, at fb) and the subcarrier map. L_nom is the nominal distance from the preamble start to the postamble start and d0 the distance from the preamble start to the nominal start of block 0, both in fb samples.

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

Frame i is written at ring_base + 32 (i mod 2^k), eight frames to an aligned 16-beat burst, so no burst crosses the ring end or a 4 KB line. The committed pointer advances on B responses only. The writer compares each burst with the protection pointer from the job sequencer and drops every burst that would overwrite a claimed frame. Each burst is compared again while it waits for its AW, so a claim that appears after the first compare still stops it. Dropped frames raise the overrun interrupt and mark with status OVERRUN every open packet and queued job whose claim they touch, and the running job while its refinement pass can still read them. A burst is always lost whole, so DROP_FRAMES adds eight frames for each burst that the writer refuses, finds no buffer for or has answered with an error.

Detector
~~~~~~~~

The channels in det_mask are summed and correlated against the preamble reference. Detection fires where \|c\|^2 >= theta E_x E_ref, with E_x the window energy over the reference's own length. The history stores a wrapping cumulative energy C(n) beside each sample, and the energy over a length L is C(n) - C(n - L), so a commit that changes a reference length leaves no stale terms.

The peak is the maximum of the normalized metric in a hold window after the first crossing. The complex correlation is kept for ±4 samples around the peak and evaluated at 1/16-sample offsets by an 8-tap fractional-delay interpolator, and a parabola on that fine grid gives the peak time with 8 fractional bits.

After a preamble, preamble detection is blanked until the packet's postamble window [t_pre + 0.99 L_nom - m, t_pre + 1.01 L_nom + m] opens, so echoes of the preamble are not taken as packets. Inside the window both references are correlated, interleaved, so a preamble that starts in the window is not lost. When both references peak at the same position inside a postamble window, only the larger normalized peak is kept and a tie goes to the postamble, so a host that loads one waveform as both references still gets every packet. At most two packets are open. A window that closes without a postamble peak gives a timeout event.

Jobs and the Doppler scale
--------------------------

At the postamble peak the sequencer computes M = t_post - t_pre in 1/256 samples and, with one sequential division, the ratio 1 + a = M / (256 L_nom) with 32 fractional bits. From it:

- the resampler step OSR (1 + a), with 32 fractional bits;
- the carrier Doppler step. A packet dilated by 1 + a arrives with its carrier at fc / (1 + a), so after mixing with fc the ring samples turn by -a / (1 + a) fc / fb cycles per fb sample. The job holds that step, -(a / (1 + a)) (fc / fb) = (1 / (1 + a) - 1) (fc / fb), from the second division 256 L_nom / M and fc / fb = nco_word 2 R / 2^32, and the resampler removes it before its filter. Measured at the output rate the same turn is -a fc / B per sample;
- the corrected peak times t - sweep_delay a, where sweep_delay is the host-set peak shift per unit scale of a reference whose correlation peak moves with a frequency offset (a chirp). It is zero for references without that bias;
- the input position of output 0, t_pre + (d0 - OSR Lpc)(1 + a).

A job record holds these values, t_pre, t_post, the active channel mask, the status and a copy of every active configuration field and table bank select. Processing units read only the job record. The queue is four deep. A timeout, an overrun or a capture gap still creates a job, with its status and no processing, so the host sees it in the descriptor ring. A packet that closes while the queue is full is dropped, counted in DROP_PACKETS and reported, and its claim is released.

Jobs run one at a time in arrival order. A job starts when the head of the queue has a prefetched descriptor and the committed pointer covers every frame that its blocks will read. A job with the refinement pass also reads the postamble span, which ends about W_r samples after the postamble. It starts without waiting for that span, and the resampler waits on the committed pointer for those frames while the preamble span is processed. A drop in the span or a capture stop before it is written ends that wait, and the job completes with OVERRUN or CAPTURE_GAP (see Errors and abort). Each open packet and queued job holds a ring claim. It starts at the preamble minus the filter margin and the largest sweep-bias correction, and with the refinement pass also minus W_r and the four fine-timing lags at the largest 1 + a and half the prototype, rounded down to a burst. The scale is not known while the packet is open, so every term is taken at its worst case over the scales that the postamble window with its margin can produce, and a commit rule bounds that margin (see Packets under the job sequencer). The protection pointer is the oldest claim, and it advances block by block as the resampler finishes with the samples. A claim is released at abort, timeout, drop and completion.

Refinement pass
~~~~~~~~~~~~~~~

The detector's peaks give a coarse interval, good to about 1e-4 at fc/B = 35, because the hydrophone sum has no array gain and the received sweep overlaps its reference only in part. When the mode sets ``refine_enable``, eu_job_seq runs a second pass before the first block of the job. The resampler reads a span around each coarse peak from every active channel with the coarse scale and the carrier Doppler removed, eu_dop_refine correlates each channel of each span against its reference over a window of lags, and eu_job_seq recomputes M, the scale, the carrier steps and the block start from the two refined peaks. The reference model carries out the same steps in ``refine.refine_profile``.

Below, t_pre and t_post are the coarse times of the job record (sweep bias removed), a is the coarse scale, L the length of the span's reference and W = W_r the refinement window.

**Spans.** Sample j of the span of channel h, j = 0 to L + 2W - 1, is the resampler output at the input position ::

   p(j) = t_c + (j - W)(1 + a)

with t_c = t_pre for the preamble span and t_c = t_post for the postamble span. The step 1 + a has the 32 fractional bits of the block pass, so the output runs at rate fb. The ring samples are turned by the job's carrier step cd_step_in ahead of the filter, as in the block pass, and the prototype is the mode's own. Sample j = W is therefore the coarse start of the reference. The phase origin of the carrier rotation may differ between spans and channels, because only magnitudes are compared across them.

**Correlation and profiles.** With r(k) the stored 8-bit reference of the span (k = 0 to L - 1) and y_h(j) the span of channel h, the lag correlation and the profile are ::

   c_h(l) = sum over k of y_h(W + l + k) conj(r(k)),   l = -W to W
   P(l)   = sum over active h of |c_h(l)|^2

The active channels are those of the job's channel mask (``hydro_mask`` less the channels flagged by channel health), not det_mask.

**Same-path alignment.** The two profiles are compared as amplitudes above a floor. With P_max the largest entry of the profile, each entry counts as ::

   A(l) = max(0, sqrt(P(l) / P_max) - 1/4)

For every shift d from -W to W ::

   S(d) = sum over l of A_pre(l) A_post(l + d),   over the l where both lags lie in -W to W

The first d, counting up from -W, with the largest S(d) is the alignment d*. Amplitudes are used instead of powers so that one strong path cannot outweigh the others. Two paths of amplitudes 1 and b at one end and a and 1 at the other keep the alignment on one path while a + b > 1 + 1/4, so a symmetric swap between the ends is tolerated up to 4.1 dB for isolated peaks. The model keeps two paths 16 lags apart on one path up to a swap of about 3.75 dB, where their sidelobes overlap.

The floor keeps the block data beside each reference out of the scores. Over a window wider than the reference, the preamble profile also covers the data after the preamble and the postamble profile the data before the postamble. Data correlates with a reference as noise does, so there each profile has a broad plateau with a mean near 1 / (L g^2 rho) of the largest entry, where g^2 is the share of the received power in the strongest path and rho = S / (S + N). Summed without a floor, the products of the two plateaus (amplitudes near (L g^2 rho)^-1/2) outweigh the product of the two peaks once they overlap on more than about L g^2 rho lags, at a negative shift that the interval bound below can still allow. With the floor, a plateau entry counts only where its amplitude exceeds a quarter of the peak's, that is within 12 dB of the strongest path. For a reference of L samples this leaves the plateau's mean L g^2 rho / 16 below the floor, 7.8 dB at L = 128, g^2 = 1 and rho = 0.76 (5 dB per hydrophone), and a plateau entry that still crosses it counts only by its excess. Paths more than 12 dB below the strongest path of their end do not take part in the alignment. They can still be chosen below, where the full powers are compared.

**Path choice.** The candidates are the lags l with \|l\| <= W - 4 and \|l + d*\| <= W - 4. The chosen path is the first l0 with the largest P_pre(l0) + P_post(l0 + d*). Each end then takes the first largest entry of its own profile within two lags of its position, l_pre among l0 - 2 to l0 + 2 and l_post among l0 + d* - 2 to l0 + d* + 2, both limited to \|l\| <= W - 4.

**Fine timing.** For each end and each active channel, the nine values c_h(l_e - 4) to c_h(l_e + 4) are interpolated at the 33 offsets f/16, f = -16 to 16, with the detector's 8-tap fractional-delay taps ::

   y_h(f) = sum over i of h(φ, i) c_h(l_e + k - 3 + i),   k = floor(f / 16),   φ = f mod 16

where values outside l_e - 4 to l_e + 4 count as zero. The fine grid is G(f) = sum over active h of \|y_h(f)\|^2. Its first largest point f* and, unless f* is -16 or 16, the vertex offset v = 8 (G(f* + 1) - G(f* - 1)) / (2 G(f*) - G(f* - 1) - G(f* + 1)), rounded to nearest with halves away from zero (v = 0 when the denominator is not positive), give the fine offset ::

   u_e = 16 f* + v     (1/256 sample, -256 to 256)

**New interval and scale.** In ring samples, with the coarse ratio 1 + a ::

   t_pre'  = t_pre  + (l_pre  + u_pre / 256)(1 + a)
   t_post' = t_post + (l_post + u_post / 256)(1 + a)
   M' = t_post' - t_pre',   1 + a' = M' / L_nom

The ratio, the inverse ratio, rs_step and the carrier steps then follow from M' as in the coarse case. The residual scale a' - a still moves both sweeps by sweep_delay (a' - a). This cancels in M' but not in the block start, so the job's preamble time and start are ::

   t_pre'' = t_pre' - sweep_delay (a' - a),   rs_start = t_pre'' + (d0 - OSR Lpc)(1 + a')

**Interval bound.** The commit rule of the window makes W_r cover OSR·Lg, the largest split between coarse peaks on different paths, plus a coarse peak error of 32 samples (see the window rule below). The coarse interval cannot be off by more than that, so a refined interval that moves further is refused. When ::

   |(l_post + u_post / 256) - (l_pre + u_pre / 256)| > OSR Lg + 32

the pass answers RefineNoPeak and the job keeps its coarse values. A refined scale therefore lies within (OSR Lg + 32)(1 + a) / L_nom of the coarse one. In the design review's case of a faded direct path (B 96 kHz, OSR 2, N 1,024, Lg 256) the surface path lies 384 fb samples after the direct path, well inside the bound of 544, so that case still refines.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Rule or value
   * - W_r
     - host-set in REFINE, see the window rule below
   * - lags
     - -W_r to W_r, peaks only within W_r - 4 of zero
   * - alignment shifts
     - -W_r to W_r on amplitude profiles less a floor of a quarter of the peak amplitude, first largest
   * - peak reach around the chosen path
     - ±2 lags
   * - fine grid
     - 33 points at 1/16 sample, detector taps, sum of \|y_h\|^2 over active channels
   * - result
     - 1/256 sample per end, vertex rounded to nearest, halves away from zero

**Window rule.** The spans are centred on the corrected coarse times, and the sweep-bias correction carries the coarse scale error into both centres. A coarse error δa moves both centres by sweep_delay δa, the same at both ends. With the references of the Doppler trials at 140 kHz, δa is normally below 1.2e-4 and the shift below 3 samples. When the coarse peaks sit on different paths s samples apart, δa = s / L_nom, so both centres move by s sweep_delay / L_nom and the spans are read with a scale that is off by as much. The pass recovers such a case only while both paths stay inside the window ::

   s (1 + sweep_delay / L_nom) + 4 <= W_r

With those references sweep_delay / L_nom is 6.6, so a window of 160 covers splits up to 20 samples, which includes the 16-sample two-path case of the trials, and a split across the whole guard (s = OSR Lg = 128) would need a window near 980. The commit rule holds W_r at or above OSR Lg plus a coarse peak error of 32 samples (rule 16 in the interface specification). Wider splits rely on the detector's same-path rule.

**Cost.** The pass runs before the first block, so its cycles add to the latency of the packet's first block. They grow with the product of window and reference length, and the figures of the design are given with eu_dop_refine below.

Packet half
-----------

Each block goes through four stages, and the stages work on different blocks at once.

Resample
~~~~~~~~

Output n of the job (rate B) lies at input position t_pre + (d0 + OSR (n - Lpc)) (1 + a), kept by a phase accumulator with 32 fractional bits that runs across the blocks of a job, so the output count and final phase over a packet match the exact ratio. Input frame i is first rotated by exp(-j 2 pi c (i - i0)), where c is the job's carrier Doppler step per fb sample and i0 the integer part of t_pre, which removes the carrier Doppler ahead of the filter. Without this step a band shifted by a fc would be cut by the filter's transition band, which at fc = 140 kHz, B = 4 kHz and \|a\| = 1% loses a third of the subcarriers. The prototype has 65 phases of up to 64 taps, host-loaded, with coefficients interpolated linearly between phases once per output and shared by the eight channels. The host designs it for 60 dB image rejection at the mode's OSR.

Block b's window holds outputs b (N + Lg) to b (N + Lg) + N + Lg - 1, which start Lpc samples before the block's nominal start. Paths from Lpc before the sync path to Lg - Lpc after it fall inside the guard.

Residual CFO and demodulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With w[m] the block window of one channel, a candidate offset e (in subcarriers) rotates it to v[m] = w[m] exp(-j 2 pi e m / N). For ZP the FFT input is z[m] = v[m] + v[m + N] for m < Lg and v[m] otherwise. For CP it is z[m] = v[m + Lg]. The null energy of a candidate is the sum of \|Z[k]\|^2 over null bins and active channels. The grid has up to 32 host-set candidates spaced at most 1/2 subcarrier, and the best is refined to 1/256 subcarrier by a Fibonacci search (the integer form of golden-section search) that starts from the best candidate and takes at most 12 further evaluations.

The demodulation pass applies the chosen offset, writes Y of every active channel to scratch with a block exponent, writes the pilot array Y[k0 + p Dp] / s_p (s_p the pilot symbol), and writes the mean null-bin energy of each channel as its noise variance. Map entries that disagree with the comb are flagged in the block statistics.

OMP
~~~

Atom q, for q = 0 to Lg O, is the delay q / O samples at rate B, with pilot response exp(-j 2 pi (k0 + p Dp) q / (O N)) on the signed pilot subcarrier k0 + p Dp. The correlation of the residual with every atom is, up to a phase per atom, an IFFT of F = O N / Dp points of the residual zero-padded from P, so the argmax over atoms not yet chosen needs one transform per iteration. The R factor of the chosen atoms is extended in floating point, and Q is never stored. The Gram entries of a new atom are sums of P twiddle phasors, forward substitution gives the new column of R, and a reciprocal square root gives the diagonal. The residual energy E is updated as E - \|z_k\|^2, which cannot increase. The loop stops at S_max atoms or when E falls below eta P sigma^2. The 18-bit phasors lie within 2^-16 of the exact atoms and enter both the projections and the residual, so to first order E after k atoms is within 2^-14 k \|y\|^2 of the exact residual energy when the atoms are well apart, and further from it near the dependence floor. At high SNR that can be a large part of the threshold, and a block whose exact residual energy lies within this bound of eta P sigma^2 may stop on either side of it. The gains come from back substitution, the next residual r = y - A x is summed directly at the P pilots, and H over all N subcarriers is written to scratch as sums over the chosen paths, H(f) = sum x_i exp(-j 2 pi f q_i / (O N)) for signed f, stored in bin f mod N.

Two invariants are checked by assertion in every run: the residual energy never increases, and no atom is picked twice.

Combine and demap
~~~~~~~~~~~~~~~~~

For each data subcarrier the combiner forms num = sum H* Y / sigma^2 and den = sum \|H\|^2 / sigma^2 over the active channels and takes x = num / den with a pipelined reciprocal. The max-log LLR of bit b is::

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
     - frames dropped and counted in DROP_FRAMES, packets they touch complete with OVERRUN, interrupt, a running refinement pass that still reads them stops and drains
   * - framing error, FIFO overflow or TDM reset
     - gap counted, open packets and jobs that read frames from both sides of the gap complete with CAPTURE_GAP, interrupt
   * - CTRL.CAPTURE_EN cleared
     - at the first ADC frame discarded: queued jobs and a running refinement pass that need frames not yet written, and jobs that read frames from both sides of the stop, complete with CAPTURE_GAP and no block, claims released, packets still open when capture resumes complete with CAPTURE_GAP
   * - AXI error on a job's traffic
     - the job stops issuing, drains what is outstanding, completes with AXI_ERROR
   * - AXI error on a ring write
     - ring error interrupt, the frames count as dropped in DROP_FRAMES
   * - AXI error on a descriptor fetch
     - the sequencer halts with a global error until the host clears it, interrupt
   * - no descriptor when a job reaches the head
     - the job waits, status bit and interrupt, claims hold
   * - host abort
     - the running job stops, drains its bursts, completes with ABORTED, queued jobs go on
   * - job watchdog expires
     - as abort, with TIMEOUT
   * - packet closes while the job queue is full
     - packet dropped and counted in DROP_PACKETS, claim released, interrupt
   * - refinement pass finds no usable peak, or a span or block read would start below frame 0
     - the job runs with its coarse times, counted in REFINE_NO_PEAK
   * - commit breaks a range rule
     - commit refused, shadow set kept, COMMIT_STATUS names the rule

No AXI transaction is ever abandoned. A job that stops early drains its bursts before its descriptor is written back.

Known limits of this release
----------------------------

Jobs run one at a time, so a short packet queued behind a long one waits for it, and its latency can exceed its own air time. Decoding two packets concurrently is later work.

With the refinement pass, a job cannot complete before the last W_r fb samples of its postamble span have arrived, so a window set far above the commit rule's lower bound of OSR·Lg + 32 can make a short packet miss the latency target. At the lower bound the wait is shorter than the air time of one block, which is OSR·(N + Lg) samples.

Unit details
------------

The sections below give each unit's own processing, formats and measured figures.

Capture chain and ring writer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The capture chain turns the four TDM lines into complex baseband frames in the core clock. The
deserializer (``eu_tdm_rx``) runs on the bit clock and writes one ADC frame of eight 24-bit samples
per TDM frame into an asynchronous FIFO. On the core side the DDC (``eu_ddc``) mixes every
channel with one shared NCO, decimates it by a fifth-order CIC and a compensating FIR, and emits
one ``eu_bb_frame_t`` per baseband sample. The channel health monitor (``eu_chan_health``) watches
the raw samples. The ring writer (``eu_ring_wr``) packs the baseband frames into bursts of the DRAM
ring and owns the committed pointer.

TDM interface
^^^^^^^^^^^^^

Each of the four data lines carries two 32-bit slots per frame, so a frame is 64 bit clocks long.
Data and frame sync are sampled on the rising edge of ``tdm_bclk_i`` and sent MSB first.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Description
   * - ``tdm_bclk_i``
     - in
     - bit clock, 24.576 MHz nominal, asynchronous to ``clk_i``
   * - ``tdm_rst_ni``
     - in
     - active-low reset of the bit-clock domain, asynchronous assertion
   * - ``tdm_fsync_i``
     - in
     - frame sync, high for exactly one bit clock, sampled together with the MSB of slot 0
   * - ``tdm_data_i[3:0]``
     - in
     - one data line per pair of channels

.. list-table::
   :header-rows: 1

   * - Bit clock of the frame
     - Line ``l`` carries
   * - 0 (frame sync high)
     - bit 31 of slot 0
   * - 0 to 31
     - slot 0, bits 31 down to 0
   * - 32 to 63
     - slot 1, bits 31 down to 0

Bits 31 to 8 of a slot are the signed 24-bit sample and bits 7 to 0 are ignored. Slot ``s`` of
line ``l`` is channel ``c = 2l + s``, and sample ``c`` of ``eu_adc_frame_t`` holds it.

Framing
"""""""

The deserializer locks on the first frame sync after reset. Once locked it expects the next sync
exactly 64 bit clocks after the previous one.

- A sync at any other bit position is an early sync. The partial frame is dropped and the
  deserializer restarts the frame at that sync.
- A missing sync at bit 64 is a late sync. The deserializer unlocks and waits for the next sync.
  The frame before it was complete and is kept.

Each early or late sync gives one ``health_o.frame_err`` pulse and one capture gap. A line that
falls silent therefore reports exactly one late sync.

Resets
""""""

The deserializer, the FIFO and the event crossings leave reset only when both ``tdm_rst_ni`` and
the core reset are released. The bit-clock side is released through a two-flop reset
synchronizer, so the first frame sync that is taken is the one sampled on the third rising edge of
``tdm_bclk_i`` after the later of the two resets is released. The core side is released on the
third rising edge of ``clk_i`` after it, through the catch flop and two synchronizer stages below.

- A TDM reset alone flushes the FIFO, drops the frame in progress and any frame not yet read by the
  DDC, and gives one capture gap when the core sees the reset. The DDC keeps its state and its frame
  index.
- The core side sees a TDM reset only on its own clock edges. One flop cleared by the reset catches
  it, and two more take it into ``clk_i``, so the FIFO's read side and the event crossings enter
  reset two or three core edges after ``tdm_rst_ni`` falls. Until then the DDC may still read
  frames that were complete before the reset.
- A core reset alone resets the DDC, the health monitor, the gap counter and the frame index to 0.
  The deserializer is reset with it and writes again from the first frame sync after release. A
  core reset is not counted as a gap.

Capture events
""""""""""""""

``health_o.gap`` pulses for one core cycle for each framing error, each frame lost to a full FIFO
and each TDM reset, and ``gap_count_o`` counts the pulses from the last core reset. Events that
fall in the same core cycle give one pulse. The events cross from the bit clock as toggles, so the
counts are exact only while the core clock is at least twice the bit clock.

DDC
^^^

Number formats
""""""""""""""

.. list-table::
   :header-rows: 1

   * - Stage
     - Format
     - Rule
   * - ADC sample ``x``
     - signed 24 bits
     - from the slot
   * - NCO phase ``p``
     - unsigned 0.32 cycles
     - 0 after core reset, advanced by ``nco_word`` after each frame
   * - oscillator ``cos``, ``sin``
     - signed 18 bits, amplitude 131,056
     - table and first-order step, below
   * - mixer output
     - signed 24 bits
     - ``I = (x·cos + 2^16) >> 17``, ``Q = (x·(-sin) + 2^16) >> 17``
   * - CIC state
     - 54 bits, modulo 2^54, low bits pruned
     - five integrators, five combs of delay 1, pruning below
   * - FIR input ``u``
     - signed 18 bits
     - ``sat18(cic >> (cic_shift + 6))``, arithmetic shift
   * - FIR tap ``h``
     - signed 18 bits, 1.17
     - table TblDdcFir, bank ``fir_bank``, word index = tap, data[17:0]
   * - FIR sum
     - signed 41 bits
     - exact
   * - output I, Q
     - signed 16 bits
     - ``sat16((sum + 2^18) >> 19)``

Every shift is arithmetic (rounding toward minus infinity) and every saturation clamps to the
signed range of the stated width.

Oscillator
""""""""""

One phase serves all eight channels, so the array stays coherent. The ``n``-th frame taken after
a core reset is mixed with phase ``p_n``, with ``p_0 = 0`` and ``p_(n+1) = p_n + nco_word`` modulo
2^32. Discarded frames do not advance the phase, unlike the CIC frame count below. The
oscillator splits the phase into a 10-bit table index ``i = p[31:22]`` and a 12-bit fraction
``f = p[21:10]``. A quarter-wave table of 257 entries, ``T[k] = round(131056·sin(πk/512))``, gives
``sin0`` and ``cos0`` of the index by quadrant symmetry, with ``q = i[9:8]`` and ``j = i[7:0]``.

.. list-table::
   :header-rows: 1

   * - ``q``
     - ``sin0``
     - ``cos0``
   * - 0
     - ``T[j]``
     - ``T[256-j]``
   * - 1
     - ``T[256-j]``
     - ``-T[j]``
   * - 2
     - ``-T[j]``
     - ``-T[256-j]``
   * - 3
     - ``-T[256-j]``
     - ``T[j]``

The fraction then adds a first-order step with ``d = (f·51472 + 2^13) >> 14`` (the step angle in
units of 2^-21 rad, 51,472 being 2π in 3.13):

- ``sin = sin0 + ((cos0·d + 2^20) >> 21)``
- ``cos = cos0 - ((sin0·d + 2^20) >> 21)``

The error vector is at most 3.5 LSB of the 18-bit amplitude (-91 dB), and the largest spur we
found over several frequency words is -104 dBc. The table is a generated constant,
``rtl/capture/eu_ddc_sin_rom.sv``, written by ``rtl/capture/gen_sin_rom.py``.

CIC and FIR
"""""""""""

Frames are counted from the core reset, and the count ``n`` includes the frames discarded while
``enable_i`` is low, so the decimation grid depends on the core reset alone and not on when
capture is enabled. The integrator outputs of frames with ``n mod R = R - 1`` enter the combs
(``R = cic_ratio``, 0 is taken as 1), that is frames ``R-1, 2R-1, ...``. ``R = 1`` passes the
mixer output unchanged, any ``R`` from 1 to 64 is allowed, and the CIC gain ``R^5`` is removed by
``cic_shift``. The remaining fine gain and the droop belong in the FIR taps. The 54-bit adds are
split into two 27-bit halves with a registered carry, and the high half runs one cycle behind the
low half.

The low bits of every stage are pruned after Hogenauer. Each stage clears the low bits of its
input before it adds, 5 bits at the first integrator and 6 at every later stage, and keeps and
adds only the rest, so a pruned bit is never stored. For a stage j we take the most bits whose
truncation noise, carried to the comb output, stays within its share of the output's own
truncation noise (2^(cic_shift + 6))^2 / 12. The widths must serve every R from 2 to 64 with
``cic_shift = round(5 log2 R)``, and R = 2 allows the fewest bits.

.. list-table::
   :header-rows: 1

   * - R
     - Bits allowed, integrators 1 to 5
     - Bits allowed, combs 1 to 5
   * - 2
     - 5, 6, 6, 6, 5
     - 5, 6, 7, 8, 8
   * - 3
     - 5, 7, 7, 8, 8
     - 8, 9, 10, 11, 11
   * - 8
     - 6, 9, 11, 13, 14
     - 15, 16, 17, 18, 18
   * - 64
     - 7, 13, 19, 23, 28
     - 30, 31, 32, 33, 33

A stage after one that pruned 6 bits adds no noise of its own, so the fifth integrator and the
first comb may keep 6 although R = 2 allows them 5. At R = 1 the pruning noise would exceed the
output's, so each stage then adds nothing and forwards its input, with the bits that the stage prunes cleared, and keeps that value as its state. No stage prunes more than the 6 bits that the output shift
removes at ``cic_shift`` = 0, so ``R = 1`` still passes the mixer output unchanged. The frame's
ratio travels with it through the stages as a tag bit. Against the unpruned CIC the outputs of the
``capture_ddc`` cases at R = 2, 3 and 24 differ by at most 1 LSB, 0.18 to 0.32 LSB rms, and the
R = 1 cases are identical. The pruning removes 59 of the 540 state bits of a stream, and larger R
would allow far more, but a width that varies with R would need a shifter between every two
stages.

Comb output ``u[j]`` belongs to frame ``(j+1)R - 1`` counted from the core reset, and output
``m`` is

``y[m] = sum over k = 0..31 of h[k]·u[2m + 1 - k]``, with ``u`` zero before the first comb output.

An output is therefore produced by each taken frame with ``n mod 2R = 2R - 1``, which is a comb
output with odd ``j``. If the first frame taken after an enable is frame ``n`` from the core
reset, its first comb output is ``u[j0]`` with ``j0 = ceil((n + 1) / R) - 1``, and the first
output follows at ``j0`` if that is odd and at ``j0 + 1`` otherwise. For example, at ``R = 2`` a
capture enabled on frame 6 takes ``u[3]`` from frame 7 and produces ``y[1]`` there, with index 0
because the index counts the outputs produced. A discarded frame enters neither the integrators
nor the FIR history. The equation above therefore holds exactly for the first enable after a
core reset, with ``u`` zero for every comb index before ``j0``. After a later enable the
integrators resume from their held state and the FIR history still holds the comb outputs taken
before the disable, so the first 32 comb outputs are a transient that the settling gap covers.

The rule uses the ratio in force for each frame, including the reset value of 1 before the host
sets the mode. When ``cic_ratio`` changes, the DDC stops reading the FIFO for about 50 core cycles
while a serial divider finds ``n mod 2R`` for the new ratio, so the grid after the change is the
one that the new ratio would have had since the core reset. A 48-bit frame count keeps this
exact for years at any supported frame rate.

The output rate is ``fb = fs / (2R)``. ``bb_frame_o.index`` counts output frames from 0
after a core reset and is the time base of the whole block. The FIR history is cleared during the
first 128 core cycles after reset, and frames wait in the FIFO meanwhile.

Changes of ``nco_word``, ``cic_ratio``, ``cic_shift`` and the taps take effect at the next frame
(the taps at the next multiply), without a restart, so the host must leave the settling gap given
under configuration. While ``enable_i`` is low, ADC frames are read from the FIFO and discarded.
A frame read while ``enable_i`` is low produces no baseband frame, but a taken frame still produces
its output when its FIR pass ends after the fall. The index then holds until capture resumes.
A taken frame that completes an FIR pair gives its output at most 133 core cycles after the take,
for a frame that waits for the whole FIR pass of the previous pair. The DDC reports a stop of
capture on two flop outputs, which eu_capture passes out as ``bb_skip_o`` and ``bb_next_index_o``.

.. list-table::
   :header-rows: 1

   * - Port
     - Timing
     - Meaning
   * - ``skip_o``
     - one-cycle pulse in the cycle after the discard
     - the first ADC frame discarded since ``enable_i`` was last high. There is no pulse before
       capture was first enabled after a core reset, and none if ``enable_i`` rises again before a
       frame is discarded.
   * - ``next_index_o``
     - every cycle, for the cycle before
     - ``bb_frame_o.index`` plus the outputs that taken frames still owe, with the frame on
       ``bb_valid_o`` counted as owed. With ``skip_o`` it is the index G of the stop. It never
       decreases.

``health_o.gap`` is registered one cycle after its event as well, so in the cycle of the pulse
``bb_next_index_o`` holds the value for the cycle in which the event was seen. A frame taken in
that cycle and the frames still in the FIFO count as after the gap.

Throughput
""""""""""

The sixteen real streams share one mixer multiplier and one CIC pipeline, one stream per cycle, so a
frame takes 17 core cycles to issue. The FIR has eight lanes (one per channel, I then Q) and spends
64 cycles per output. A frame that completes an FIR input pair waits until the previous output has
started. The DDC therefore needs 17 core cycles per ADC frame for ``R >= 2`` and 65 cycles per pair
of frames (33 per frame) for ``R = 1``, against about 860 core cycles per frame at the real clocks.
The bit clock may run up to the core clock, and the limit of half the core clock comes from the
event crossing, not from the DDC.

Storage
"""""""

The eight lanes share one eu_ram_1r1w history of 128 words of 144 bits, with channel c in bits
18c + 17 to 18c. Words 0 to 63 hold the I inputs and words 64 to 127 the Q inputs. The inputs of
channels 0 to 6 wait in registers, and each word is written in the cycle that brings the input of
channel 7, so one write port is enough. A word is therefore complete before the FIR job that reads
it can start.

The taps of both banks are one eu_ram_1r1w of 64 x 18 bits, word 32 b + k for tap k of bank b. It
is read in the same cycle as the history and is not cleared by a reset, so the host must load the
taps of the selected bank before it enables capture. A tap written in the cycle it is read takes
effect at the next read.

Synthesized alone with ``DESIGN=eu_capture NUM_CORES=1 bash syn/run_flow.sh synth`` and timed at
WC with ideal clocks, the capture unit has 117,214 cells and 15,083 um² of logic, with three
fakeregfile_128x64 (history) and one fakeregfile_64x64 (taps), 1,055 um² in all. The worst setup
slack at 333 MHz is +634 ps, from ``mode_i`` into the health window (+1,720 ps between flops).
The ten CIC stages take 54,494 cells, against 64,712 before the pruning, and the rest of eu_ddc
43,397 cells.

Channel health
^^^^^^^^^^^^^^

The health monitor scans the eight samples of every processed ADC frame. A window is
``2^health_log2`` frames.

- The clip count of a channel is the number of samples with ``|x| >= clip_level`` in the window,
  held at 2^17 - 1.
- The energy of a channel is the sum of ``(x >> 8)^2`` over the window (``x >> 8`` is a signed
  16-bit value), held at 2^32 - 1.

At the end of each window ``clip`` is set for a channel whose count is above ``clip_limit`` and
``dead`` for a channel whose energy is below ``dead_floor``. ``health_o.dead`` and
``health_o.clip`` are levels that hold the flags of the last complete window and are 0 after a
core reset.

Ring writer
^^^^^^^^^^^

Layout
""""""

Frame ``f`` is stored at ``ring_base + 32·(f mod 2^ring_log2)`` as two 16-byte beats.

.. list-table::
   :header-rows: 1

   * - Bytes of the frame
     - Beat
     - Content
   * - 0 to 15
     - first
     - channels 0 to 3, four bytes each
   * - 16 to 31
     - second
     - channels 4 to 7, four bytes each

In the four bytes of a channel, bits 15 to 0 hold I and bits 31 to 16 hold Q, both signed 16-bit.

Bursts
""""""

Eight frames with the same ``f >> 3`` form one INCR burst of 16 beats at a 256-byte aligned
address, so no burst crosses the ring end or a 4 KB line. The writer buffers up to
``2·MemOutstanding`` bursts, rounded up to a power of two (eight at the default configuration), in
a 128-word RAM and raises
``aw_valid`` only when the whole burst is buffered and its first beats are on the way to W, so W
never stalls once AW is taken. A burst holds its buffer from its first frame until its B response.
A burst is written once its eighth frame has arrived, so the last frames before capture stops wait
for the next frames.

Committed pointer
"""""""""""""""""

``commit_ptr_o`` is a frame index. Every frame below it is either in DRAM with an OKAY B response
or was reported dropped. It moves in whole bursts, in order, only on B responses and past dropped
bursts, and it never moves back. Without a claim, a B latency longer than the ring allows a newer
frame to replace one that is not yet committed, so only claimed frames are certain to be intact.

Protection
""""""""""

While ``protect_valid_i`` is high, frame ``f`` is never written if
``f >= protect_ptr_i + 2^ring_log2``, because its slot still holds a claimed frame. The rule must
hold for any alignment of the pointer, because claims start on any frame (only the widened claims
of the refinement pass are rounded down to a burst) and the running job's claim advances by
blocks. The writer therefore compares the burst's last frame with the limit, and a burst that
fails is not issued at all. Up to seven frames below the limit are lost with it, which costs
nothing, because a drop is reported for the whole burst anyway. Every beat that is written has all
its strobes set. The check relies on the protection pointer never moving back while it is valid.

A burst is compared twice. The first compare is made once the burst is complete, and a burst
refused there never reaches the AW stage. A claim can appear after that compare, so the burst is
compared again while it waits for its AW. ``aw_valid`` leaves a flop that is loaded from the cycle
before, and it rises only if in that cycle one of two cases held:

- ``protect_valid_i`` was low, or
- ``protect_valid_i`` had been high for two cycles and the burst's last frame was below the limit
  taken in the first of them.

A claim that appears, either from no claim or after a release, therefore holds a waiting AW for two
cycles, and after a release the AW rises one cycle later than the release. A burst that fails this second compare is voided. Its AW is never raised, its beats are
discarded from the output FIFO without being shown on W, and it is reported like a refused burst,
so it adds eight frames to DROP_FRAMES, raises the overrun interrupt and marks the packets and
jobs whose claim it touches. W beats are shown only after their own AW has been taken. The
next AW waits until the voided beats have left the FIFO, so W stays back to back after every AW.

An AW that is already raised must stay raised until it is taken, so a claim that appears under it
cannot stop it. Because the AW flop is loaded a cycle ahead, a claim that appears in the first cycle
of an AW counts as appearing under it. If the claim is still high when that AW is taken and the
burst has not passed the second compare against it, the burst is reported lost although it is
written. A burst whose AW was taken before the claim appeared is written and reported as usual.

W beats leave through a register of their own. A beat may enter it in the cycle its AW is taken,
so the first beat of a burst still follows its AW by one cycle and the beats of a burst stay back
to back. The proof of the protection rule (``ring_wr.sby``) treats an AW first shown in the first
cycle of a claim like one shown before the claim, and it carries the step that ``aw_valid`` is high
only while a burst waits for its AW.

Drops and errors
""""""""""""""""

``drop_o`` pulses once per burst that lost its frames, with ``drop_index_o`` set to the index of
the burst's first frame (a multiple of 8). A burst loses all eight frames when the protection
check refuses it or voids it at its AW, when a claim appears under its raised AW as described
above, when its B response is not OKAY, or when its first frame arrives while every buffer is
busy. Protection and B-error reports come in burst order as the committed pointer
passes the burst. A B response other than OKAY also pulses
``error_o`` once.

A buffer is busy from the burst's first frame until its B response, so with frame period ``T`` the
writer drops nothing while the B response of each burst arrives within ``57·T`` of its last frame
(about 290 µs at ``fb = 192`` kS/s).

Synthesized alone with ``DESIGN=eu_ring_wr bash syn/run_flow.sh synth`` (ASAP7, 333 MHz), the
writer with registered AW and W valids has 13,778 cells (13,082 before, most of the difference
being the 128-bit W register), the same two fakeregfile_128x64 macros, and 1,124 ps of setup slack
at the slow corner with the reset trees cut.

Measured results
^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
     - Test
   * - DDC output against the bit-exact NumPy model with the pruned CIC, ``R = 1, 2, 3, 24``
     - every frame identical, sixteen cases on two seeds
     - ``capture_ddc``
   * - ``enable_i`` falling 0 to 68 cycles after the FIR pass of a taken frame starts, ``R = 1, 2, 3``
     - that frame's output produced, every frame identical to the model
     - ``capture_ddc``
   * - ``nco_word`` and ``cic_ratio`` changed between two frames, output saturating
     - every frame identical to the model
     - ``capture_ddc``
   * - frames accepted with the bit period at 4, 13.56 (real ratio) and 0.8 core clock periods
     - every frame, no gap
     - ``capture_ddc``
   * - core cycles the DDC needs under backlog, ``R = 1``
     - 17 per frame, 48 for a frame that completes an FIR pair
     - ``capture_ddc``
   * - core cycles the DDC needs under backlog, ``R = 2``
     - 17 per frame
     - ``capture_ddc``
   * - TDM reset alone with two or more frames waiting in the FIFO, 32 phases against ``clk_i``
       (four of them on a rising edge), ``R = 1, 2, 3``
     - one gap per reset, only the last frames written before it lost, the index continuous,
       every output identical to the model, and the FIFO's empty flag changing only on ``clk_i``
       edges while the core runs
     - ``capture_tdm_reset``
   * - ``bb_skip_o`` and ``bb_next_index_o`` against the frames fed, ``R = 1, 2, 3, 24``, across
       TDM resets and across off periods of no frame, one frame, several frames and back to back
     - one pulse at the first discard of each off period and none otherwise, the next index equal
       to the outputs owed by the frames taken before it in every cycle and at every gap, at each
       stop equal to the model's outputs for the frames before the off period, and take to output
       at most 133 core cycles
     - ``capture_ddc``, ``capture_tdm_reset``
   * - framing errors, TDM reset, core reset, overflow, capture disabled
     - counted and resynchronized as specified, first sync after each reset taken, index held
       while disabled
     - ``capture_tdm``
   * - dead and clipping channel flags
     - set after one window, cleared one window after recovery
     - ``capture_tdm``
   * - B latency of 1,200 to 1,500 cycles, a frame every 30 to 50 cycles
     - no frame dropped
     - ``ring_wr``
   * - claim held 40 frames behind the writer
     - claimed frames intact in memory, later frames dropped and reported
     - ``ring_wr``
   * - claim held 37 frames behind the writer, limit off the burst grid
     - no beat of the burst that holds the limit, that burst and later ones dropped whole and
       reported, frames below it intact
     - ``ring_wr``
   * - B latency of 3,000 to 3,500 cycles, a frame every 16 to 20 cycles
     - whole bursts dropped and reported, no loss once the latency returns to normal
     - ``ring_wr``
   * - B errors, then a core reset with bursts in flight
     - one ``error_o`` pulse per error, frames reported dropped, clean restart from frame 0
     - ``ring_wr``
   * - claims that appear from 48 frames below to 24 above the oldest frame in the ring, three
       seeds
     - no AW past the limit, 21 to 30 bursts voided at the AW, and 15 to 18 AWs already raised
       when a claim appeared, 10 or 11 of them past its limit, all of these bursts reported dropped
     - ``formal_sva_ring_wr``

Preamble detector
~~~~~~~~~~~~~~~~~

eu_detector watches the sum of the selected hydrophones for preambles and postambles. It correlates
the sum against the host-loaded references on eight complex MAC lanes, tests each correlation
against a threshold normalized by the window energy, picks the peak in a hold window after the first
crossing and refines its time to 1/256 sample. It keeps at most two open packets and reports every
finding as one event to eu_job_seq.

Ports
^^^^^

============  =========  ==================================================================
Port          Direction  Meaning
============  =========  ==================================================================
enable_i      in         Detection on. Low closes every open packet (see below)
mode_i        in         Active configuration set, detector fields only, registered on entry
tbl_wr_i      in         Table writes, TblPreamble and TblPostamble are taken here
bb_valid_i    in         One baseband frame
bb_frame_i    in         Eight channels of 16-bit I and Q and the 48-bit frame index
evt_o         out        Event, valid for one cycle (eu_det_evt_t)
boundary_o    out        No packet open or about to open, registered (see Configuration)
ref_req_i     in         Reference read of the refinement pass (eu_ref_rd_req_t)
ref_rsp_o     out        Its answer (eu_ref_rd_rsp_t), see Reference read port
============  =========  ==================================================================

Normal operation
^^^^^^^^^^^^^^^^

Each frame is reduced to one complex sample x(n). The channels in det_mask are added and the sum is
shifted right by ceil(log2 k) for k selected channels (0 for one channel, 3 for five to eight), with
the arithmetic shift rounding toward minus infinity. The frame index of the frame is the sample's
time n.

The sample is written into a history of 4,096 entries. Beside each entry the detector stores the
cumulative energy C(n), the sum of I² + Q² over all samples since enable, modulo 2^44. The energy of
any window of L samples ending at n is C(n) - C(n - L) in the same modulus. A change of reference
length therefore takes effect on the next sample without a refill. The detector registers mode_i
once, so a new mode takes effect one cycle after it is applied.

A reference r of length L is loaded through tbl_wr_i as r(0) to r(L - 1), one sample per word at
the word index j, with I in data[7:0] and Q in data[15:8]. Words at index 4,096 and above are
ignored. The correlation at sample n is ::

   c(n) = sum over j of x(n - L + 1 + j) · conj(r(j)),   j = 0 to L - 1

and a crossing is declared where ::

   |c(n)|² >= θ · E_x(n) · E_ref,   E_x(n) = C(n) - C(n - L),   E_ref = sum of |r(j)|²

with θ = det_theta / 65,536. The comparison is made without division, in floating point with a
16-bit mantissa on each side. A window energy of zero never gives a crossing. The position of c(n)
is the start of the reference in the sample stream, n - L + 1, and every time the detector reports
is such a start position.

After a first crossing at position s the detector holds for det_hold further samples and takes the
position of the largest normalized metric \|c\|² / (E_x · E_ref) in positions s to s + det_hold.
An earlier sample wins a tie. The peak is final once the hold window has ended and four samples
past the peak have been correlated, because fine timing needs the correlation up to p + 4.

The detector correlates only what the packet state needs.

- With no packet open, only the preamble is correlated.
- After a preamble event, preamble detection is blanked for positions after the preamble peak and
  before the packet's postamble window opens, so that echoes of the preamble open no packet.
- The postamble window of a packet whose preamble peak is at position p is
  [p + L_nom - d - m, p + L_nom + d + m], with L_nom = l_nom, m = post_margin and
  d = floor(L_nom · 10,486 / 2^20) + 1, which is 0.01·L_nom rounded up.
- The postamble is correlated from 8 positions before the window opens until det_hold + 8 positions
  after it closes. Inside the window both references are correlated for every sample, the preamble
  first, so a preamble that starts inside a window is still found.

A postamble crossing counts only inside the window of an open packet. When the windows of both
packets hold it, it belongs to the older packet.

Fine timing
^^^^^^^^^^^

The detector keeps the complex correlation at the peak position p and the four positions on
either side. It interpolates this snapshot at the 33 offsets f/16, f = -16 to 16, with an 8-tap
fractional-delay filter ::

   y(f) = sum over i of h(φ, i) · c(p + k - 3 + i),   k = floor(f / 16),   φ = f mod 16

where samples outside p - 4 to p + 4 count as zero. The taps h(φ, i) are a Blackman-windowed sinc,
sinc(x)·w(x) with x = i - 3 - φ/16 and w(x) = 0.42 + 0.5 cos(πx/4) + 0.08 cos(πx/2), normalized to
unit sum per phase and held as signed 2.14 values. The table is generated by
rtl/detector/gen_fd_rom.py into eu_det_fd_rom.sv.

With P(f) = \|y(f)\|², the fine maximum is the first largest P(f). Unless it lies at f = -16 or 16, a
parabola through it and its two neighbours gives the vertex offset
8·(P(f+1) - P(f-1)) / (2P(f) - P(f-1) - P(f+1)) in 1/256 sample, rounded to nearest by an eu_div
division. The reported time is
t = 256·p + 16·f + vertex offset. The sweep bias of chirps is not corrected here.

Events
^^^^^^

=============  ====  ===========================================================================
Kind           pkt   t and metric
=============  ====  ===========================================================================
DetPreamble    slot  Preamble peak, opens the packet in a free slot
DetPostamble   slot  Postamble peak of the packet in that slot, closes it
DetTimeout     slot  256 times the last window position, metric 0, closes the packet
DetDrop        0     Preamble peak found while both slots were open, no packet is opened
=============  ====  ===========================================================================

When both slots are free, a new packet takes the one that was closed longer ago (slot 0 after reset),
so the job sequencer has the most time to finish with a closed slot before it is used again.

metric is \|c\|² / (E_x · E_ref) at the integer peak as unsigned 0.16, saturated at 0xFFFF. Events
leave in the order the detector decided them, one at a time, with at least one idle cycle between
two events. A packet times out once the postamble position of the newest sample is past its window
and no postamble crossing of that packet is still being held.

Special cases
^^^^^^^^^^^^^

Equal references. When the preamble and postamble peaks resolve within two positions of each other,
they are taken as one peak. The event is DetPostamble for the packet that owns the postamble
crossing, with the time and metric of the larger normalized peak, and a tie goes to the postamble.
No packet is opened from it, so a host that loads the same waveform twice loses no packet.

Different paths at the two ends. Two paths of similar mean power that fade independently can make
the preamble and the postamble peak on different paths, which shifts the interval by the path
spacing. The postamble peak is therefore taken on the path that gave the preamble peak.

- Each tracker keeps the profile \|c\|² of 64 positions from its first crossing, for every sample it
  takes until its peak is final. An open packet keeps its preamble's profile and the offset of the
  preamble peak in it.
- At a postamble peak, the preamble profile A and the postamble profile B are each turned into
  16-bit linear values against their own largest exponent, and the score sum over k of
  A(k)·B(k + l) is formed for lags l = -32 to 32. The first lag with the largest score wins.
- The same path lies at the preamble peak's offset plus that lag. The largest B within two positions
  of it, at offsets 0 to 59, becomes the postamble peak, and its metric and fine time are taken there.
  The correlation of the four positions before the first crossing is always available, because the
  postamble is correlated from eight positions before its window opens.
- The tracker's own peak stands when the preamble peak lies 64 or more positions after its first
  crossing, when no position qualifies, and for a peak merged with the preamble (equal references,
  preamble larger).

The alignment takes about 4,180 cycles, one more for each preamble profile write in the meantime,
and one postamble event waits for it. Note that aligning power
profiles finds the right lag only while the matched paths outweigh the two strongest ones. For two
paths whose powers swap between the ends, it fails once the swap exceeds 3 dB. The hold window must
cover the path spread, and paths further apart than 32 positions are not aligned.

Enable. With enable_i low the detector takes no frames, clears its history, drops any crossing in
progress and closes each open packet with DetTimeout, slot 0 first. Events already decided are still
sent. After enable_i rises, a reference of length L is correlated only once L + 1 samples have been
taken.

Configuration. boundary_o is high when no packet is open, no event is waiting, and no preamble
crossing is being held (the last condition is dropped while enable_i is low). The flag leaves a
flop, so eu_regs can apply a pending set in any cycle where it is high. To keep a late flag from
landing a commit inside a packet, the flop is set only when the boundary holds in the current
cycle and no decision is being queued and, while enable_i is high, no preamble hold window opens
on the next edge. A packet therefore never opens in a cycle where boundary_o is high, and an
assertion checks that the flag implies the unregistered boundary in every cycle. The flag rises
one cycle after the boundary begins and falls no later than before. The reference energy
E_ref is computed by one extra pass of L/8 cycles over the reference before the first correlation
that needs it, and again after any change of the bank or length and after any write into the bank in
use. A write into the bank in use while it is being correlated corrupts that correlation, so the host
must write only the other bank.

Reset. A core reset returns every control state to idle, closes nothing by event, and forgets the
history and E_ref. The reference tables are RAM and are not cleared, but a table write in the three
cycles before the reset can be lost, because the reset also clears the input register and the write
merge.

Throughput
^^^^^^^^^^

The correlator issues one group of eight reference samples per cycle, so a reference of length L
costs ceil(L/8) cycles per sample. A sample with both references costs ceil(L_pre/8) +
ceil(L_post/8) cycles with no gap between samples, and a sample with neither costs at least 8
cycles. Frames must not arrive faster on average than this. A 16-frame input FIFO absorbs the
extra L/8 cycles of an energy pass and short bursts. Event decisions, fine timing (about 300
cycles per event) and profile alignment (see Special cases) run beside the correlator and never
stall it.

Reference read port
^^^^^^^^^^^^^^^^^^^

The detector gives eu_dop_refine a read port into its four reference banks. A request names the table (``post``), the bank and the sample address. It is taken (``ready``) in any cycle in which neither the correlator nor the table-write merge uses that bank's RAM, so the correlator never waits for it. The merge holds a RAM for up to three cycles from a host write (see Storage). The data comes back two cycles after the request was taken, in order, with I in ``re`` and Q in ``im``. The port works whether the detector is enabled or not.

Formats
^^^^^^^

==================  ===========================================================
Quantity            Format
==================  ===========================================================
x(n)                16-bit signed I and Q
C(n)                44-bit unsigned, wrapping
reference           8-bit signed I and Q
c(n)                37-bit signed I and Q
E_ref               32-bit unsigned
fine-timing taps    16-bit signed, 14 fractional bits
t                   48-bit start position and 8 fractional bits (time_t)
metric              unsigned 0.16
==================  ===========================================================

Storage
^^^^^^^

Every array of the detector over 1 kbit sits in a RAM wrapper, except the input FIFO (see below).

.. list-table::
   :header-rows: 1

   * - Array
     - Words x bits
     - Wrapper
     - Macro
     - Count
   * - history, even and odd rows of eight samples
     - 2 x (256 x 256)
     - ``eu_ram_sp``
     - fakeram7_256x256
     - 2
   * - cumulative energy, two entries per word
     - 2,048 x 88
     - ``eu_ram_sp``
     - fakeram7_2048x39
     - 3
   * - reference banks, two groups of eight samples per word
     - 4 x (256 x 256)
     - ``eu_ram_sp``
     - fakeram7_256x256
     - 4
   * - preamble profiles, four buffers of 64
     - 256 x 27
     - ``eu_ram_sp``
     - fakeram7_256x32
     - 1
   * - postamble profile, \|c\|² and E_x · E_ref
     - 64 x 54
     - ``eu_ram_sp``
     - fakeram7_128x64
     - 1
   * - postamble correlation store
     - 128 x 74
     - ``eu_ram_1r1w``
     - fakeregfile_128x64
     - 2
   * - input FIFO, 16 samples with their frame index
     - 16 x 80
     - ``eu_fifo``, flops
     - none
     - 0

History. Row r holds the samples 8r to 8r + 7, even rows in one bank and odd rows in the other. A
group of eight samples starting at any position spans rows r and r + 1, which lie in different
banks. The first group of a pass reads both banks, and every later group reads only its second row,
because its first row is the previous group's second row, kept in a register. In every cycle after
the first of a pass one bank is therefore free. The newest row stays in a register until its eighth
sample is in and is then written whole in the next cycle in which its bank is free, always before
the next row begins. Until then the correlator takes the filled lanes of that row from the register and
the other lanes from the bank, which still holds the previous lap that a 4,096-sample window needs.
A new sample is therefore written with no cycle taken from the correlator, and the throughput stays
at ceil(L/8) cycles per reference.

Cumulative energy. Each sample reads two entries and writes one, seven cycles apart, so a one-port
RAM suffices. Two entries share a word. An even entry waits in a register and is written together
with the next odd one, and a read of the waiting entry is answered from the register.

References. Word w of a bank holds the sixteen samples 16w to 16w + 15, sample 16w + l in bits
16l + 15 to 16l, and the correlator reads the same word for two consecutive groups. A host write
fills one 16-bit lane and is merged into its word by read-modify-write in ``eu_tbl_merge``, the same
module that merges writes into the resampler's prototype banks (Resampler, Prototype and tap
alignment). The register block refuses a write into a bank that the active set, a pending set or a
job selects, so the merge never competes with the correlator for a RAM.

Profiles. The preamble tracker, the two packet slots and the alignment each hold one of four buffers
in the preamble profile store. A preamble decision swaps the tracker's buffer with its slot's, and an
alignment start swaps the slot's buffer with the alignment's, so no profile is copied. The
alignment reads one preamble entry per cycle, and a cycle in which the preamble tracker writes its
profile holds the scan for one cycle. The postamble tracker writes \|c\|² and E_x · E_ref of a
position into one word of its own store, which the alignment reads only while the tracker is
claimed and never writes. The alignment keeps the best candidate's word in a register, so the
event takes the aligned peak's power and norm from there.

The correlation store keeps its register file, because the postamble tracker can still write
correlations while the alignment loads a snapshot from it. It is also smaller than the one-port
macro of the same shape. The input FIFO stays in flops, because eu_fifo keeps arrays up to 4,096
bits in flops and two 4 kbit register files would take more area than its 1,280 bits.

Synthesized alone with ``DESIGN=eu_detector NUM_CORES=1 bash syn/run_flow.sh synth`` and timed at
WC with ideal clocks, the unit has 197,301 cells and 24,172 um² of logic. The worst setup slack at
333 MHz is +355 ps, from ``ref_req_i`` to ``ref_rsp_o``, and +1,067 ps between flops, from the
alignment's chosen position to the event register.

.. list-table::
   :header-rows: 1

   * - Macro
     - Count
     - Use
   * - fakeram7_256x256
     - 6
     - history (two) and reference banks (four)
   * - fakeram7_2048x39
     - 3
     - cumulative energy
   * - fakeram7_256x32
     - 1
     - preamble profiles
   * - fakeram7_128x64
     - 1
     - postamble profile
   * - fakeregfile_128x64
     - 2
     - postamble correlation store

The macros take 27,811 um². The table below compares the run with one of the same command on the
tree before the arrays were repacked, when the history took 32 register files in eight banks and
the five profiles were flops.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - cells
     - 254,840
     - 197,301
   * - macros
     - 46
     - 13
   * - logic, um²
     - 32,353
     - 24,172
   * - macros, um²
     - 33,779
     - 27,811
   * - eu_det_corr, cells
     - 68,042
     - 69,974
   * - eu_det_ref with its merge, cells
     - 5,768
     - 8,723
   * - two hold trackers, cells
     - 50,136
     - 26,619
   * - eu_det_align, cells
     - 33,504
     - 10,494
   * - eu_detector's own logic, cells
     - 33,973
     - 18,415
   * - WC setup slack, ps
     - +402
     - +355
   * - WC setup slack between flops, ps
     - +1,047
     - +1,067

Measured results
^^^^^^^^^^^^^^^^

The unit tests inject baseband at the bb port and compare every event with an independent
floating-point NumPy correlator, interpolator and parabola. Peak times are checked against it
within 1/16 sample and metrics within 1% plus 4 LSB.

=====================================================  ===============================  ==============
Figure                                                 Result                           Measured by
=====================================================  ===============================  ==============
Cycles per sample, both references of 4,096 samples    1,024 (159 samples, no gap)      det_throughput
Peak time, chirps of 64 and 512                        at most 0.50/256 sample          det_chirp
Peak time, pseudo-noise of 64, 512 and 4,096           at most 0.44/256 sample          det_pn
Peak time, every directed test                         at most 0.54/256 sample          det_*
Peak time, 20 random packets, all 40 peaks             at most 0.52/256 sample          det_sweep.py
Algorithm bias against a planted delay, band ±0.25     at most 4.9/256 sample           det_bias.py
Algorithm bias against a planted delay, band ±0.4      at most 15.4/256 sample          det_bias.py
=====================================================  ===============================  ==============

The bias figures are for the floating-point algorithm on clean signals and show how the 8-tap
interpolator loses accuracy as the signal fills the band. A mode at OSR 2 occupies ±0.25 cycles per
sample. Both scripts are in dv/unit/det_common and run outside CI.

The following rules are covered by directed tests: hold window maximum, echo blanking, a preamble
under the threshold, two open packets, drop and timeout (det_slots), equal references over three
packets (det_equal), 1,024-sample references followed by 4,096-sample references with no false
detection (det_mode), the same-path rule with either path the stronger at the preamble (det_paths),
and disable and core reset in the middle of a packet (det_disable, det_reset).

det_tables has its own testbench on eu_det_corr. It writes one bank of both references while the
correlator runs passes of random length on the other bank, in order, in random order, row by row
with the lanes shuffled, and as rewrites of a random quarter of the words, which the merge must
combine with the lanes left in place. Every pass is compared exactly with a correlation computed
from a model of the tables, random reads through the reference read port are compared with the
model during the writes, and at the end every word of the four banks is read back through that
port.

Job sequencer
~~~~~~~~~~~~~

eu_job_seq turns detector events into jobs and runs them. It tracks the packets that the detector has open, estimates the Doppler scale when a postamble is found, keeps a four-entry job queue with a configuration snapshot per job, owns the ring claims that form the protection pointer, binds each job to a descriptor, runs the refinement pass on eu_dop_refine when the mode enables it, and schedules the blocks of the running job through the resampler, eu_cfo, eu_omp and the combiner. The sub-modules are eu_pkt_track (open packets and their close), eu_doppler_est (estimator), eu_mul_serial (its multiplier), eu_job_queue (records), eu_job_ctrl (job control and completion), eu_claim_adv (claim advance), eu_claims (protection pointer) and eu_blk_sched (block scheduler).

Packets
^^^^^^^

We keep one packet record for each of the detector's two packet slots. A DetPreamble event opens the record of its slot. It stores t_pre, a copy of the active mode (the configuration snapshot) and a ring claim.

The claim must hold every frame that the job can read ahead of t_pre, before the scale of the packet is known. The blocks start at or after the sweep-corrected t_pre, and the refinement pass reads W_r outputs ahead of it at step 1 + a. Both therefore reach furthest back at the worst scale that the postamble window can produce. With p the integer position of the preamble peak, the detector takes a postamble crossing only in [p + L_nom - d - m, p + L_nom + d + m] (see Preamble detector). The postamble peak lies at most det_hold + 4 positions after its crossing (the hold window, or the same-path choice, which stays within the profile positions taken until the peak is final), a peak merged with a preamble peak moves by two more positions, and every fine time lies within one sample of its position. The coarse interval is therefore bounded by

``L_nom - E_lo <= M / 256 <= L_nom + E_hi``, with ``E_lo = d + m + 4`` and ``E_hi = d + m + det_hold + 8``

and the coarse scale a lies in [-E_lo / L_nom, E_hi / L_nom]. The commit rule WINDOW (rule 17 in the interface specification) refuses a set with 4·E_hi > L_nom, so the worst scale is at most 1/4.

Every term of the claim is taken at its worst case over that range. The sweep correction t - sweep_delay·a moves t_pre back furthest at the largest a for sweep_delay >= 0 and at the most negative a for sweep_delay < 0. With the pass, the window and the four fine-timing lags beyond its edge take the largest 1 + a. The path choice of the pass keeps its peaks within W_r - 4 lags, so the four lags add spare frames to the claim. In frames, with T = ``rs_taps``, W = ``refine_win`` limited to RefineWinMax, s = \|sweep_delay\| as its raw 24.8 value and L = L_nom:

.. list-table::
   :header-rows: 1

   * - Term
     - Value
     - Rounding
   * - lags read ahead of t_pre
     - V = W + 4 with ``refine_enable``, 0 without
     - exact
   * - scale bound of the sweep term
     - E_s = E_hi for sweep_delay >= 0, E_lo for sweep_delay < 0
     - exact
   * - reach
     - R = ceil((256·V·E_hi + s·E_s) / (256·L)), the scale part of V·(1 + a) and the sweep correction
     - up
   * - filter margin
     - ceil(T / 2) + 4
     - up
   * - half the prototype, with the pass
     - ceil(T / 2)
     - up
   * - claim start without the pass
     - floor(t_pre) - (ceil(T / 2) + 4 + R)
     - t_pre down
   * - claim start with the pass
     - 8·floor((floor(t_pre) - (2·ceil(T / 2) + 4 + V + R)) / 8)
     - t_pre down, then down to a burst of 8 frames

Every rounding moves the claim start back, so the claim covers every frame from the first that the filter reads for the lowest span or block position up to t_pre. The estimator's own rounding (2^-33 on the ratio and the bounds under Doppler estimate) stays far inside the four guard frames of the filter margin. For example, with T = 64, W = 160, L = 4,000, m = 80, det_hold = 128 and a sweep_delay of -26,400 samples, d = 41, E_hi = 257, E_lo = 125, R = ceil((256·164·257 + 6,758,400·125) / 1,024,000) = 836, and the claim with the pass starts 8·floor((floor(t_pre) - 1,068) / 8).

The reach is computed by a sequential division from the snapshot, so the claim is written 33 cycles after the event, limited below by zero and by the current protection pointer, so the pointer never moves back. The newest frame of the ring drops that arrive before the claim is set is kept, and the packet is marked when that frame lies at or after the claim start, as for a drop while the claim is held. A slot whose packet closes before its claim is set waits for the claim before it closes. A queued job keeps this claim until it starts, so no frame that the pass reads can be overwritten while the job waits for a descriptor or for the job ahead of it.

While a packet is open it collects the following:

- the OR of ``health_i.dead | health_i.clip``, so a channel flagged at any time between preamble and postamble is removed from the job's channel mask on top of ``hydro_mask``;
- ``health_i.gap``, which gives status CAPTURE_GAP;
- a ring drop at or after its claim start, or any ``ring_error_i``, which gives status OVERRUN. These are also collected while the packet closes, up to and including the cycle of its push, because the claim is held until then;
- a resume of capture (``capture_off_i`` falling) after a stop that the packet keeps, which gives status CAPTURE_GAP, because the samples of the packet then lie on both sides of the stop;
- the index G of the first stop while it is open or closing, and of the last stop before it opens, which give status CAPTURE_GAP at the close as given under Stop of capture.

DetPostamble closes the record with t_post and the value of ``cycle_i`` in the event's cycle (post_cycle). DetTimeout closes it with status NO_POSTAMBLE. DetDrop raises IrqQueueFull. A DetPreamble for a slot that is still open, or still closing, is refused and also raises IrqQueueFull. Closing takes 154 cycles without the pass and 177 with it, and the detector's events are at least one baseband sample (over a thousand cycles) apart, so this does not happen in normal operation.

Doppler estimate
^^^^^^^^^^^^^^^^

At the close we run the estimator on the record's t_pre, t_post and snapshot. It uses the eu_div sequential divider twice (36 quotient bits each) and a digit-serial 40 by 40 bit multiplier (8-bit digits, registered partial products, 48-bit accumulator) eight times, and twice more when the pass is enabled, for the end of the postamble span and the start of the preamble span. From the postamble event to the job being ready takes 154 cycles in simulation without the pass and 23 more with it.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Computation
     - Format
   * - M
     - t_post - t_pre
     - 1/256 sample
   * - ratio = 1 + a
     - (M·2^24 + floor(L_nom / 2)) / L_nom, rounded to nearest
     - unsigned 4.32
   * - 1 / (1 + a)
     - (L_nom·2^40 + floor(M / 2)) / M, rounded to nearest
     - unsigned 4.32
   * - rs_step
     - ratio · OSR (a shift)
     - unsigned 4.32
   * - fc/fb
     - nco_word · 2R / 2^32
     - unsigned 8.32
   * - cd_step_in
     - (1 / (1 + a) - 1) · fc/fb, rounded, modulo one cycle
     - signed 0.32 cycles per fb sample
   * - cd_step_out
     - -a · OSR · fc/fb, rounded, modulo one cycle
     - signed 0.32 cycles per output sample
   * - t_pre, t_post
     - t - sweep_delay · (ratio - ratio_base), rounded to 1/256, with ratio_base = 1 for the detector's peaks and the coarse ratio for the refined peaks
     - 48.8 samples
   * - rs_start
     - t_pre + (d0 - OSR·Lpc) · ratio
     - unsigned 48.32
   * - claim_end
     - floor(rs_start + (nblk·(N + Lg) - 1) · rs_step) + floor(rs_taps / 2) + 1, or with the pass enabled and not skipped (see Start of capture) floor(t_post + (post_len + W - 1) · ratio) + floor(rs_taps / 2) + 1 if that is later, with W = min(refine_win, RefineWinMax)
     - frame index
   * - preamble span start
     - floor(t_pre - W_r · ratio), with the pass enabled
     - frame index

Both carrier steps describe the turn of the received carrier after mixing, which arrives at fc / (1 + a). The input step comes from the second division, so no 1/(1 + a) term is approximated. The steps wrap modulo one cycle. A step of 0.6 cycles is therefore held as -0.4 cycles, which is the same rotation. The resampler reads floor(rs_taps / 2) frames past the position of its last output (see Ring reads under eu_resampler), so claim_end is one past the last frame that the job reads. The estimator computes it from the record's own rs_start, rs_step, t_post and ratio, which are the values that the resampler steps through, so it is exact and holds no guard frame. Every rule takes it as an exclusive end: the job reads frame claim_end - 1 and no frame after it, so its frames are all in memory once the committed pointer reaches claim_end. The job record carries the corrected t_pre and t_post, and the completion reports them.

With the pass enabled, the claim end of a new job also covers the postamble span, computed from the sweep-corrected coarse t_post and ratio. The span's last output, sample L + 2W - 1, lies at t_post + (L + W - 1)(1 + a), and the snapshots lie inside the span, because every peak is held within W - 4 lags of the span's centre. The scale is known once the packet closes, so the far end needs no worst case. The job does not wait for the committed pointer to pass that end (see "Job start" below). After the recomputation claim_end describes the block reads again.

The interval is usable when M < 2^31 and 128·L_nom <= M < 512·L_nom, that is, when the ratio lies between 1/2 and 2. Otherwise the job gets status NO_POSTAMBLE and no estimate. The detector's postamble window keeps M within about 1% of 256·L_nom, so this only catches a corrupted event.

Against exact rational arithmetic the results are within these bounds (2^-33 is half an LSB of the 0.32 formats):

.. list-table::
   :header-rows: 1

   * - Result
     - Bound
   * - ratio
     - 2^-33
   * - rs_step
     - OSR · 2^-33, and exactly ratio · OSR
   * - cd_step_in
     - (fc/fb + 1) · 2^-33 cycles
   * - cd_step_out
     - (OSR · fc/fb + 1) · 2^-33 cycles
   * - t_pre, t_post
     - \|sweep_delay\| · 2^-33 + 2^-9 samples
   * - t_pre, t_post after the pass
     - \|sweep_delay\| · 2^-32 + 2^-9 samples, because both ratios of the correction are rounded
   * - rs_start
     - the t_pre bound + \|d0 - OSR·Lpc\| · 2^-33 samples
   * - claim_end
     - exact for the record's rs_start, rs_step, t_post and ratio; against exact rationals, the last input position within the rs_start bound + OSR · (nblk·(N + Lg) - 1) · 2^-33
   * - preamble span start
     - exact for the t_pre and ratio of the record

Note that the design needs d0 >= OSR·Lpc. With a smaller d0 the first block window opens before the claim start, and the first frames of the window are not protected.

Job record and queue
^^^^^^^^^^^^^^^^^^^^

A closed packet becomes an ``eu_job_t`` record with the next tag. Its status is decided in this order: NO_POSTAMBLE (timeout or unusable interval), OVERRUN (also for a first block that would read below frame 0 without a pass, see "Start of capture"), CAPTURE_GAP, OK. The queue holds four records, and the running job stays at its head until its completion is acknowledged. A packet that closes while four jobs are held is dropped, raises IrqQueueFull and releases its claim. The sequencer's ``drop_o`` gives the number of packets lost in the cycle, 0 to 2: a packet dropped for a full queue, and a DetDrop or a preamble refused for a busy slot, which can arrive in the same cycle. eu_regs adds it to DROP_PACKETS, so two drops in one cycle count as two. IrqQueueFull stays one pulse for any of the three causes.

The record fields that differ from a plain copy are:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - status
     - the live status of the running job (ABORTED, TIMEOUT or AXI_ERROR once it stops)
   * - chan_mask
     - ``hydro_mask`` of the snapshot minus every channel flagged while the packet was open
   * - claim_start
     - the claim start set at the preamble
   * - scratch_base, scratch_size
     - ``scratch_addr`` and ``scratch_size`` of the descriptor taken at the start
   * - ratio and every derived field
     - zero for a job with status NO_POSTAMBLE
   * - t_pre, t_post with status NO_POSTAMBLE
     - t_pre is the detector's fine-timed preamble time without the sweep-bias correction, because the correction needs the scale, and t_post is zero. This holds for a timeout and for an unusable interval.

A job is marked OVERRUN when a ring drop falls in [claim_start, claim_end) or a ring error arrives while claim_end is beyond the committed pointer, while it is queued and also while it runs its refinement pass, from its start cycle until the pass answers. The pass may read any frame of the postamble span in that time. A job that runs without the pass, or whose pass has answered, reads only committed frames and is not marked. A marked job that has not started gives its claim back at once, and a running one keeps it until its completion (see Abort, watchdog and AXI errors).

``bank_use_o`` has a bit set for each table bank that the snapshot of an open packet or of a queued or running job selects.

The head record leaves eu_job_seq from a register, so ``job_o`` meets no logic inside the unit. eu_job_queue loads that register in every cycle with the next value of the entry that will be at the head after the cycle's pop. The register therefore equals the head entry in every cycle, and ``job_o`` changes on the same edge as the queue. The status, scratch_base and scratch_size fields come from eu_job_ctrl's own registers. The head multiplexer selects among the entries' next values, which the entry registers compute anyway, so the register costs little more than its 1,128 flops.

Synthesized alone with ``DESIGN=eu_job_seq bash syn/run_flow.sh synth`` (ASAP7, 333 MHz):

.. list-table::
   :header-rows: 1

   * - Ports
     - Cells
     - eu_job_queue
     - Setup slack, slow corner
   * - head record and state decodes from logic
     - 96,101
     - 33,847
     - 342 ps
   * - head record and state decodes from flops
     - 99,748
     - 37,470
     - 415 ps

The worst path before the change ended at ``refine_req_valid_o``, and after it the worst path is ``desc_valid_i`` to ``desc_take_o`` with the port delays. A first version that loaded the head register from its own multiplexer over the current entries took 103,654 cells.

Ring claims
^^^^^^^^^^^

Every open packet and every queued job with status OK holds a claim. ``protect_ptr_o`` is the oldest claim start and ``protect_valid_o`` (and ``claims_held_o``) is set while any claim exists. The minimum is taken over the six claims in two registered stages and a third register drives the pointer, so the ring writer sees a release three cycles late. From the edge that adds a claim until the minimum includes it, the pointer is held. Because claims only grow and a new claim is clamped to the pointer, the pointer never moves back and is never ahead of the oldest claim.

The claim of the running job advances with the resampler. For each ``rs_done`` it becomes

``floor(rs_start + (b + 1) · (N + Lg) · rs_step) - margin``

for block b, if that is larger. The 80-bit position is updated in two 40-bit halves, and the claim changes four cycles after the done.

Claims are released as follows:

- at the job's completion, after ``cpl_done_i``;
- at the close of a packet whose status is not OK, because such a job reads no samples;
- when a queued job is marked OVERRUN or CAPTURE_GAP;
- when a closing packet is dropped for a full queue.

Job start
^^^^^^^^^

The head job starts when all of these hold:

- ``desc_valid_i`` is set and ``desc_error_i`` is clear;
- its status is not OK, or, without the pass, ``commit_ptr_i >= claim_end`` held in the cycle before, or, with the pass, ``commit_ptr_i >= floor(t_post) + ceil(rs_taps / 2) + 5`` held in the cycle before (one past the last frame of the block reads, without the postamble span).

A job with the pass therefore starts about W_r fb samples earlier than its claim end would allow. Its preamble span is read and correlated while the writer commits the rest of the postamble span, and the resampler's reads of that span wait on the committed pointer. The latency from the postamble event is then about the time for the last W_r samples to arrive plus the work on the postamble span, the peak search, the snapshots and the blocks.

The sequencer compares a registered copy of ``commit_ptr_i``, so the port never reaches ``desc_take_o`` through the compare. The pointer only grows, so the copy can delay a start by one cycle but never allow an early one. In the start cycle ``desc_take_o`` is asserted and the descriptor's scratch address and size are copied into the record. ``job_active_o`` is set from the next cycle until the job leaves the queue. It is decoded from the next state of job control into a flop, as are ``job_abort_o`` and ``cpl_valid_o``, so all three change on the same edge as the state. The bank protection of eu_regs and the ``abort_i`` inputs of the stages therefore see them exactly when the state changes, with no cycle of delay. A head job that is ready except for a descriptor raises IrqNoDesc once and keeps its claim. A job whose status is not OK goes straight to completion and issues no block command. A job with the pass whose preamble span would read below frame 0 skips the pass, and a job whose first block would read below frame 0 completes with OVERRUN (see "Start of capture" below).

Refinement pass
^^^^^^^^^^^^^^^

When the snapshot of the head job has ``refine_enable`` set, the job does not go to its first block at the start. It first runs the refinement pass on eu_dop_refine and then recomputes its scale from the refined times. Jobs without the pass, and jobs whose status is not OK, start as before.

- We offer ``refine_req_valid_o`` from the cycle after the start and hold it until ``refine_req_ready_i``. The valid is a flop loaded from the next state. The pass reads the job record on ``job_o``, which still carries the coarse values and does not change until the pass answers.
- The pass answers exactly once on ``refine_rsp_valid_i`` for every request it took, also after an abort.
- On RefineOk we run the estimator again on the refined t_pre and t_post and write its results into the head record: t_pre, t_post, ratio, rs_step, rs_start, both carrier steps, claim_end and the block step. The claim advance restarts from the new rs_start, and the job goes to its first block.
- On RefineNoPeak the coarse values stay and the job goes to its first block. ``refine_no_peak_o`` pulses once, and eu_regs counts the pulses in REFINE_NO_PEAK. A recomputed interval outside 1/2 to 2 of L_nom, a recomputed rs_start whose first block would read below frame 0 (see below), or a recomputed claim_end beyond the coarse one, is treated in the same way. The last rule keeps every block read of a job whose pass has answered below the postamble span, which the pass has read.
- On RefineAxiError the job completes with AXI_ERROR and no block. On RefineAborted it completes with ABORTED.

No block command is offered while the pass or the recomputation runs.

The refined times come from spans that the resampler reads with the coarse scale and the carrier Doppler removed, so they keep the part of the sweep bias that the coarse scale missed. That bias is the same at both ends and cancels in M, but not in rs_start. The recomputation therefore corrects both times by ``sweep_delay · (ratio - ratio_coarse)``, where ratio is the refined scale and ratio_coarse the scale in the record. The coarse estimate is the same computation with ratio_coarse = 1. With HFM references at large fc/B, sweep_delay is tens of thousands of samples, and a residual scale of 1e-4 then moves both times by whole samples.

The closing packets and the recomputation share the estimator. A closing packet has priority, and the recomputation starts when no slot is closing and the estimator is free. Without a closing packet, the recomputation takes 152 cycles from the answer of the pass until the block schedule starts.

**Start of capture.** Span and block positions are unsigned, so a read that would start below frame 0 wraps to a frame near 2^48, and the resampler would then wait for ever on the committed pointer. The resampler's first read for a position p is floor(p) - floor((T - 1) / 2) with a prototype of T taps. Three rules keep every job out of that wait. They use the job record, which holds the values that the pass and the blocks read, with W the snapshot's ``refine_win`` limited to RefineWinMax and T its ``rs_taps``:

- The job skips the pass when the preamble span would read below frame 0, that is when floor(t_pre - W·ratio) - floor((T - 1) / 2) < 0 for the sweep-corrected coarse t_pre and ratio. It issues no request, keeps its coarse values, pulses ``refine_no_peak_o`` once and goes to its first block.
- After RefineOk, the refined values are dropped when floor(rs_start) - floor((T - 1) / 2) < 0 for the recomputed rs_start. The job then continues as on RefineNoPeak.
- A job whose first block would read below frame 0, floor(rs_start) - floor((T - 1) / 2) < 0 for the rs_start it runs with, completes with status OVERRUN and no block, because the ring does not hold those samples. Without the pass, or with the pass skipped, the status is set when the packet closes, so the claim goes at the close and ``refine_no_peak_o`` does not pulse. With the pass, the rule is applied when the pass leaves the coarse values, after the pulse.

The estimator computes t_pre - W·ratio with its multiplier when it closes a packet with the pass enabled, so the first rule is exact for every ratio from 1/2 to 2. For example, with W = 160, T = 64 and a ratio of 1, the pass runs when the corrected preamble lies at frame 191 or later. With d0 >= OSR·Lpc the first block starts after the preamble span, so a first block below frame 0 implies a skipped pass, and the OVERRUN after a pass needs a smaller d0.

**Stop of capture.** When CTRL.CAPTURE_EN is cleared, the DDC discards the ADC frames that arrive from then on, but a frame that it has already taken still gives its baseband frame when its FIR pass ends. The first frame discarded is the stop. The capture reports it on ``capture_skip_i``, and in the same cycle ``capture_next_index_i`` gives G, the index of the first baseband frame that no taken frame owes. Frame indices count baseband frames, so the frames below G were taken before the stop, and the frames from G on are taken after capture resumes, with a gap in time between them. If CAPTURE_EN is set again before a frame is discarded, no sample is lost and nothing below applies.

A capture gap (``health_i.gap``) is a stop as well, with G read from ``capture_next_index_i`` in the cycle of the pulse. Frames that were still in the clock-crossing FIFO when the core saw the gap count as after it, so the rules below may also mark a job whose last reads lie in those frames (at most FifoDepth / (2 R) baseband frames, four with the FIFO of eight frames at R = 1).

While capture stays off after a stop, the ring writer holds the burst that frame G would complete, so no frame from the capture end E = 8·floor(G / 8) on is committed until capture resumes. The sequencer registers G at the stop and marks jobs with CAPTURE_GAP by two rules:

- Held frames. From a CAPTURE_EN stop, or a capture gap while capture is off, until ``capture_off_i`` falls, the head job with status OK is marked in every cycle when its claim_end is beyond E, while it is queued and while it runs its pass. A job behind it is judged when it reaches the head, so a job whose frames all lie below G and that reaches the head after capture resumes is decoded once the held burst is written.
- Both sides of the stop. A job with status OK that reads a frame below G and a frame at or above G is marked. A job queued at the stop, or running its pass, reads frames below G, so it is marked in the cycle of the stop when its claim_end is beyond G. A packet that is open or closing at the stop keeps G of the first such stop, and its record gets CAPTURE_GAP at the close when its claim_end is beyond G. The postamble event of such a packet can come while capture is off and its record can reach the queue after capture resumes, so the record carries the judgement itself. A packet that opens after a stop keeps G of the last stop before it, and its record gets CAPTURE_GAP at the close when its claim_end is beyond G and its first read lies below G + 22. The frames G to G + 21 can still carry samples from before the stop: 16 through the FIR's 32 taps, 2 through the CIC and, after a capture gap, 4 that were still in the clock-crossing FIFO. The first read is floor(p) - floor((T - 1) / 2) for the first position p of the preamble span, or of the first block when the pass does not run. A stop in the cycle of a preamble event counts as before it, and a stop in the cycle of a push judges the pushed record.

A marked job is handled as one marked by a ring drop:

- A queued job gives its claim back at once and completes with no block when it reaches the head.
- A running job with the pass is marked from its start cycle until the pass answers. It stops as on an abort, and the drain waits for the pass and for its resampler reads, which give up their wait on the committed pointer when ``job_abort_o`` is seen. It then completes with CAPTURE_GAP, no block and its coarse values.
- A job without the pass, or whose pass has answered, reads only committed frames and is not marked.

A packet whose postamble has not been found when capture resumes after a stop that it keeps completes with CAPTURE_GAP, because its samples then lie on both sides of the stop. A skip in the cycle in which capture resumes counts as a stop before the resume. A capture gap marks every open packet at once.

A job whose claim_end is at or below E is never marked by a stop, because every frame it reads lies below the held burst and is committed from the bursts already on their way. The rules do not wait for the frames below G to leave the DDC, because those frames arrive whatever capture does next. A queued job's status changes two cycles after ``capture_skip_i`` or ``health_i.gap``, and ``job_abort_o`` of a running pass rises a cycle later. The skip comes one cycle after the DDC discards the first ADC frame that reaches the FIFO's read side after the CTRL write, so a waiting pass ends within one ADC frame period and a few cycles of the write, plus the drain time of an abort. While capture is off and no ADC frame arrives, for example with the bit clock stopped, there is no stop, so a job that needs frames of the burst being filled waits until capture resumes or a frame is discarded.

A frame index with the top bit set counts as below frame 0 in every rule, because real indices stay below 2^47 and such a value comes from a sweep correction that went below zero. The flags of the first and the third rule are registered from the estimator's outputs when the packet closes and are queued with the record. The second is registered from the recomputed rs_start, which is settled several cycles before the estimator finishes, so no rule adds a cycle. The resampler asserts in simulation that no read starts below frame 0.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Function
   * - ``refine_req_valid_o``
     - out
     - logic
     - start of the pass for the head job
   * - ``refine_req_ready_i``
     - in
     - logic
     - the pass takes the request
   * - ``refine_rsp_valid_i``
     - in
     - logic
     - one-cycle answer of the pass
   * - ``refine_rsp_i``
     - in
     - eu_refine_rsp_t
     - status and refined times in ring time
   * - ``refine_busy_i``
     - in
     - logic
     - the pass still holds resources, and the drain waits for it
   * - ``refine_no_peak_o``
     - out
     - logic
     - one-cycle pulse for a job that kept its coarse times
   * - ``drop_o``
     - out
     - logic [1:0]
     - packets lost in the cycle, 0 to 2, registered with ``irq_events_o``
   * - ``capture_off_i``
     - in
     - logic
     - CTRL.CAPTURE_EN is clear
   * - ``capture_skip_i``
     - in
     - logic
     - one-cycle pulse, a stop of capture (``bb_skip_o`` of the capture)
   * - ``capture_next_index_i``
     - in
     - frame_idx_t
     - index of the first baseband frame that no taken frame owes (``bb_next_index_o``), G of a stop or of a capture gap in the cycle of its pulse

Inside the sequencer, eu_doppler_est takes ``ratio_base_i`` (unsigned 4.32) and ``span_i`` (outputs read from t_post on, 0 for none), and eu_job_queue takes ``update_i``, ``update_job_i`` and ``update_blk_step_i``, which rewrite the record of the running head job. eu_regs takes ``refine_no_peak_i``, and ``packet_drop_i`` (2 bits) from ``drop_o``.

The watchdog counts from the start of the job, through the pass and the recomputation. A stop during the pass is handled as below.

.. list-table::
   :header-rows: 1

   * - Event
     - Pass not yet taken
     - Pass running
     - Recomputation running
   * - host abort
     - request withdrawn, ABORTED
     - ``job_abort_o`` until the pass has answered and ``refine_busy_i`` is low, then ABORTED
     - ABORTED at once, nothing is outstanding
   * - watchdog
     - request withdrawn, TIMEOUT
     - as the abort, with TIMEOUT
     - TIMEOUT at once
   * - AXI error on a span read
     - not possible
     - the pass answers RefineAxiError, AXI_ERROR
     - not possible
   * - ring loss or capture stop in the postamble span
     - request withdrawn, OVERRUN or CAPTURE_GAP
     - as the abort, with OVERRUN or CAPTURE_GAP
     - only for a mark from the cycle of the answer, then OVERRUN or CAPTURE_GAP at once

The first event decides the status, as for the blocks. An abort or a watchdog expiry in the cycle of an OK or no-peak answer wins over the answer, and an AXI error answer wins over an abort in its cycle.

The stop inputs of the next cycle are not known when the request valid is loaded, so a stop withdraws the request one cycle after it arrives. In the cycle of the stop the request is still offered, and the pass can take it. The job then goes to the drain as in the column "Pass running", and the drain waits for the answer of that pass. The test seq_refine_stop checks that the request stands in the cycle of an abort and is gone in the next one. Every case ends with the completion, which releases the claim, and the queued jobs go on.

Block scheduling
^^^^^^^^^^^^^^^^

Blocks 0 to nblk - 1 pass through four stages. Each stage takes one block at a time, in order, and the command carries the tag, the block, the slot (block mod 2), first, last and the channel mask. A stage's done means that every write into its output slot has its B response and every read from its input slot has its last R beat.

.. list-table::
   :header-rows: 1

   * - Stage
     - May start block b when
   * - resampler
     - eu_cfo is done with b - 2 (resampled slot free)
   * - eu_cfo
     - the resampler is done with b, eu_omp is done with b - 2 (pilot slot free) and the combiner is done with b - 2 (Y and info slots free)
   * - eu_omp
     - eu_cfo is done with b and the combiner is done with b - 2 (H slot free)
   * - combiner
     - eu_omp and eu_cfo are done with b

A command, once offered, stays valid and unchanged until it is taken. The pilot-slot condition of eu_cfo and the H-slot condition of eu_omp follow from the other rows, because the combiner cannot finish b - 2 before eu_omp has, and eu_cfo cannot start b before the combiner has finished b - 2. We keep them so that every slot has its own rule, and a fault in either alone cannot be seen at the ports.

Completion
^^^^^^^^^^

When the combiner is done with the last block and no command is outstanding, we offer ``cpl_o`` on ``cpl_valid_o``. It holds the tag, status, ratio, corrected t_pre and t_post, the number of blocks the combiner finished, post_cycle and the channel mask. After the handshake we wait for ``cpl_done_i``, the B response of the descriptor write-back. In that cycle the job leaves the queue, its claim is released, and the next cycle carries IrqJobDone, with IrqJobError when the status is not OK and IrqNoPost when it is NO_POSTAMBLE. The next job can start one cycle later.

Abort, watchdog and AXI errors
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Four events stop the running job:

- ``host_abort_i`` gives ABORTED;
- the watchdog gives TIMEOUT when the job has been running for ``job_watchdog`` cycles (0 turns it off);
- a done with ``axi_error`` set gives AXI_ERROR;
- a mark of the running job by a ring loss or a capture stop during its pass gives OVERRUN or CAPTURE_GAP.

The first event decides the status. No new command is offered from the cycle of the event, and ``job_abort_o`` is held from the next cycle until every command that a stage took has its done and no command is waiting. A unit that sees ``job_abort_o`` must stop issuing, drain its outstanding bursts, and then report done for the block it holds. A command that was offered before the stop is still taken, and the unit reports it done at once. The completion follows the drain as above, and the queued jobs go on. An abort while no job runs has no effect.

Interrupt causes
^^^^^^^^^^^^^^^^

``irq_events_o`` carries one-cycle pulses.

.. list-table::
   :header-rows: 1

   * - Bit
     - Raised when
   * - IrqJobDone
     - a completion write-back is acknowledged
   * - IrqJobError
     - the same, for a job whose status is not OK
   * - IrqNoPost
     - the same, for a NO_POSTAMBLE job
   * - IrqNoDesc
     - the head job is ready but no descriptor is offered and no descriptor error is held (once per job)
   * - IrqOverrun
     - ``ring_drop_i`` is set
   * - IrqCaptureGap
     - ``health_i.gap`` rises
   * - IrqHealth
     - a bit of ``health_i.dead | health_i.clip`` rises
   * - IrqQueueFull
     - a packet is dropped for a full queue, a DetDrop arrives, or a preamble finds its slot busy

Verification
^^^^^^^^^^^^

The unit tests drive eu_job_seq at its ports with four stub stages that answer after random delays and with random ready. The testbench keeps its own model of the credit rules, slot use, block order and completion order. Each test runs on several seeds from random initial state. A stub of the refinement pass answers each request after a random delay with the status and times that the test plans, and cuts its work short to a drain when it sees ``job_abort_o``.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - seq_doppler
     - 120 random cases per seed within the range rules, including scale 0 and ±1%, against exact rational arithmetic with the bounds above
   * - seq_queue
     - four jobs queued and a fifth dropped with its claim released, in the cycle of a DetDrop so that ``drop_o`` counts two and IrqQueueFull pulses once, timeout job with no block command, overrun inside and outside the claim, ring error, capture gap, flagged channel, snapshot at the preamble, queued job marked by a drop, bank use, a drop count equal to the lost packets throughout
   * - seq_sched
     - credit rules and slot use, completion after the last combiner done and after the write-back, abort in mid-job with the next job going on, watchdog, AXI error
   * - seq_claims
     - oldest claim protected, advance per resampler block at scale 0 and 1.005, release at completion, no start until the committed pointer reaches claim_end
   * - seq_reset
     - core reset in mid-job, nothing offered across reset, a preamble in the first cycle after it
   * - seq_refine
     - 60 random jobs per seed, two thirds with the pass. The coarse record and the record at the first block are checked against exact rationals, including the residual sweep correction, the postamble span's last read in claim_end when the pass runs and the block reads' end when it is skipped and a refined interval of exactly 256·L_nom giving a zero scale. No block before the answer, one request per job with the pass and none without, RefineNoPeak keeps the coarse record and pulses once, and the completion reports the refined values. 26 more jobs per seed sit at the start of capture, one frame below and exactly at the limit of each rule. They are taken without and with a sweep correction of up to about 2,600 frames, at ratios near 1 and from 1/2 to 2, with the first block after t_pre and ahead of it, and once with a refined rs_start below frame 0. The test decides every rule from its own exact values and refuses a case whose rounding bound crosses a frame edge. Below the span limit the job makes no request, keeps the coarse record and pulses once. Below the refined start limit it keeps the coarse record after RefineOk and pulses once. Below the block start limit it completes OVERRUN with no block and no claim left, with the status in the queued record when it cannot refine and after the pass otherwise.
   * - seq_refine_stop
     - host abort while the pass runs and before it takes the request, watchdog during the pass, AXI error from the pass, abort while an AXI error answer is on its way, watchdog and abort during the recomputation. Each ends with the expected status, no block, no claim and an idle pass, and the next job completes with every block.
   * - seq_refine_overrun
     - a ring drop in the postamble span, in its last burst and a ring error, each while the pass waits, end the job with OVERRUN, no block and a pass that saw the abort within 400 cycles. A drop in the first burst past the claim end, or after the pass has answered, leaves the job OK with every block. A drop while a packet closes, with its claim set and before it, gives OVERRUN
   * - seq_capture_stop
     - capture stopped by a skip while the pass waits, and with the span's last frames in a held burst, ends the job with CAPTURE_GAP, no block and no claim, ``job_abort_o`` three cycles after the skip. Queued jobs with and without the pass whose frames are not written complete with CAPTURE_GAP and make no request. A stop after the whole claim was captured leaves the job OK once its bursts commit. A packet open across a resume after a skip gives CAPTURE_GAP, and one that closes while capture is off with its frames written is decoded
   * - seq_capture_drain
     - stops with G in the burst that starts at the exact claim end, and one frame below, for queued jobs and running passes, with a capture gap while a pass reads ahead and while capture is off, a quick resume with no skip, and a skip in the last off cycle and in the resume cycle. A second queued job that needs held frames reaches the head after the resume (decoded) or while capture is still off (CAPTURE_GAP). Packets close across a skip and its resume with the postamble span reaching G (CAPTURE_GAP) and with their reads below G (decoded), and open after a stop with the first read one frame below and at G + 22, with claim ends at G and one above, and with a skipped pass. Gaps come in the cycle of a DetPreamble and one after it, and in the cycle of a push and one before it. Each status and block count, the claim release, the mark two cycles and ``job_abort_o`` three cycles after the stop input are checked, and a job left alone starts when the committed pointer reaches its claim end
   * - seq_refine_claims
     - burst-aligned widened claim of open and queued packets against the claim formula, claim end at the postamble span's last read at scale 1 and 1.005, a refined block end one frame past the coarse claim end kept as RefineNoPeak and one exactly at it taken, job start held until the committed pointer reaches the block reads' end and not longer, the claim moving to the next widened claim at completion, and no widening without the pass
   * - seq_claim_edge
     - L_nom 4,096, post_margin 80, det_hold 128, W_r at its commit minimum OSR·Lg + 32 and sweep_delay of ±26,400 samples, with the postamble at the largest and at the smallest interval the window admits (256·(L_nom + E_hi) and 256·(L_nom - E_lo)). The claim of the open and the queued packet, the record's claim start, claim end, t_pre and ratio and the job start on the committed pointer are checked against values that the test computes from the formulas above. The claim must lie at or below the first frame read for lag -W_r - 4, and at the worst end of each sweep sign that frame must lie below a claim sized for scales up to 1/64 (W_r / 64 and 1/64 of sweep_delay), so the case needs the worst-case terms. The claim is written 33 cycles after the preamble.
   * - seq_nopost
     - a timeout, a timeout with the pass enabled and two postambles whose intervals give a ratio below 1/2 and of 2, all with a sweep_delay. Each record and completion has the detector's t_pre, t_post and ratio 0 and no block, and no block command, pass request or claim is left.
   * - regs_refine
     - the W_r commit rule at OSR·Lg + 32 and one below at OSR 2 and 4, at 1,024 and 1,025, the ring-fit limit and one frame over at post_margin 16 and 256, the sweep term of either sign at the limit and one over, the rule ignored while the pass is disabled, shadow and active read-back, and the REFINE_NO_PEAK counter

The Doppler accuracy target (2e-5 in 95% of trials at B = 4 kHz, OSR 2, 0.5 s packets, 5 dB per hydrophone) depends on the peak times of the detector and of the refinement pass. It is measured by the Doppler scale trials of the verification plan.

Resampler
~~~~~~~~~

The resampler (``eu_resampler``) turns the ring window of one block into N + Lg outputs per
channel at rate B. For every block command it reads the frames of the window from the DRAM ring,
rotates each frame by the carrier Doppler ramp, keeps the rotated frames in an on-chip window of
128 frames, and runs a polyphase filter whose coefficients are interpolated between 64 phases.
The outputs go to the resampled-block array of the command's scratch slot. Three sub-units do
the work: the fetch unit (``eu_rs_fetch``) with the ring reads and a four-lane CORDIC
(``eu_cordic``), the filter (``eu_rs_core``) with the prototype banks and four complex MAC
lanes, and the store unit (``eu_rs_store``) with the burst buffer and the scratch writes.

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``job_i``
     - in
     - job record, stable while the job runs; the unit reads ``rs_start``, ``rs_step``,
       ``cd_step_in``, ``t_pre``, ``scratch_base`` and the mode fields ``n_log2``, ``lg``,
       ``rs_taps``, ``rs_bank``, ``ring_base`` and ``ring_log2``
   * - ``cmd_valid_i``, ``cmd_ready_o``, ``cmd_i``
     - in, out, in
     - block command; one block is processed at a time, and ``cmd_ready_o`` is low from the
       accepted command until its done and while ``abort_i`` is high
   * - ``done_valid_o``, ``done_o``
     - out
     - one pulse per accepted command, in order, with its tag, block and slot
   * - ``abort_i``
     - in
     - job abort, see below
   * - ``tbl_wr_i``
     - in
     - table writes; entries with table ``TblRsProto`` load the prototype banks
   * - ``commit_ptr_i``
     - in
     - committed ring pointer; no frame at or beyond it is read
   * - ``rd_req_o``, ``rd_rsp_i``
     - out, in
     - ring reads, internal burst port
   * - ``wr_req_o``, ``wr_rsp_i``
     - out, in
     - scratch writes, internal burst port
   * - ``span_valid_i``, ``span_ready_o``, ``span_i``
     - in, out, in
     - span request of the refinement pass (``eu_rs_span_t``)
   * - ``point_valid_o``, ``point_ready_i``, ``point_o``
     - out, in, out
     - resampled points of the open span when it is streamed, in order (``eu_rs_point_t``)
   * - ``span_done_o``, ``span_error_o``
     - out
     - one pulse per span, with the span's AXI error flag

Output positions
^^^^^^^^^^^^^^^^

Output n of a job (n = 0 at the first output of its first block) lies at the input position

    p_n = rs_start + n rs_step

in frames, unsigned 48.32, with ``rs_start`` from the job and ``rs_step`` = OSR (1 + a) in 4.32.
Block b holds n = b (N + Lg) to b (N + Lg) + N + Lg - 1. We keep the position of the next
block's first output in an 80-bit register that is loaded with ``rs_start`` by a command with
``first`` set and otherwise advanced by (N + Lg) rs_step at each block, from one product. The
positions inside a block are the block's first position plus n' rs_step, summed exactly. Every
p_n is therefore the exact value of the formula, with no drift across blocks, and the only
difference from the true ratio is the rounding of ``rs_step`` to 32 fractional bits, at most
2^-33 frames per output.

With i = floor(p_n) and mu = frac(p_n), the phase is ph = floor(64 mu) (the top 6 bits of mu) and
the weight w = frac(64 mu), of which the next 18 bits are used.

Ring reads
^^^^^^^^^^

With T = ``rs_taps``, block b reads frames i_first - floor((T - 1)/2) to i_last + floor(T/2),
where i_first and i_last are the integer parts of the positions of its first and last outputs.
Frame f sits at ``ring_base + 32 (f mod 2^ring_log2)``, channels 0 to 3 in its first beat and 4
to 7 in the second, I in bits 15:0 and Q in bits 31:16 of each channel's word.

- Reads cover the frames of the block in increasing order, each burst holding up to eight frames
  (16 beats) and ending at a multiple of eight frames, so no burst crosses the ring end or a
  4 KB line.
- A burst is issued only when its last frame is below ``commit_ptr_i``. Otherwise the fetch unit
  waits for the pointer.
- A burst is issued only when the window has room for all its frames, so ``r_ready`` stays high.
  At most ``MemOutstanding`` reads are in flight.

Carrier Doppler rotation
^^^^^^^^^^^^^^^^^^^^^^^^

Every channel of frame f is multiplied by exp(-j 2 pi phi_f) before it enters the window, with

    phi_f = cd_step_in (f - i0) mod 1,    i0 = t_pre >> 8

computed as the low 32 bits of the product of ``cd_step_in`` and the low 32 bits of f - i0. The
ramp depends only on the absolute frame index, so it is continuous across blocks and identical on
every channel. The fetch unit forms the product for the first frame of a block two bits a cycle in
the 16 cycles after the start, and the first read waits for it. Each later frame adds
``cd_step_in`` to the phase of the frame before, which gives the same low 32 bits. A 16-bit
CORDIC rotates each sample. The rotated value is rounded to 16 bits and saturates, so a sample
whose magnitude exceeds 32,767 is clipped.

The four channels of a ring beat are rotated by the same phase, so the fetch unit sets
``Lanes`` of its ``eu_cordic`` to 4. The instance runs one angle path and four x and y paths that
take its micro-rotation directions. Each lane gives exactly the result of a one-lane
``eu_cordic`` of the same width, and only the angle registers, the quadrant logic and the tag
pipeline are shared.

Prototype and tap alignment
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The prototype is a symmetric lowpass g[m] on a grid of 64 points per input sample, m = 0 to 64 T,
with point m at an offset of (m - 32 T)/64 frames from the output position. The host loads it as a
table of 65 phases by 64 taps, signed Q1.17 in bits 17:0 of each word, at word index
64 ph + k:

    h[ph][k] = g[64 k + ph],    ph = 0 to 64, k = 0 to T - 1

Phase 64 is the closing phase, h[64][k] = h[0][k + 1], and it is used whenever ph = 63. Taps k >= T
of each phase are never read.

Each output takes

    c_k = h[ph][k] + round((h[ph + 1][k] - h[ph][k]) w),    y_n = sum over k of c_k x[i + floor(T/2) - k]

with x the rotated input. Tap k therefore sits at an offset of k - floor(T/2) + mu frames from the
output, which is g at its own offset: a symmetric g gives a zero-phase filter, and for mu = 0 the
centre tap lands exactly on frame i. ``c_k`` is rounded to Q1.17 once per output and shared by all
eight channels.

Phases 0 to 63 of each bank fill one one-port RAM of 2,048 words, and a word holds taps 2j and
2j + 1 of one phase, so entry 64 ph + k sits in word floor((64 ph + k) / 2), in the low half for
even k. The closing phase of both banks is kept apart in a register file of 128 words of 18 bits,
tap k of bank b in word 64 b + k, because 2,080 words would need a second 2,048-word macro per
bank for 32 words. ``mode.rs_bank`` of the job selects the bank that is read, entries from 4,096
on are read from the side array, and the tap's half of a bank word is selected after the read.

A side array word holds one whole tap, so a host write into phase 64 goes straight to its write
port, and the job's reads of the other bank use the read port in the same cycle. A host table
write into phases 0 to 63 fills half a word, so it is merged into the bank by read-modify-write in
``eu_tbl_merge``. The merge keeps a copy of the word it last wrote, so a write into the other half
of that word goes to the RAM at once. A write into any other word reads that word and writes the
merged word in the next cycle. A write into yet another word that arrives in that next cycle is held
while the port writes, and its word is read one cycle later, a cycle in which only a write into the
held word can be taken. The merge therefore takes one write per cycle while the writes run through
the table in order, and one write every other cycle in any order. The register block sends at most
one table write every other cycle, because an APB transfer takes two cycles, and an assertion flags
a stream that the merge cannot take.

The merge holds the port of the written bank for up to three cycles from a write, and a job's
reads of its own bank cannot wait. The host must therefore write only a bank that no job uses.
The register block enforces this, because it refuses with PSLVERR a TBL_DATA write into a bank of
the active set, of a pending set or of a queued or running job (interface specification, Tables).
An assertion checks that the merge never takes the port of the bank being read.

Gain rule
^^^^^^^^^

The sum is kept at full precision (40 bits) and the output is

    y = sat16(round(sum c_k x_k / 2^17))

rounding half up. A prototype whose phases each sum to 1.0 (2^17) passes a DC input at its own
level, so the resampled block has the scale of the ring samples.

Output layout
^^^^^^^^^^^^^

Sample m of channel c (m = 0 to N + Lg - 1) is written at
``scratch_base + eu_off_rs(mode, slot, c) + 4 m``, I in bits 15:0 and Q in bits 31:16. The store
unit collects 64 outputs of every channel (16 beats each) in a buffer of two such groups and
writes one 16-beat burst per channel and group. The last group of a block is shorter, and the
strobes of its last beat cover only the samples of the block. Channels outside ``cmd.chan_mask``
are not written, and the bytes of the array past sample N + Lg - 1 are never written.

A write burst is requested only when its first two beats wait in a four-beat queue in front of W
and the rest are in the buffer, which then keeps W busy on every cycle. The queue feeds W through a
full-throughput register slice (``eu_skid``). A beat enters the slice only once the AW of its burst
is raised, and eu_axi_mgr takes a port's W beats only after it grants that AW, so this costs no
cycle. ``aw_len`` is loaded into a register together with ``aw_valid``, so every bit of ``wr_req_o`` comes from a flop. A block's done is sent once
every write has its B response and every read its last beat.

Throughput
^^^^^^^^^^

The filter spends 2 T cycles per output: lane l takes channel l on even cycles and channel l + 4 on
odd cycles, and the prototype port reads h[ph][k] and h[ph + 1][k] on the two cycles of tap k. An
output starts when every frame it needs is in the window and the buffer has room for it, and
outputs follow each other without a gap for T >= 2 (one idle cycle per output at T = 1). The fixed
cost of a block is the setup, the first frame's phase product, the first reads and the CORDIC
latency at the start, and the last group's writes and B responses at the end.

Each output consumes OSR (1 + a) frames of eight samples, so the filter needs 8 OSR (1 + a) / (2 T)
rotations per cycle. That is 0.25 at OSR 4 with T = 64, the mode of the architecture's budget
table, but 2.02 at OSR 4, T = 8 and a = +1%, which ``rs_cycles`` checks. The ring port also
delivers a whole beat of four samples in every cycle of a burst, and ``r_ready`` must stay high.
Two rotators would therefore need a buffer of at least one raw burst (16 beats, 2 kbit, two
register-file macros) in front of them, so the four data lanes are kept and only their angle path
is shared.

Refinement spans
^^^^^^^^^^^^^^^^

Besides block commands, the resampler takes span requests (``eu_rs_span_t``) from eu_dop_refine. A span is processed like a block, with the request's ``start``, ``step`` and ``count`` in place of the job's ``rs_start``, ``rs_step`` and N + Lg, the request's ``cd_step_in`` for the carrier ramp and its ``rot_origin`` in place of t_pre >> 8 as the ramp origin. The ring reads, the window, the rotation ahead of the filter, the prototype bank and the taps are those of the block pass. The request's ``to_scratch`` chooses where the outputs go.

With ``to_scratch`` clear, the outputs are streamed. Each output position of all eight channels becomes one ``eu_rs_point_t`` in a queue of four, and a credit per place keeps the filter from starting an output that the queue could not hold. ``point_valid_o`` and ``point_o`` come from an output register behind the queue, which is not counted in the credits and is cleared with the queue by an abort. A streamed point therefore reaches the port one cycle after it is queued. The last point carries ``last``, and ``span_done_o`` follows once every point has been taken and every ring read has returned, with ``span_error_o`` set if one of the reads answered with an error.

With ``to_scratch`` set, no point is produced and the store unit writes the span as it writes a block. Output j of channel h goes to ``base + h stride + 4 j`` for every channel h in the request's ``chan_mask``, in the sample format, rounding and saturation of the block outputs. The writes follow the burst rules of the block pass, one 16-beat burst per channel and group of 64 outputs, with the strobes of the last beat limited to the span. ``base`` and ``stride`` must be multiples of 256 bytes, so no burst crosses a 4 KB line, and this is asserted in simulation. The refinement arrays of the scratch layout (channel c at 512 + c S_span) meet it whenever the scratch area is aligned to 256 bytes, which the block arrays need for the same reason. ``span_done_o`` follows once every ring read has returned and every write has its B response, and ``span_error_o`` is set with it if a read or a write answered with an error. A write that answered with an error does not stop the span.

A span of either kind does not touch the job's position register, so a span between two blocks leaves the next block where the previous one ended. The positions inside a span are exact, as in a block. A block command takes precedence when both arrive together, and ``span_ready_o`` is low while anything runs and while ``abort_i`` is high. An abort during a span drops the queued points, or for a span written to scratch finishes only the bursts whose AW is already raised, and then drains the reads and writes as in a block before ``span_done_o``. A span must have 1 to 16,384 outputs, and the store's output and group counters are sized for that limit.

Abort
^^^^^

While ``abort_i`` is high, or after it was seen during a block, no new output is started, no new
read is issued and no new write burst is requested. The store unit holds the stop until its next
start. A write burst whose AW is already raised, taken or not, goes out with all its beats, which
are read from the store's own copy of the group it writes, and nothing else is written. A burst
whose AW is not yet raised is dropped. Its beats already read wait in the four-beat queue, which
passes a beat to the W register only once the AW of its burst is raised, so none of them reaches W,
and they are discarded behind the beats of the raised bursts. The abort clears the queue of closed
groups, which is not read or popped again before the next start. The unit then waits for every R
beat and B response still owed, reports done for the block and goes idle. A block aborted before its setup ends issues no traffic.
An R or B response other than OKAY sets ``axi_error`` in the done of the block, and the block runs
to its end. The error flags of the fetch and store units are cleared when a block or span is
accepted, so a command aborted before its setup ends reports no error, whatever the command
before it met.

Reset
^^^^^

A core reset drops the block in progress, and ``cmd_ready_o`` stays low until the reset ends. The
memory port is reset with the core, so no burst is left half done. The prototype banks keep their
contents, and the next command must start a job (``first`` set), because the position register
is cleared. A table write in the three cycles before a core reset can be lost, because the reset
also clears the input register and the write merge.

Storage
^^^^^^^

.. list-table::
   :header-rows: 1

   * - Array
     - Shape
     - Wrapper
   * - prototype phases 0 to 63, one per bank, two taps per word
     - 2,048 x 36
     - ``eu_ram_sp``
   * - prototype phase 64 of both banks, one tap per word
     - 128 x 18
     - ``eu_ram_1r1w``
   * - input window, 128 frames of two beats
     - 256 x 128
     - ``eu_ram_1r1w``
   * - burst buffer, two groups of eight channels by 16 beats
     - 256 x 128
     - ``eu_ram_1r1w``
   * - span point queue, four points of eight channels
     - 4 x 257
     - ``eu_fifo``, flops
   * - span point output register
     - 1 x 257
     - flops
   * - W register slice, data, strobes and last
     - 2 x 145
     - ``eu_skid``, flops

Synthesized alone with ``DESIGN=eu_resampler NUM_CORES=1 bash syn/run_flow.sh synth`` and timed at
WC with ideal clocks, the unit has 134,899 cells and 16,694 um² of logic, and the worst setup slack
at 333 MHz is +411 ps, from ``abort_i`` to ``span_ready_o`` (+1,580 ps between flops).

.. list-table::
   :header-rows: 1

   * - Macro
     - Count
     - Use
   * - fakeram7_2048x39
     - 2
     - prototype phases 0 to 63, one per bank
   * - fakeregfile_128x64
     - 9
     - input window and burst buffer, four each, and phase 64 of both banks

The macros take 9,184 um². The largest contributors of logic are the four-lane ``eu_cordic`` of
the fetch unit (62,342 cells, against 73,182 for four one-lane instances), eu_rs_core (31,994
cells) and eu_rs_store (15,126 cells). The span multiplier takes 5,867 cells, and the serial
product of the rotation phase leaves the rest of the fetch unit at 4,688 cells, where the 32 x 32
eu_umul it replaces took 11,832. The prototype banks with their write merge take 1,196 cells.
The registered write port (W slice and ``aw_len`` register) costs 1,257 cells in eu_rs_store, and
the point output register 716 cells in the unit's own logic.

Host prototype design
^^^^^^^^^^^^^^^^^^^^^

``scripts/design_rs_proto.py`` designs the table for a mode. It is a Kaiser-window sinc of
64 T + 1 points for 70 dB, with the cutoff at B/2, scaled to a DC gain of 1.0 per phase and
rounded to Q1.17. Its passband runs to B/2 minus half the Kaiser transition and its image band
starts at B/2 plus half of it, so whatever lies in the image band folds onto frequencies outside
the passband. The band-edge nulls of the subcarrier map must cover the transition band.

.. list-table::
   :header-rows: 1

   * - OSR
     - Taps
     - Passband edge
     - Image band from
     - Image rejection
     - Passband ripple
   * - 2
     - 64
     - 0.432 B
     - 0.568 B
     - 69.7 dB
     - 0.005 dB
   * - 4
     - 64
     - 0.365 B
     - 0.635 B
     - 69.0 dB
     - 0.005 dB

We take the rejection as the worst attenuation of the quantized, linearly interpolated kernel from the
start of the image band to 32 cycles per frame.

Measured results
^^^^^^^^^^^^^^^^

We run the RTL against an independent NumPy model that rotates and filters in double
precision with exact integer positions. The RTL must stay within 4 LSB of the model on every
component of every sample, with an RMS error of at most 1.5 LSB. The memory model adds random
latency of 2 to 24 cycles and backpressure unless noted.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
     - Test
   * - model against ``scipy.signal.resample_poly`` with the same prototype, ratio 129/64
     - identical
     - ``rs_poly``
   * - RTL against the model, OSR 2, a = 1/128, T = 16, two blocks
     - 0.50 LSB largest, 0.29 LSB RMS
     - ``rs_poly``
   * - every output at ph = 63, w = 1/2 (closing phase), five of eight channels
     - 0.60 LSB largest, masked channels untouched
     - ``rs_poly``
   * - a = 0 (OSR 2, T = 32), +1% (OSR 4, T = 16), -1% (OSR 2, T = 24), N + Lg not a multiple
       of 4
     - 0.64 LSB largest, no byte written past the block
     - ``rs_scale``
   * - accumulator after each of 24 blocks, 3,288 outputs per channel, rotation on
     - equal to rs_start + (b + 1)(N + Lg) rs_step bit for bit; final position 3.9e-8 frames
       from the true ratio 1.0031415926, and equal to it for 1 + a = 1029/1024
     - ``rs_accum``
   * - fc/B = 35, a = 1%, four tones across the band
     - every tone within 0.001 dB of its input level; without the rotation the tone at
       +0.3 B sits 69 dB down
     - ``rs_doppler``
   * - image tones on the RTL output, T = 64, six tones from the image band edge to fb/2
     - at least 75.4 dB down at OSR 2 and 68.9 dB at OSR 4, passband tones at 0.0 dB
     - ``rs_image``
   * - block window across the end of a 512-frame ring
     - 1.01 LSB largest
     - ``rs_ring``
   * - committed pointer advancing one frame per 40 cycles, two blocks
     - no read beyond it, 0.97 LSB largest
     - ``rs_ring``
   * - abort 5, 3,000 and 8,500 cycles into a block, memory latency up to 80 cycles
     - done 4, 14 and 98 cycles after the abort with nothing outstanding, next job correct
     - ``rs_abort``
   * - aborts timed into the store's burst writer (between channels, feeding before AW, feeding
       while the burst limit holds AW, AW raised, W partly sent, each also at a group's last
       channel), B latency 3 to 600 cycles, two and four bursts in flight
     - no AW after the abort, every burst's W beats equal to its AW length with WLAST last, every
       completed burst whole and within 4 LSB of the model, done 10 to 642 cycles after the abort
       with nothing outstanding, next job correct
     - ``rs_store_stop``, ``rs_store_stop_full``
   * - SLVERR on eight ring frames of block 1, DECERR on the scratch writes of block 2
     - ``axi_error`` set for those two blocks only, blocks 0 and 3 within 1.00 LSB, accumulator
       exact through all four
     - ``rs_axi_error``
   * - SLVERR on eight ring frames of block 1, then block 2 aborted 0, 3 and 7 cycles into its
       setup, then a fresh job; the same with spans
     - no burst issued by the aborted command and no AXI error in its done, block 0 of both jobs
       within 0.99 LSB
     - ``rs_abort_error``, ``rs_span_abort_error``
   * - core reset 2,500 cycles into block 1, command in the first cycle after it
     - fresh job accepted at once, its block within 0.99 LSB
     - ``rs_reset``
   * - prototype writes into one bank while the other is read, in order, in random order, by
       words with the halves swapped, as a random quarter of the entries and as interleaved word
       pairs, two seeds
     - every read during the writes and a read-back of every entry equal to a model of the
       tables (56,272 and 56,330 reads)
     - ``rs_proto_tables``
   * - cycles per block, N = 256, Lg = 32, OSR 4, fast memory
     - 37,170 at T = 64 (budget 36,864 plus 306), 4,797 at T = 8 (4,608 plus 189)
     - ``rs_cycles``
   * - N = 8,192, Lg = 1,000, OSR 2, T = 16, one block
     - 294,437 cycles (budget 294,144 plus 293), 1.15 LSB largest
     - ``sweep.py``
   * - N = 8,192, Lg = 2,047, OSR 4, T = 64, one block
     - 1,311,065 cycles (budget 1,310,592 plus 473), 1.04 LSB largest
     - ``sweep.py``
   * - N = 2,048, Lg = 200, OSR 2, T = 64, three blocks
     - 288,071 cycles per block at most (budget 287,744 plus 327), 1.20 LSB largest
     - ``sweep.py``

The last three rows come from ``dv/unit/rs_common/sweep.py``, which is not in the test list and
reuses the bench that the ``rs_poly`` test builds.

Doppler refinement
~~~~~~~~~~~~~~~~~~

eu_dop_refine runs the refinement pass of a job (see "Refinement pass" under "Jobs and the Doppler scale"). eu_job_seq starts it with the job at the head of the queue and takes back the refined preamble and postamble times. For each span the unit has the resampler write the span of every active hydrophone to the job's scratch area, at step 1 + a, and correlates each hydrophone against the stored 8-bit reference by forward and inverse transforms on eu_fft. It sums the powers of the hydrophones into one profile per span, finds the same-path peaks, correlates the nine lags around each peak again on MAC lanes, exactly, and interpolates the peaks to 1/256 sample. It reads the references through a port of the detector's reference banks, uses port A of eu_fft and has a read and a write port to scratch.

The unit is built from these modules:

- ``eu_dr_xcorr``, the correlation by transforms, with ``eu_dr_xrd``, ``eu_dr_xwr``, ``eu_dr_xmul`` and ``eu_dr_xpow`` (see Correlation by transforms);
- ``eu_dr_seq``, the sequence of the pass: settings, correlation commands, span requests, the position multiplier and the response;
- ``eu_dr_profile``, the two profile memories (``eu_dr_pmem``) and the peak search (alignment, path choice and the two ±2 neighbourhoods), with the channel sum in ``eu_dr_psum`` and the alignment lanes in ``eu_dr_align``. eu_dr_profile also keeps the largest word of each profile as the channel sum writes it, and eu_dr_align takes the floor of the alignment from the root of that word;
- ``eu_dr_isqrt``, the pipelined square root that turns profile powers into amplitudes for the alignment;
- ``eu_dr_snap``, the snapshot correlator: ``eu_dr_mac`` with four lanes that serve the eight hydrophones over a chunk of up to 16 lags, the prefetch of the reference and the scale of the finished snapshot;
- ``eu_dr_fine``, the fine timing over the hydrophones. Its grid and parabola are ``eu_fine_grid``, the module that the detector's ``eu_det_fine`` also uses, with the fractional-delay table (``eu_det_fd_rom``) and an ``eu_div`` divider.

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``job_i``
     - in
     - job record of the head job. The unit takes ``t_pre``, ``t_post`` (coarse, sweep bias removed), ``ratio``, ``cd_step_in``, ``chan_mask``, ``scratch_base`` and the mode fields ``pre_len``, ``post_len``, ``pre_bank``, ``post_bank`` and ``refine_win`` at the start. The record must not change until the response.
   * - ``start_valid_i``, ``start_ready_o``
     - in, out
     - start of a pass, ready only while the unit is idle
   * - ``abort_i``
     - in
     - job abort, the same signal as the resampler's
   * - ``rsp_valid_o``, ``rsp_o``
     - out
     - one pulse per pass with ``eu_refine_rsp_t`` (status, refined ``t_pre`` and ``t_post``)
   * - ``busy_o``
     - out
     - high from the cycle after the start to the cycle of the response, from a flop
   * - ``span_valid_o``, ``span_ready_i``, ``span_o``
     - out, in, out
     - span request to the resampler (``eu_rs_span_t``), valid and data from flops
   * - ``point_valid_i``, ``point_ready_o``, ``point_i``
     - in, out, in
     - resampled points of an open snapshot span (``eu_rs_point_t``), all eight hydrophones
   * - ``span_done_i``, ``span_error_i``
     - in
     - end of the open span after its last ring read and, for a span to scratch, its last B response, with its AXI error flag
   * - ``ref_req_o``, ``ref_rsp_i``
     - out, in
     - reads of the detector's reference banks (``eu_ref_rd_req_t``, ``eu_ref_rd_rsp_t``)
   * - ``fft_req_o``, ``fft_rsp_i``
     - out, in
     - client port of eu_fft (``eu_fft_req_t``, ``eu_fft_rsp_t``), port A in the block
   * - ``rd_req_o``, ``rd_rsp_i``
     - out, in
     - scratch reads of the correlation (``eu_mem_req_t``, ``eu_mem_rsp_t``), AXI port MemDrRd
   * - ``wr_req_o``, ``wr_rsp_i``
     - out, in
     - scratch writes of the correlation, AXI port MemDrWr

Every request, response and memory type is a type parameter, with the types above as defaults.

Sequence and status
^^^^^^^^^^^^^^^^^^^

At the start the unit takes W = min(``refine_win``, RefineWinMax) and the scratch arrays from ``scratch_base`` with the layout functions of ``eu_pkg`` (``eu_off_refine_span``, ``eu_refine_span_stride``, ``eu_off_refine_spec``, ``eu_refine_nf_log2``). It then works through these steps:

1. For the preamble and then the postamble span, it gives ``eu_dr_xcorr`` one command (``nf_log2`` = eu_refine_nf_log2(L, W), the span array and the spectrum array) and the resampler one span request with ``to_scratch`` set: the whole span from t_c - W (1 + a), L + 2 W outputs, ``base`` the array of channel 0 and ``stride`` the span stride. The correlation computes the reference spectrum while the span is written. Once ``span_done_i`` comes without an error, the unit tells the correlation that the span is ready, and it waits for the correlation's done. The powers of every channel and lag go to ``eu_dr_profile`` as they come.
2. The peak search on both profiles.
3. The preamble snapshot and its fine timing, then the postamble snapshot and its fine timing. A snapshot is a span request without ``to_scratch`` for L + 8 points that start four lags before the chosen peak. The points stream to the lanes, which give the exact correlation of the nine lags.

Every span request carries the coarse ratio as its step, ``cd_step_in``, the integer part of the whole span's start as the rotation origin, and the channel mask. Masked hydrophones are not written and enter the lanes as zero. The reference port belongs to the correlation from its command to its done, and to the snapshot lanes otherwise.

.. list-table::
   :header-rows: 1

   * - Status
     - When
     - Times returned
   * - ``RefineOk``
     - both peaks found
     - refined
   * - ``RefineNoPeak``
     - W below 4, an empty channel mask, an alignment that leaves no candidate lag, or peaks beyond the interval bound of the refinement pass, checked after both fine timings
     - coarse
   * - ``RefineAborted``
     - ``abort_i`` during the pass
     - coarse
   * - ``RefineAxiError``
     - a span ends with ``span_error_i``, or the correlation ends with its error flag
     - coarse

After an abort or an error the unit requests no further span, stops the correlation, drops the points of an open snapshot span, and responds once the open span has its ``span_done_i`` and the correlation its done. The unit does not remove the residual sweep bias, which eu_job_seq takes out when it recomputes the scale.

Registered outputs
^^^^^^^^^^^^^^^^^^

These outputs come from flops so that the far side keeps its 40% of the cycle:

- ``busy_o`` is set from the next state of the pass (the start in the idle state, any state but the response otherwise). It rises and falls in the same cycles as the state decode it replaces, so port A of eu_fft changes owner in the same cycle as before and never lets eu_cfo and the pass on together. An assertion compares the flop with the decode.
- ``span_valid_o`` and ``span_o`` are registered copies of the request decode and fields, offered one cycle after the unit enters a request state. An abort withdraws the request one cycle late. A span that the resampler takes in that cycle is open when the unit enters the drain, which waits for its ``span_done_i`` as for any open span.
- ``wr_req_o`` w_valid and w_last of ``eu_dr_xwr`` are set from the next owed and sent beat counts. Assertions compare them with the counts they replace, so the W channel timing is unchanged.
- ``ref_req_o`` comes from a one-entry register after the select between the correlation and the snapshot lanes. The register loads whenever it is empty or the detector takes its read, so reads still issue one per cycle. A read counts as taken, and in flight, once it enters the register. The correlation's done waits for its reads to be answered, and the snapshot lanes hand the port back only at the end of the pass, so the detector's answers still reach the owner of their read. Each read takes one cycle longer, and the in-flight counter of ``eu_dr_xcorr`` is 3 bits wide to cover that.

The pass in ``dr_cycles`` takes 26 cycles more than before these registers (3,663,872 against 3,663,846). The unit run (``DESIGN=eu_dop_refine NUM_CORES=1 bash syn/run_flow.sh synth``) gives these figures at the slow corner, with the reset trees cut. The worst path ends at ``point_ready_o``.

.. list-table::
   :header-rows: 1

   * - RTL
     - Cells
     - Area (um², without macros)
     - Macros
     - Setup WS (ps)
   * - without the output registers
     - 182,198
     - 21,411
     - 9
     - +368.6
   * - with the output registers
     - 183,077
     - 21,533.2
     - 9
     - +309.4

Correlation engine
^^^^^^^^^^^^^^^^^^

The lag profile comes from the correlation by transforms below, which reads every span from scratch once and needs no memory for the lags in the unit. The MAC lanes are kept for the snapshots only, because the fine timing interpolates between the complex correlations of neighbouring lags, and the lanes give them exactly for given lags. With the fine timing on exact values, the refined times follow exactly from the chosen lags, and the transform rounding can move only a lag choice between candidates that are closer than its error.

``eu_dr_profile`` sums the channel powers by a read, modify and write of the profile memory. The first channel's power of a lag is written, and each later channel's power is added to the stored word. The memory has one port, so a power is not taken in the cycle in which a sum is written back, and the stream runs at one power per two cycles. The add pipeline never holds the same lag twice, because the stream gives the lags of one channel in order and the next channel's lags start over from 0 only after 2 W + 1 of them.

The snapshot lanes (``eu_dr_mac``) hold a point while they step through the nine lags, two cycles a lag, the lower four hydrophones and then the upper four. Point n meets lag k with reference sample j = n - k, and only 0 <= j < L adds. The last 16 reference samples sit in a small ring that is written once per point, so the detector's port is read once per point, and a lag is finished at j = L - 1. A point takes 18 cycles of the lanes, which the resampler's rate of one point per 2T cycles hides for T >= 9.

The accumulators of a lag are one word of a one-port RAM. The word is read in the first cycle of the lag and written back once, four cycles after the upper half, so the lanes use the port in alternate cycles. A point starts only in a read cycle, which keeps every write-back out of the read cycles, and the 18 cycles of a point leave the write-back of a lag ahead of its next read. The accumulators end the chunk holding the snapshot, and ``eu_dr_fine`` reads them there, one lag of all hydrophones in the cycle before each tap. The common scale of the fine stage comes from the bits that the parts of the finished lags span, collected in ``eu_dr_snap`` as the lags finish.

Correlation by transforms
^^^^^^^^^^^^^^^^^^^^^^^^^

``eu_dr_xcorr`` computes the lag correlations of one span with transforms on eu_fft instead of MAC lanes. The resampler writes the span of every active channel to the job's scratch area, the unit reads each channel back once, and for every channel it runs one forward and one inverse transform of Nf = 2^nf_log2 points. The reference spectrum is computed once per span and kept in scratch. The unit uses port A of eu_fft while the pass runs.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``cmd_valid_i``, ``cmd_ready_o``, ``cmd_i``
     - in, out, in
     - one span (``eu_dr_xcorr_cmd_t``), ready only while the unit is idle
   * - ``span_ready_i``
     - in
     - level, the span array is in scratch and every write to it has its B response
   * - ``abort_i``
     - in
     - job abort
   * - ``power_valid_o``, ``power_ready_i``, ``power_o``
     - out, in, out
     - one power per channel and lag (``eu_dr_power_t``)
   * - ``done_o``, ``error_o``
     - out
     - one pulse per command, after the last power is taken and every transform and burst of the command has finished, with ``error_o`` when a read or write was answered SLVERR or DECERR
   * - ``fft_req_o``, ``fft_rsp_i``
     - out, in
     - client port of eu_fft
   * - ``rd_req_o``, ``rd_rsp_i``
     - out, in
     - read-only burst port (AR and R only)
   * - ``wr_req_o``, ``wr_rsp_i``
     - out, in
     - write-only burst port (AW, W and B only)
   * - ``ref_req_o``, ``ref_rsp_i``
     - out, in
     - reads of the detector's reference banks

The steps for one span are:

- The reference r(k), k = 0 to L - 1, is read from the detector's table, zero-padded to Nf and transformed. The result R is rounded to the scratch sample format and written to the spectrum array. This step does not need the span, so it runs while the resampler still writes.
- After ``span_ready_i``, the span y_h(j), j = 0 to L + 2 W - 1, of each active channel is read, zero-padded to Nf and transformed forward. Words past the span in its last beat are replaced by zeros.
- Each bin Y(k) of the forward result is multiplied by conj(R(k)), with R read back from scratch in bin order, and the rounded product is the input of the inverse transform.
- Inverse point m, m = 0 to 2 W, is c_h(m - W). Because Nf >= L + 2 W, the circular correlation does not wrap into these points. The unit emits \|c_h\|^2 with ``lag = m``, ``first`` on the lowest channel of the mask and ``last`` on m = 2 W of the highest channel. The points above 2 W are taken at full rate and dropped.

Channels are processed in ascending order and in pairs, with the commands forward h, forward h', inverse h, inverse h'. The engine loads each transform while it unloads the transform granted two before it, so the input of inverse h is formed from the output of forward h as that output streams out, and the butterfly never waits for a load. A last unpaired channel runs forward and inverse back to back. The order relies on eu_fft granting no other client while a command runs, which holds in the block because eu_cfo, the other user of port A, and eu_omp on port B are both idle until the job's first block. A transform of the other port granted between a forward and its inverse could leave the inverse waiting for a grant that needs the forward result to drain first. The product stage holds a queue entry for every point it has accepted, so it takes the forward output without regard to the engine's input handshake. The engine accepts every queued product, because those points have already been read out of the buffer that the inverse loads into.

Number formats
""""""""""""""

Every exponent is tracked, so that a power comes out in units of the exact integer correlation (16-bit samples times 8-bit references).

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Value
   * - reference input
     - 8-bit I and Q, sign-extended to the 18-bit input
     - r(k)
   * - span input
     - 16-bit I and Q, sign-extended to the 18-bit input
     - y_h(j)
   * - reference spectrum in scratch
     - 16-bit I and Q, the 18-bit result rounded by 2 bits (halves up) and clamped
     - R = word · 2^(e_R + 2)
   * - product
     - 18 x 16-bit products summed in 35 bits, rounded by 15 bits (halves up) and clamped to 18 bits
     - Y conj(R) = input · 2^(e_Y + e_R + 17)
   * - inverse result
     - 18-bit I and Q
     - c_h(m - W) = point · 2^E with E = e_X + e_Y + e_R + 17 - nf_log2
   * - power
     - exponent p + 2E with p the leading one of I^2 + Q^2, 24-bit mantissa truncated
     - mant · 2^(exp - 23)

Here e_R, e_Y and e_X are the ``out_exp`` values of the reference, forward and inverse transforms. The product shift of 15 bits keeps every product inside 18 bits, because the engine keeps its results below 2^17 and the stored spectrum is below 2^15. A power below 1 is given as zero (``exp`` = PowZeroExp), and so is an all-zero point.

Scratch and memory traffic
""""""""""""""""""""""""""

The unit uses the refinement arrays of the scratch area as given in the interface specification (Scratch layout): the span of channel h at ``span_base + h span_stride`` and the spectrum of Nf words at ``spec_base``. Both are 256-byte aligned, so every burst is an INCR burst of up to 16 beats that starts on a 256-byte boundary and never crosses 4 KB.

- Reads go through a 64-beat queue (an ``eu_ram_1r1w`` behind ``eu_fifo``), and a read burst is requested only when the queue has room for all its beats, so up to four bursts are in flight. The reads follow the engine's load order: the spans of both channels of a pair, then the spectrum twice.
- The spectrum is written through a 32-beat queue (an ``eu_ram_1r1w`` behind ``eu_fifo``), and a write burst is requested only when all its beats are queued.
- The spectrum is read back only after every write to it has its B response, because the read and write ports give no order between them.

For n active channels a span costs 4 (L + 2 W) n bytes of span reads, 4 Nf n bytes of spectrum reads and 4 Nf bytes of spectrum writes. At Nf = 8,192 with eight channels that is 0.5 MB in about 0.25 M cycles, well within the port's capacity.

Abort and errors
""""""""""""""""

After ``abort_i``, or once a read or write is answered SLVERR or DECERR, the unit requests no new burst, transform or reference read and emits no more powers. A transform command that is already raised is kept until it is granted. Every granted transform is then fed zeros for its remaining input, and every result is taken and dropped. The unit waits for the R beats and B responses of every burst in flight, sends the W beats of every write burst whose AW was accepted, and then pulses ``done_o``. Beats of a write burst that was never requested are dropped at the next command.

Cycle cost
""""""""""

With n active channels and T the cycles of one back-to-back transform (1.75 Nf + 100, see FFT engine, Measured figures), the unit needs about ::

   Nf + 2 n T + Nf

cycles after ``span_ready_i``: the first forward load, the 2 n transforms on the butterfly and the unload of the last inverse. An odd n adds about Nf, because the last inverse loads while the butterfly has nothing to compute. The reference spectrum adds nothing to this when the span is ready at least Nf + T cycles after the command, because it then runs while the resampler writes.

.. list-table::
   :header-rows: 1

   * - Case
     - Cycles after span ready
     - Measured by
   * - L = 4,096, W = 1,024, Nf = 8,192, eight channels
     - 246,948 (formula 247,360)
     - ``dr_xcorr``, seed 1
   * - L = 64, W = 4, Nf = 128, one channel
     - 946
     - ``dr_xcorr``, seed 1

Against the 9.17 M cycles of the MAC lanes per span at this size, the transforms are 37 times faster.

The test ``dr_xcorr`` compares every power with the exact integer correlation and allows an error of 2^-10 of the channel's largest power, plus 1e-3 of the power itself, plus 1. The largest error over its three seeds is 5.1e-4 of the channel's largest power, found on a noise-only channel at Nf = 8,192, where the profile has no dominant peak.

Storage
"""""""

.. list-table::
   :header-rows: 1

   * - Memory
     - Shape
     - Bits
     - Wrapper
   * - read queue
     - 64 × 128 bits
     - 8,192
     - ``eu_ram_1r1w`` in ``eu_fifo``
   * - write queue
     - 32 × 128 bits
     - 4,096
     - ``eu_ram_1r1w`` in ``eu_fifo``
   * - reference, product and power queues
     - 8 × 16, 8 × 36 and 8 × 45 bits
     - 776
     - flops

The modules are ``eu_dr_xcorr`` (commands, engine port, exponents and completion), ``eu_dr_xrd`` (span and spectrum reads), ``eu_dr_xwr`` (spectrum writes), ``eu_dr_xmul`` (spectrum product) and ``eu_dr_xpow`` (powers).

Number formats
^^^^^^^^^^^^^^

- A channel power comes from ``eu_dr_xcorr`` as a 7-bit exponent and a 24-bit mantissa with the leading one at bit 23, in units of the exact integer correlation, and zero as the exponent code PowZeroExp (127). A word compares as its value.
- The channel sum aligns the smaller of two words to the larger exponent (mantissa bits shifted out are dropped), adds the mantissas, shifts the sum right by one place with the exponent raised by one when it carries, and truncates. Over eight channels the truncation moves a profile entry by less than 8 · 2^-23 of its value. The profile RAM leaves the leading one implicit (see Storage).
- For the alignment each profile is scaled to a 48-bit fraction of its own largest entry, and a 24-bit integer square root gives the amplitude. The floor is the root of the largest entry's own scaled value shifted right by two places, and it is subtracted from every amplitude with a result of at least zero. Scores are exact sums of 48-bit products in 60 bits. Shifts are taken in increasing order, and a score must be strictly larger to win.
- For the path choice both profiles are scaled to 24-bit fractions of the larger of their two largest entries and added.
- The snapshot correlation is exact: 16-bit samples times 8-bit references, summed over up to 4,096 terms in 37 bits.
- The fine stage shifts the nine snapshot values of all hydrophones right by one common amount, so that the largest part fits 18 bits, and then uses the detector's arithmetic: 2.14 taps, 19-bit interpolated values, their squares summed over hydrophones in 42 bits, and the parabola vertex from a 6-bit quotient rounded to the nearest half step with halves away from zero.
- The refined time is t_c - W (1 + a) + (p + u/256)(1 + a), with p the span index of the peak and u the fine offset. It is computed with 40 fractional bits and rounded to the 8 of the time stamp, halves up.

The transforms leave an error in the profile, which we bound by 2^-10 of the profile's largest entry: eu_fft rounds each part to 2^-18 of its block's largest part in each of the seven passes of the forward and of the inverse transform, the stored spectrum is rounded to 2^-16 and the product to 2^-18, which adds up to 1.0e-4 of the largest correlation amplitude, and the largest spectrum bin is at most four times the average for the references we use, so a power moves by at most 8.2e-4 of the largest. The unit tests hold the profiles to this bound and accept a lag other than the model's only where the model's own candidates are closer than such an error can move them. The largest error measured is 2.5e-5 of the largest entry.

Storage
^^^^^^^

.. list-table::
   :header-rows: 1

   * - Memory
     - Shape
     - Bits
     - Wrapper
     - Macros
   * - profiles (``eu_dr_pmem`` in ``eu_dr_profile``)
     - 2 × 2·RefineWinMax × 30 bits, and the last lag of each in a register
     - 122,940
     - ``eu_ram_sp``, one each
     - 2 fakeram7_2048x39
   * - snapshot accumulators and snapshot (``eu_dr_mac``)
     - 16 lags × 8 hydrophones × 2 × 37 bits
     - 9,472
     - ``eu_ram_sp``
     - 3 fakeram7_64x256
   * - read queue (``eu_dr_xrd``)
     - 64 × 128 bits
     - 8,192
     - ``eu_ram_1r1w`` in ``eu_fifo``
     - 2 fakeregfile_64x64
   * - write queue (``eu_dr_xwr``)
     - 32 × 128 bits
     - 4,096
     - ``eu_ram_1r1w`` in ``eu_fifo``
     - 2 fakeregfile_64x64
   * - reference, product and power queues (``eu_dr_xcorr``)
     - 8 × 16, 8 × 36 and 8 × 45 bits
     - 776
     - flops
     -
   * - reference ring (``eu_dr_mac``)
     - 16 × 16 bits
     - 256
     - ``eu_ram_1r1w`` (flops)
     -
   * - span point queue (``eu_resampler``)
     - 4 × 257 bits
     - 1,028
     - flops
     -

The total is 147 kbit in nine macros with RefineWinMax = 1,024, against about 70 kbit in the memory budget, and the profiles are most of it. A profile word is stored without the leading one of its mantissa, and zero takes the exponent code 127, which no power reaches, so the RAM holds 30 bits a lag and returns exactly the 31-bit word. At W = 512 the profiles would take 61 kbit.

We chose the shapes for the macro count of the unit:

- A window has 2 W + 1 lags. A profile of 2,049 words would need two rows of tiles (nine 256 × 32 macros in the wrapper's choice), so the RAM holds 2,048 lags and the last lag sits in a 30-bit register beside it. The two profiles stay in two RAMs, because the alignment and the path choice read both in the same cycle at different lags.
- The accumulators were a register file read and written every cycle, 592 bits wide, which takes ten 64 × 64 macros once no macro under 4 kbit is used. They are now one word per lag in a one-port RAM that is read once and written once per lag, with the lanes working on four hydrophones a cycle. That halves the lane multipliers and costs nine lane cycles a point, which the resampler's 2T cycles a point hide at T >= 9.
- The snapshot is no longer copied into 5,328 flops. ``eu_dr_fine`` reads it from the accumulators, and only its 37-bit spread is kept beside them.
- The write queue of exactly 4 kbit would stay in flops by the FIFO's own threshold (about 19 k cells), so ``eu_dr_xwr`` asks for the RAM. The read and write queues stay apart, because the spectrum can still be written while the first span is read.

The figures before the change are those of the unit in the last ``make synth`` of the block, and the figures after it come from the unit synthesized alone with ``DESIGN=eu_dop_refine syn/run_flow.sh synth``, in the same flow and at the same corner.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - cells
     - 232,206
     - 182,198
   * - macros
     - 33: 18 fakeram7_256x32, 13 fakeregfile_32x46, 2 fakeregfile_64x64
     - 9: 2 fakeram7_2048x39, 3 fakeram7_64x256, 4 fakeregfile_64x64
   * - largest contributors (cells)
     - eu_dr_mac 59,530, eu_dr_profile 32,877, eu_fifo 19,147
     - eu_dr_align 51,789, eu_dr_mac 35,770, eu_fine_grid 16,390
   * - setup WS at WC, reset trees cut
     - +371.6 ps
     - +368.6 ps
   * - worst path between registers
     - +924.3 ps
     - +1,471.2 ps

The spans and the reference spectrum are kept in the job's scratch area (see the interface specification, Scratch layout), 8 S_span + 4 Nf bytes after the info slots, 229,376 bytes at W = 1,024 and L = 4,096.

The alignment correlates the whole postamble profile against the whole preamble profile. Every power is scaled to a 48-bit fraction of its profile's largest entry and the floor is subtracted from its root, so only entries above 1/16 of the largest power add to a score. Such entries can lie anywhere in the window, so neither profile can be cut to the candidate region without changing the scores.

Cycle cost
^^^^^^^^^^

With n active hydrophones, T prototype taps (one span output per 2T cycles from the resampler), Nf = 2^eu_refine_nf_log2(L, W) and the engine's 1.75 Nf + 100 cycles per transform (see FFT engine), the pass takes at most about ::

   C = 2 [ (L + 2W) 2T + 2n (1.75 Nf + 100) + 2n (2W + 1) ]
       + ceil((2W + 1) / 8) (2W + 37) + 2 (L + 8) max(2T, 18) + 2 · 33 · n · 8

per pass: for each span the resampler's writes, the 2n transforms after the span is ready and the channel sum at two cycles a power, then the alignment, the two snapshots and the fine timing. The reference spectrum is left out because it is computed while the span is written, and the channel sum mostly overlaps the inverse transforms. The pass must stay within 1.1 C.

The table gives the terms at the largest window and references (W = 1,024, L = 4,096 at both ends, Nf = 8,192, T = 64, eight hydrophones).

.. list-table::
   :header-rows: 1

   * - Step
     - Count
     - Cycles
   * - span writes
     - 2 × 6,144 outputs, 128 cycles each
     - 1.57 M
   * - transforms after the span is ready
     - 2 × 16 transforms of 8,192 points at 14,436 cycles
     - 0.46 M
   * - channel sum
     - 2 × 8 × 2,049 powers, 2 cycles each
     - 0.07 M
   * - alignment
     - 257 groups of 8 shifts, 2,049 + 36 cycles each
     - 0.54 M
   * - snapshot chunks (9 lags at the chosen peaks)
     - 2 × 4,104 points, 128 cycles each
     - 1.05 M
   * - fine timing
     - 2 × 33 points × 8 hydrophones × 8 taps
     - 4.2 k
   * - formula C
     -
     - 3.69 M
   * - whole pass, measured by ``dr_cycles``
     -
     - 3.66 M (11.0 ms)

At the search start the largest entry of each profile takes one slot of the root pipeline while the first group of shifts is read, so the floor adds no cycle (``dr_cycles`` measures 3,663,872 cycles with and without it). The budget of ``dr_cycles`` is 1.1 C, 4.06 M cycles. The resampler's span writes and snapshots now take most of the pass, and the correlation itself takes 0.46 M cycles where the MAC lanes took 18.35 M.

FFT engine
~~~~~~~~~~

eu_fft is one memory-based FFT engine shared by two clients, eu_cfo on port A and eu_omp on port B. While the refinement pass runs (``busy_o`` of eu_dop_refine), the top gives port A to eu_dop_refine through a select of its own (``eu_fft_share``). The pass runs between jobs, so eu_cfo and eu_omp have no transform in flight then, and an assertion in that select checks that neither requests one.
It computes transforms of 32 to 8,192 points one at a time, with one radix-4 butterfly per cycle in
18-bit block floating point, and returns each result in natural order to the client that issued it.
While one transform computes, the engine returns the previous result and takes in the next input, so
a client that streams back to back keeps the butterfly busy.

Client port
^^^^^^^^^^^

Each client port is a pair of eu_fft_req_t and eu_fft_rsp_t structs.

==============  =========  ======================================================================
Signal          Direction  Meaning
==============  =========  ======================================================================
cmd_valid       in         The client requests one transform
cmd_log2n       in         log2 N, 5 to 13, valid with cmd_valid
cmd_inverse     in         1 for the inverse transform, valid with cmd_valid
cmd_ready       out        The engine grants the request (handshake with cmd_valid)
in_valid        in         An input point is offered
in_data         in         Input point, 18-bit I and Q (cplx18_t)
in_ready        out        The engine takes the point (handshake with in_valid)
out_valid       out        A result point is offered
out_data        out        Result point, 18-bit I and Q (cplx18_t)
out_last        out        Asserted with point N - 1 of a result
out_exp         out        Signed block exponent of the result, constant over the transform
out_ready       in         The client takes the point (handshake with out_valid)
==============  =========  ======================================================================

A transfer takes place on a rising clock edge where valid and ready are both high.
A transform runs as follows.

- The client raises cmd_valid with cmd_log2n and cmd_inverse and holds them until cmd_ready.
  The engine samples the command into a register and grants it from there, and cmd_ready comes
  from a flop a cycle after the grant, so it is asserted in the third cycle of a request at the
  earliest.
- The engine grants one transform at a time. When both clients request in the same cycle, the
  client that was not granted most recently wins, so two competing clients alternate.
- After the grant the client streams exactly N points x[0] to x[N-1] in natural order with
  in_valid and in_ready. The engine takes one point per cycle when it is not stalled.
- The result goes back to the same client in natural order, X[0] first, one point per cycle when
  out_ready is high. out_last is asserted with X[N-1] and out_exp holds the same value for every
  point of the result.
- Results leave in the order the commands were granted. A client may issue its next command and
  stream its next input while its previous result is still being returned.

The forward transform is X[k] = sum over n of x[n] exp(-j 2 pi k n / N). The inverse transform uses
exp(+j 2 pi k n / N) and has no 1/N factor. A client that wants the scaled inverse subtracts
log2 N from out_exp. The true result is out_data * 2^out_exp in the units of in_data.

The following rules apply to clients.

- A client must return out_ready without waiting for its own input or command handshakes. The next
  load can share a buffer with the previous unload and follows its read pointer, so a client that
  holds back out_ready until its next input is taken can stall the engine for both clients.
- cmd_log2n must lie in 5 to 13. An assertion flags any other value, and the engine clamps it into
  that range.
- No port signals cmd_ready, in_ready or out_valid while the unit is in reset or in the first cycle
  after it leaves reset, that is in the first two cycles after rst_ni rises. A reset discards the
  transforms in flight on both ports. A command raised in the first cycle after reset sees
  cmd_ready in its third cycle.

Port registers
^^^^^^^^^^^^^^

Each client port passes through its own ``eu_fft_port``, so every request bit meets a flop and
every response bit comes from one. The engine behind the ports is unchanged.

- The command is sampled every cycle. The arbiter works on the sampled command, and the grant is
  returned as cmd_ready one cycle later. The two samples after a grant still hold the accepted
  command and are masked.
- in_valid and in_data are captured without qualification and pushed into a three-entry queue a
  cycle later. in_ready is a flop that counts a point in the capture stage whenever it was high,
  so full throughput needs three entries.
- Results leave through an ``eu_skid`` per port, which holds out_data, out_last and out_exp with
  each point. An unload for one client waits until the other port's slice is empty, so only one
  port shows out_valid at a time.

Only out_ready reaches logic in the engine, as the ready half of a pair whose valid and data are
registered. The registers add latency and no cycle per point, so the periods under Measured
figures are those of the engine without them.

The unit run (``DESIGN=eu_fft NUM_CORES=1 bash syn/run_flow.sh synth``) gives these figures at
the slow corner, with the reset trees cut. The worst path now runs from out_ready into the
output slice.

==========================  =========  ===========================  ======  =============
RTL                         Cells      Area (um², without macros)   Macros  Setup WS (ps)
==========================  =========  ===========================  ======  =============
without port registers      78,593     8,753                        12      +458.1
with port registers         78,719     8,911.8                      12      +1,537.7
==========================  =========  ===========================  ======  =============

Number formats and scaling
^^^^^^^^^^^^^^^^^^^^^^^^^^

Data are 18-bit two's complement I and Q everywhere inside the engine. Twiddles are 18-bit with
1.0 at 2^16. They come from a table of cos and sin over the first octant (1,024 entries of a 17-bit cos
and a 16-bit sin, generated by rtl/fft/gen_twiddle_rom.py, and a registered constant for the
entry at pi/4) and are unfolded to the full circle by symmetry. The inverse transform uses the conjugate twiddles.

Every pass computes its butterflies at full width (20-bit sums, 40-bit products), adds a rounding
half, shifts right by 16 + s and saturates to plus or minus (2^17 - 1). The shift s is chosen before
the pass from the largest magnitude estimate E of the pass's input, max(\|I\|, \|Q\|) + min(\|I\|, \|Q\|)/2,
which never underestimates \|x\|. It is the smallest shift that keeps every result magnitude below 2^17
given a growth of at most 4 in a radix-4 pass and 2 in a radix-2 pass.

=============  ==================  ==================  ==================  ================
Pass           s = 0               s = 1               s = 2               s = 3
=============  ==================  ==================  ==================  ================
radix-4        E < 2^15            E < 2^16            E < 2^17            otherwise
radix-2        E < 2^16            E < 2^17            otherwise           never
=============  ==================  ==================  ==================  ================

The first pass may also shift left, so that a small input uses the full width before any rounding.
It takes s = -k when E < 2^(15 - k), for k up to 14. Later passes never shift left, which keeps the
exponent of an all-zero input in range. out_exp is the sum of the shifts of all passes and lies
between -14 and 21. A result only saturates when rounding carries it to 2^17, so saturation is an
error of one LSB at most.

Dataflow
^^^^^^^^

The engine runs decimation in frequency. It makes floor(log2 N / 2) radix-4 passes with spans N/4,
N/16 and so on, and a last radix-2 pass when log2 N is odd. The radix-2 pass has unit twiddles. It
runs two radix-2 butterflies per cycle in the first adder stage of the radix-4 datapath. Every pass
takes N/4 cycles, reading four points and writing four points per cycle.

The last pass writes each result to its natural index, so the digit reversal costs no pass. Input and
output then both sit in natural order, and one buffer can be unloaded and loaded in the same order at
the same time.

Three buffers of four one-port banks hold the data. At 8,192 points each bank is an eu_ram_sp of
2,048 words of 36 bits on one fakeram7_2048x39 macro, twelve macros in all. A transform is loaded into
a free buffer. It then computes between that buffer and a scratch buffer, reading one and writing the
other on alternate passes, and its result ends in one of the two. The result is unloaded while the
next transform computes in the other two buffers, and the transform after that is loaded into the
result's buffer behind the unload's read pointer. When a load write and an unload read meet in one
bank, the load write goes first and the unload read waits a cycle.

Bank mapping
^^^^^^^^^^^^

A word with address a (bits a12 to a0) is placed in row a >> 2 of bank {b1, b0}, where

- b0 is the XOR of the even bits a0, a2, a4 and so on,
- b1 is the XOR of a0 and the odd bits a1, a3, a5 and so on.

The four words of a row are in four different banks, so load and unload each use one bank per cycle.
The four operands of a butterfly differ in two address bits, and the mapping puts them in four banks
for every pass.

=====================================  ==========================================================
Access                                 Address bits that vary within a cycle
=====================================  ==========================================================
radix-4 pass p, reads and writes       a(d+1) and a(d), with d = log2 N - 2 - 2p
radix-2 pass, reads                    a2 and a0
last pass, writes to natural index     a(log2 N - 1) and a(log2 N - 2)
=====================================  ==========================================================

Each such pair is either an even bit at 2 or above with an odd bit, or a0 with any other bit, so the
four combinations give four banks.

Pipeline and timing
^^^^^^^^^^^^^^^^^^^

A butterfly passes eight register stages from address issue to its RAM write: issue, read, operand
select, two adder stages, the registered multiply, the product sum with rounding, and scale with
saturation. Twiddles are looked up in parallel with a registered table read. The largest magnitude estimate follows the
writes in three more stages. A pass starts only when every write and estimate of the previous pass is
in, because its shift depends on them, so each pass boundary costs about eleven cycles.

Measured figures
^^^^^^^^^^^^^^^^

We measured cycles per transform as the interval between the out_last of consecutive transforms of
one size, streamed back to back on one client with no stalls (test fft_cycles, seed 1). The limit is
1.75 N + 100.

=======  =====================  =======
N        Cycles per transform   Limit
=======  =====================  =======
128      171                    324
1,024    1,333                  1,892
8,192    14,409                 14,436
=======  =====================  =======

We measured SNR against numpy.fft in double precision, with the result scaled by 2^out_exp. Inputs
have I and Q uniform within full scale, or within -20 dB or -60 dB of it. The figures are the lowest
over six seeds of dv/unit/fft_common/sweep.py, which runs every size in both directions at the three
levels. The CI test fft_snr runs a subset at full scale, -40 dB and -80 dB and stays above the same
floors.

=======  ======================  ======================  ===================  ========
N        Full scale, forward     Full scale, inverse     Lowest, any level    Floor
=======  ======================  ======================  ===================  ========
32       88.7 dB                 88.5 dB                 88.5 dB              87 dB
64       87.1 dB                 86.8 dB                 86.4 dB              85 dB
128      85.1 dB                 85.7 dB                 85.1 dB              84 dB
256      83.1 dB                 83.5 dB                 82.9 dB              81 dB
512      83.9 dB                 83.3 dB                 83.3 dB              81 dB
1,024    81.6 dB                 81.8 dB                 80.8 dB              79.5 dB
2,048    82.2 dB                 82.1 dB                 81.2 dB              79.5 dB
4,096    80.8 dB                 80.9 dB                 79.6 dB              78.5 dB
8,192    81.3 dB                 81.2 dB                 80.0 dB              78.5 dB
=======  ======================  ======================  ===================  ========

The floors are the thresholds the tests check, about 1 dB under the lowest figure. The spread of about
3 dB at one size comes from how much of the 18-bit range a block fills after each pass reserves
headroom for the worst-case growth. A block whose magnitude estimate falls just under a shift
threshold fills about half the range, which is why the -20 dB inputs are the worst case at the
largest sizes. The first-pass normalization keeps small inputs at the full-scale figures (the
-80 dB input at N = 128 reaches 86.3 dB).

Tests
^^^^^

==============  =============================================================================
Test            Checks
==============  =============================================================================
fft_snr         Forward and inverse at N = 32, 128 and 1,024, forward at 8,192, and inputs at
                -40 dB and -80 dB, each against numpy.fft with the SNR floor above
fft_cycles      Cycles per back-to-back transform at N = 128, 1,024 and 8,192 against
                1.75 N + 100, and the SNR of every result
fft_clients     Both clients requesting at once with random sizes, directions and in and out
                backpressure, results checked per client, grants alternating when both wait,
                and no cmd_ready before the third cycle of a request
fft_reset       Reset during load and compute, no handshake during reset, then transforms on
                both ports from the first cycle after it, checked against numpy.fft
==============  =============================================================================

dv/unit/fft_common/sweep.py runs every size from 32 to 8,192 in both directions at 0, -20 and -60 dB
against the same floors (python3 dv/unit/fft_common/sweep.py 6 for six seeds). It is kept out of CI
because of its run time and is run by hand.

Residual CFO and demodulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

eu_cfo takes one block command at a time. For every active channel of the block it rotates the resampled window by a set of candidate offsets, transforms each on port A of eu_fft and measures the energy left in the null bins. The candidate with the least energy summed over the channels is refined, and a last pass with the chosen offset writes the spectrum Y, the pilot array and the info word of each channel to scratch. Nothing reaches the combiner or OMP before the block's done.

The unit has eight parts.

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - eu_cfo
     - job record register, done and drain completion with the done register, transform count, register slices of AR, AW and W, wiring of the parts
   * - eu_cfo_search
     - command, channel order, grid, Fibonacci search with its guesses, best point statistics
   * - eu_cfo_addr
     - base addresses of every channel's arrays in the block's slot, built in 12 cycles after the command
   * - eu_cfo_feed
     - window reads, phase of each sample, CORDIC rotation, ZP fold or CP removal, FFT command and input
   * - eu_cfo_spectrum
     - FFT results, map lookup, null power sums, Y scaling, pilots, comb check
   * - eu_cfo_noise
     - null energy per channel and per candidate in floating point, noise estimate, info words
   * - eu_cfo_writer
     - packs Y, pilots and info words into bursts on the write port
   * - eu_cfo_wbuf
     - the writer's Y and pilot beat queues in one register file

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - use
   * - clk_i, rst_ni
     - in
     - core clock, active-low asynchronous reset
   * - job_i
     - in
     - scratch_base and the mode fields n_log2, lg, cp_mode, map_bank, pilot_k0, pilot_dp_log2, pilot_count, cfo_start, cfo_step, cfo_count and cfo_refine, registered on entry and held for the whole job
   * - abort_i
     - in
     - job abort, held until every taken command has its done
   * - cmd_valid_i, cmd_ready_o, cmd_i
     - in, out, in
     - block command, taken only while the unit is idle
   * - done_valid_o, done_o
     - out
     - one pulse per command, in order, with axi_error, from a register
   * - map_req_o, map_rsp_i
     - out, in
     - subcarrier map reads, one per result bin, request from flops and entry registered on arrival
   * - fft_req_o, fft_rsp_i
     - out, in
     - client A of eu_fft, forward transforms only
   * - rd_req_o, rd_rsp_i
     - out, in
     - window reads (MemCfoRd), AR from a register slice
   * - wr_req_o, wr_rsp_i
     - out, in
     - Y, pilot and info writes (MemCfoWr), AW and W from register slices

Port registers
^^^^^^^^^^^^^^

The memory requests, the done report and the map request of eu_cfo leave from flops, and the map entry goes into a flop before any logic. These connections to the AXI manager, the sequencer and eu_regs therefore meet the 40% port budget on the side of eu_cfo. The FFT client port is left as it was. The registers and the cycles they move are listed below.

.. list-table::
   :header-rows: 1

   * - port
     - register
     - timing
   * - ``rd_req_o`` AR
     - eu_skid slice
     - AR reaches the manager one cycle after eu_cfo_feed raises it
   * - ``wr_req_o`` AW and W
     - one eu_skid slice each
     - AW and every W beat reach the manager one cycle later
   * - ``done_valid_o``, ``done_o``
     - done register
     - one cycle after the finish or drain condition
   * - ``map_req_o``
     - request register
     - one cycle after the result-bin handshake
   * - ``map_rsp_i``
     - entry register
     - the entry is used three cycles after the handshake, two cycles later than before

The slices are full throughput, so a burst still streams one beat per cycle. eu_cfo_feed and eu_cfo_writer count a burst as outstanding from its handshake with the slice. The read credit, the limit of four write bursts and the quiet conditions of the completion logic therefore hold while a request still waits in a slice.

For a bin taken in cycle C, the request leaves in C + 1, eu_regs answers in C + 2 and the entry register holds it in C + 3. Two wait stages hold the bin, its exponent, shift and evaluation, so stage 1 of eu_cfo_spectrum sees the bin and its entry together in C + 3. Y and the pilots leave the spectrum two cycles later than before. Up to six Y samples and three pilots can then be on their way when the writer's room falls, so each margin of the room check grew by one.

The done register is written on the finish or drain condition, and the search leaves StFinish or StDrain on the same edge. A command taken while done is out therefore cannot change the report.

Evaluation
^^^^^^^^^^

An evaluation is one channel transformed at one candidate offset e, in units of 1/256 subcarrier. The window w[m], m = 0 to N + Lg - 1, is read from the channel's resampled slot and every sample is rotated by the CORDIC to

    v[m] = w[m] exp(-j 2 pi e m / (256 N))

The phase is computed per sample as -(m e) 2^(24 - log2 N) in 0.32 cycles, which is exact for every legal N, so no phase error builds up along the window. The FFT input is z[m] = v[m] + v[m + N] for m < Lg and v[m] otherwise in ZP mode, and z[m] = v[m + Lg] in CP mode. The 16-bit samples enter the 18-bit CORDIC unscaled, so the folded sum cannot overflow.

The window is read again from scratch for every evaluation. We keep no window RAM, because a buffer of N + Lg samples per channel would add up to 393 kbit at N = 8,192. Reads are bursts of up to 16 beats inside one 256-byte chunk of the array. In ZP mode the tail chunk N + 64 j is read just before head chunk j, so a 64-entry buffer holds v[m + N] when v[m] passes. The reader runs ahead of the FFT by up to 32 beats and 32 rotated points, so it loads the next transform while the engine computes the current one.

For each result bin k the map entry of bank ``job_i.mode.map_bank`` is read. Over the null bins we sum \|Z[k]\|^2 in 49 bits and count the bins. At the end of the transform the sum is scaled by 2^(2 out_exp), converted to eu_float_t with the mantissa truncated to 24 bits, and added over the active channels with eu_fp_add. The largest \|I\| or \|Q\| of the transform and its out_exp are kept per channel for the demodulation pass.

Search
^^^^^^

The search is stated exactly, because the reference model must follow it. Offsets are integers in 1/256 subcarrier throughout and are never rounded again. E(x) is the candidate energy above, and a comparison of two energies compares the eu_float_t values.

1. The grid has the candidates e_c = cfo_start + c cfo_step for c = 0 to C - 1 (C = cfo_count, 0 is taken as 1), evaluated in increasing c.
2. A running best starts at e_0. Every later evaluation, grid or refinement, replaces it only when its energy is strictly smaller, so a tie keeps the earlier point. The best grid point e* gives the reported candidate index.
3. Refinement is skipped when cfo_refine = 0 or cfo_step = 0. Otherwise it is a Fibonacci search,
   the integer form of a golden-section search, for the least energy in [e* - s, e* + s] with
   s = cfo_step. With F(1) = F(2) = 1, k is the smallest index from 5 with F(k - 2) >= s (k = 14
   for s = 128). The bracket is [low, low + F(k)] with low = e* - F(k - 2), so the grid best is its
   inner point x1 = low + F(k - 2), and its energy is taken from the grid.
4. The point x2 = low + F(k - 1) = e* + F(k - 3) is evaluated first.
5. While fewer than cfo_refine refinement points have been evaluated and k >= 6, one step is
   taken. If E(x1) <= E(x2), x2 takes x1 and its energy and the new point is x1 = low + F(k - 3).
   Otherwise low takes x1, x1 takes x2 and its energy, and the new point is x2 = low + F(k - 2)
   with the new low. Then k decreases by one. A new point outside [e* - s, e* + s] is not
   evaluated and counts as larger than every energy. Any other new point is evaluated.
6. The chosen offset is the running best.

The search ends with a bracket of length 5 whose two inner points are known. For an energy that
is unimodal over [e* - s, e* + s], the chosen offset is therefore within 1/256 subcarrier of the
offset with the least energy on the 1/256 grid. It takes at most k - 4 evaluations, which is 10 at
cfo_step = 128, so a block costs at most 42 evaluations per active channel plus one demodulation
transform. At cfo_step = 128, cfo_refine values of 11 and 12 act like 10.

The earlier search opened a new bracket with two fresh points and ran down to a bracket of 3. It
needed 12 evaluations at cfo_step = 128, so a block took 45 transforms per channel with the
demodulation pass. At N = 8,192 with eight channels that is 360 transforms, or 5.19 M cycles at
the engine's 14,409 cycles per transform, before any wait. This is more than the 5.08 M cycles of
44 transforms at 1.75 N + 100, so no schedule could bring that search inside the budget. We
therefore made two changes to the search:

- Placing the grid best at x1 saves one evaluation. The search still finds the least energy on
  the grid for a unimodal energy.
- Stopping at a bracket of 5 instead of 3 saves another, and costs at most 1/256 subcarrier.

Grid points go to the FFT back to back. A refinement point depends on the energy of the point
before it, which is known only after the last channel's result has been unloaded. The engine would
then idle through that unload and the load of the next window, about 2 N + Lg cycles. To avoid
this wait, eu_cfo guesses the next point and issues its first channel while the last two
transforms of the current point are still in the engine.

- Every point keeps the sum of its energy over its first C - 2 active channels, where C is the
  number of active channels. With C <= 2 the partial sum is 0.
- Once every channel of the point in flight is issued and its partial sum is known, the next
  step is taken with partial sums in place of energies (the same channels on both sides). If that
  step adds a point inside [e* - s, e* + s], the point's first channel is issued as a guess.
- When the energy arrives, the real step is taken. If it adds the guessed point, the remaining
  channels follow at once. Otherwise the guess is dead and the real point is issued from its
  first channel.
- The first refinement point is guessed in the same way from the grid best and the partial sum
  of the last grid point, while that point is in the engine.
- At most one guess is outstanding. The demodulation pass is never guessed, because a wrong guess
  would write Y.

A dead guess is still transformed, because the engine waits for exactly N points. Its channel sum
is dropped because every first channel restarts the sum of its point, and with one active channel
its point end is ignored. A guess therefore never changes which points the search evaluates or its
result. The dead transform runs while the real window loads, so it costs no more time than the
wait it replaces, but it holds the engine for one transform that eu_omp cannot use. After a right
guess, the second channel can start loading only once the energy is known, and about 3,100 cycles
of waiting remain at N = 8,192 with Lg = 1,024.

Demodulation pass
^^^^^^^^^^^^^^^^^

The chosen offset is applied once more to every active channel, in increasing channel order. The transform is bit-identical to the evaluation that chose the offset, so its largest component M is known before the first bin arrives. An assertion checks that they agree.

- Y is scaled by the shift s = msb(M) - 14 (s = 0 when M = 0), which puts the largest component in [2^14, 2^15). For s < 0 the bin is shifted left exactly. For s > 0 it is rounded half up and saturated to plus or minus 32,767. y_exp = out_exp + s.
- Pilot p sits at the signed subcarrier k0 + p Dp, in bin (k0 + p Dp) mod N. With the map's pilot bits b0 and b1 of that bin, u = (2 b0 - 1) Y_I + (2 b1 - 1) Y_Q and v = (2 b0 - 1) Y_Q - (2 b1 - 1) Y_I are exact, and the stored pilot is (u, v) times 46,341 / 65,536, rounded half up and saturated like Y. It has the exponent y_exp. Saturation happens only where \|Y\| exceeds 2^15 at a pilot bin.
- The flag is set when any bin disagrees with the comb, that is a pilot outside the bins of k0 + p Dp (p < P) or a comb bin that the map does not mark as pilot.
- The offset field holds the chosen offset in 1/256 subcarrier, clipped to the signed 16-bit range.

The bins arrive in natural order 0 to N - 1, so a comb that crosses DC comes out as two runs. With p0 the first pilot at or above DC (p0 = ceil(-k0 / Dp) for k0 < 0, else 0, at most P), the first run holds pilots p0 to P - 1 from bin k0 + p0 Dp, and the second holds pilots 0 to p0 - 1 from bin k0 + N. A comb wholly above DC has only the first run, and a comb wholly below DC only the second. p0, the first bin and k0 + N are registered from the mode, which is stable for the job. The comb tracker follows each run with the pilot index, and the writer places entry p at byte 4 p of the array whatever order it arrives in.

Each run closes its own beats and bursts. A beat holds the lanes of one run only and is strobed for them, so the beat shared by pilots p0 - 1 and p0 is written twice with disjoint strobes. A burst also ends at every 256-byte chunk of the array, so it never crosses 4 KB.
- noise = S 2^(2 out_exp) / n_null, with S the 49-bit null power sum and n_null the number of null bins. The division is a 62-bit by 14-bit eu_div after S is normalized, and the mantissa is truncated. noise is 0 when the map has no null bin.

The info word of channel c is one 16-byte write at eu_off_info(slot) + 16 c.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - value
   * - 7:0
     - y_exp
     - Y = mantissa 2^y_exp, signed
   * - 15:8
     - cfo_index
     - grid index of the best grid point
   * - 31:16
     - flags
     - bit 0 map mismatch, others 0
   * - 63:32
     - noise
     - mean \|Y\|^2 over null bins, eu_float_t, absolute units
   * - 79:64
     - cfo_offset
     - chosen offset, 1/256 subcarrier, signed
   * - 127:80
     - reserved
     - 0

Y and the pilot array use the scratch sample format (I in bits 15:0, Q in bits 31:16). The edge beats of each pilot run are strobed for their own samples only.

Memory traffic
^^^^^^^^^^^^^^

Every evaluation reads N + Lg samples in ZP mode, rounded up to whole beats, and the 64-sample chunks from floor(Lg / 64) 64 to N + Lg - 1 in CP mode, at most N + 63 samples. The reader moves one sample per cycle (4 bytes), and at N = 8,192 the FFT at 1.75 N + 100 cycles is the limit, which gives at most 3.4 bytes per cycle. The demodulation pass writes 4 N bytes of Y, P samples of pilots in up to ceil(P / 4) + 1 beats and one info beat per channel. At most 32 read beats and 4 write bursts are outstanding.

Each read burst is formed in registers in the cycle after the reader reaches its chunk, so AR and its credit check start from flops, and bursts leave at most every other cycle. A burst of 16 beats takes 64 cycles to unpack, so the gap never limits the reader.

Two FIFOs of eu_cfo_feed are placed in RAM through eu_fifo's RAM option, the read beats (32 x 128 bits) and the rotated points (32 x 37 bits). The Y beats and the pilot beats of eu_cfo_writer share one register file (eu_cfo_wbuf, 64 x 128 bits), each queue in its own half of 32 words with its own two-word output stage. The 16-bit strobes of the pilot beats wait in a FIFO of flops beside it. The others hold at most 8 entries and stay in flops. The 64-entry ZP tail buffer (64 x 36 bits) is an eu_ram_1r1w. Its read returns one cycle after the head sample leaves the CORDIC, so the rotated sample waits in one register before the fold, and a point reaches the point FIFO one cycle later than it would from a buffer in flops. The in-flight counts that limit the reader include that register.

The shared register file has one write port. A Y beat always takes it, because the spectrum is never held, and a pilot beat that meets one waits in a two-entry queue of flops and is written in the next free cycle. Y beats come at most every fourth cycle, so that queue never holds more than two. A pilot burst is queued for AW only once its last beat is in the RAM. The read port refills first the output stage of the queue whose burst is streaming, whose AW is pending or that the burst engine will pick next, and the other queue takes the cycles that are left. A word reaches its output stage three cycles after its write at the earliest, where eu_fifo's RAM option passes a word into an empty queue in one. The first W beat of a burst comes at least three cycles after its descriptor is queued, and the stage of a streaming queue is refilled in every cycle, so a burst never waits for its beats. Assertions in the writer check that no burst streams from an empty queue.

Result bins are taken without waiting for any input or command handshake of the unit. During the demodulation pass out_ready falls when the Y or pilot FIFO has three or fewer free beats, or the queue of pilot bursts has three or fewer free entries. Up to three pilots can still be in the pipeline when it falls, and at a run end each can close a beat and a burst.

The energy and noise conversion of eu_cfo_noise holds one transform in its registers until the writer takes the info word, which can wait on B responses for any time. The unit therefore also lowers out_ready on the first and on the last bin of a transform while the conversion of the transform before is busy. A last bin taken while the conversion is idle ends its transform six cycles later, and no other transform can end in between because N is at least 128, so every transform end finds the conversion idle. An assertion in eu_cfo_noise checks this for every end.

Storage
^^^^^^^

.. list-table::
   :header-rows: 1

   * - Array
     - Shape
     - Wrapper
     - Macros
   * - read beats, eu_cfo_feed
     - 32 x 128
     - ``eu_fifo`` RAM option
     - two fakeregfile_64x64
   * - rotated points, eu_cfo_feed
     - 32 x 37
     - ``eu_fifo`` RAM option
     - one fakeregfile_64x64
   * - ZP tail buffer, eu_cfo_feed
     - 64 x 36
     - ``eu_ram_1r1w``
     - one fakeregfile_64x64
   * - Y and pilot beats, eu_cfo_wbuf
     - 64 x 128
     - ``eu_ram_1r1w``
     - two fakeregfile_64x64
   * - pilot strobes, eu_cfo_writer
     - 24 x 16
     - ``eu_fifo``, flops
     -

Separate Y and pilot FIFOs would take five macros under the 4 kbit floor, two for the Y beats and
three for the 144-bit pilot beats. The read beats cannot join the shared buffer, because R beats
take a write port in every cycle of a burst, and neither can the points, which are read in the
cycles that the tail buffer is read. Holding the points in flops would need a FIFO of 27, which
slowed the grid phase of cfo_zp by 3% (79,490 cycles against 77,177). The same loss at N = 8,192
would take budget.py past its budget.

Synthesized alone with ``DESIGN=eu_cfo NUM_CORES=1 bash syn/run_flow.sh synth`` and timed at WC
with ideal clocks, the unit has 84,727 cells and 10,966 um² of logic, and six fakeregfile_64x64
macros of 1,376 um² in all. The largest contributors are the CORDIC of eu_cfo_feed
(21,637 cells), eu_cfo_spectrum (13,966 cells) and eu_cfo_writer (12,681 cells, with 2,725 in
eu_cfo_wbuf). The port registers added 2,159 cells to the own logic of eu_cfo, most of them in
the three slices, and 176 to eu_cfo_spectrum for the wait stages. The other modules moved by a
few hundred cells either way between the two runs.

.. list-table::
   :header-rows: 1

   * - figure
     - before the port registers
     - with the port registers
   * - cells
     - 82,328
     - 84,727
   * - logic area
     - 10,569 um²
     - 10,966 um²
   * - macros
     - 6
     - 6
   * - worst setup slack at WC
     - +522 ps, ``abort_i`` to ``done_valid_o``
     - +1,194 ps, writer queue count to out_ready in ``fft_req_o``
   * - worst setup slack at WC between flops
     - +1,901 ps
     - +1,856 ps

Abort and errors
^^^^^^^^^^^^^^^^

When abort_i is seen the unit stops starting bursts, and an AR or AW already raised is held until it is taken. A request already in a port slice is passed to the manager as usual. It takes every R beat and B response still owed and completes a burst whose AW was accepted. A transform already granted is completed with zero points, because the engine is shared and waits for N points, and every result still due is taken and dropped. done follows when nothing is left in flight, and the internal FIFOs are then cleared. The clear also sets the start of the Y burst being packed back to bin 0, because an abort in the demodulation pass can leave a channel's last burst unfinished. An R or B error sets axi_error in the block's done, and the block runs to its end with whatever data it got.

Measured figures
^^^^^^^^^^^^^^^^

Cycles are counted from the command handshake to done, with the eu_fft engine on port A and the
random-latency memory model. The budget is 44 transforms per channel at 1.75 N + 100 cycles each,
the demodulation pass included. Transforms include the dead guesses.

.. list-table::
   :header-rows: 1

   * - test
     - mode
     - transforms
     - cycles
     - budget
   * - cfo_zp, seed 1
     - ZP, N = 256, Lg = 32, 8 channels, 32 candidates, step 128, 10 refinement points
     - 344
     - 107,439 (grid 77,176, refinement 27,087)
     - 192,896
   * - cfo_cp, seed 1
     - CP, N = 256, Lg = 48, 4 channels, 8 candidates, 9 refinement points, memory latency 4 to 80 cycles
     - 74
     - 27,694 (grid 10,820, refinement 14,822)
     - 96,448
   * - cfo_large, seed 1
     - ZP, N = 8,192, Lg = 1,500, 1 channel, 3 candidates, 3 refinement points
     - 8
     - 158,352 (grid 61,190, refinement 64,728)
     - 635,184
   * - budget.py
     - ZP, N = 8,192, Lg = 1,024, 8 channels, 32 candidates, step 128, 10 refinement points
     - 344
     - 5,022,416 (grid 3,706,197, refinement 1,183,389)
     - 5,081,472
   * - cfo_abort, seed 1, block 1
     - ZP, N = 256, Lg = 96, 4 channels, 8 candidates, 6 refinement points
     - 60
     - 24,082 (grid 11,893, refinement 10,077)
     - 96,448

Against the separate Y and pilot FIFOs on the same seeds, the shared beat buffer left cfo_zp and
cfo_cp unchanged and moved cfo_large by 5 cycles (158,339 before) and block 1 of cfo_abort by
6 cycles (24,096 before).

The port registers added 48 cycles to cfo_zp (107,391 before), almost all in the refinement,
because every refinement point waits for the energy of the point before it, which now arrives a
few cycles later. cfo_large moved by 8 cycles (158,344 before). The memory model of cfo_cp and
cfo_abort draws its readies and latencies cycle by cycle, so a request that reaches it a cycle
later meets other draws. Their blocks moved by +4 cycles (27,690 before) and -8 cycles
(24,090 before). Every channel result of the CI tests, that is Y, pilots, noise and the chosen
candidate and offset, is the same as before.

budget.py in dv/unit/cfo_common runs the N = 8,192 case outside CI
(``python3 dv/unit/cfo_common/budget.py``, about three minutes). Its options ``--seed``,
``--cfo`` (subcarriers) and ``--snr`` (dB per channel) run the same mode on other data. The
block takes 5,022,416 cycles (5,022,408 before the port registers and 5,022,390 with separate Y
and pilot FIFOs), 98.8% of the budget, down from 5,414,488 (107%). Every guess was right, so the
ten refinement points waited about 3,100 cycles each, and the demodulation pass waited about
17,500 cycles. The
same case with ``--seed 2 --cfo -0.12`` and ``--seed 3 --cfo 0.45`` also took 344 transforms and
5,022,407 and 5,022,427 cycles. A wrong guess leaves the wait at about 16,000 cycles, so with every
guess wrong the block would take about 5.15 M cycles, 101% of the budget. That is still below the
5.20 M cycles of 45 transforms that the architecture's budget table gives the CFO stage with
its demodulation pass. At 6 dB SNR per channel (``--seed 4 --cfo 0.21 --snr 6``) three guesses
missed, and the block took 347 transforms and 5,065,646 cycles (99.7%).

Against the NumPy model the Y error is between -78.1 and -83.5 dB rms and at most 6.4e-4 of the
largest component, the pilot error at most 7.4e-4 of the largest component, and the noise within
1.9e-3 of the model. These are the worst of 89 channel results over the five CI tests with every
seed in their seed lists. budget.py reaches 6.9e-4 for Y and 9.1e-4 for the pilots. Every block
chose one of the model's (candidate index, offset) outcomes.

In the grid phase a transform takes 301 cycles at N = 256 and Lg = 32, which is the engine's own
rate. With Lg = 96 the reader sets the pace at 372 cycles, one per window sample plus the burst
overhead. At N = 256 the block takes 56% of the budget.

Tests
^^^^^

The tests run eu_cfo with eu_fft, a testbench model of the map port (response one cycle after the request) and dv/tb/eu_tb_mem_port.sv behind both memory ports. The testbench can hold back the B responses and the R beats by a further random number of cycles, set per test. gen.py draws a QPSK block with a comb of pilots, a null at DC and nulls at the band edges, passes it through channels of up to three paths with a residual offset of a few tenths of a subcarrier and adds noise at 30 dB SNR. check.py runs the NumPy model of the search above on the same 16-bit windows. A comparison whose energies differ by less than 2e-4 may go either way in fixed point, so the model follows both branches and the design must land on one of the resulting (candidate index, offset) pairs. The offset field of every info word must equal the chosen offset.

Before each block the testbench clears Y and fills the pilot arrays with a marker, and it watches the write port. Every pilot entry of an active channel must be written exactly once with a whole-lane strobe, and no lane past entry P - 1 may be strobed.

The testbench also checks the timing of the registered ports in every test. done_valid_o must be high exactly one cycle after the unit's finish or drain condition. map_req_o must carry a request exactly one cycle after every result-bin handshake outside a drain, with the index of that bin as counted by the testbench from the FFT output.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - cfo_zp
     - ZP with the largest search on eight channels and a comb from -37 through DC to 25 (p0 = 19), candidate index and refined offset, Y within -60 dB rms and 2^-10 of the largest component, Y normalized, pilots within 2^-10, noise within 1%, flag clear, cycles per block
   * - cfo_cp
     - CP on four channels in both slots with long memory latency (4 to 80 cycles, 40% ready), a comb wholly below DC (-81 to -3), the same checks, and the mismatch flag raised by a map with one comb bin marked data
   * - cfo_large
     - ZP at N = 8,192 with a guard of 1,500 samples (24 tail bursts per fold), Dp = 4 and P = 900 from -1,799 to 1,797 (p0 = 450, so both runs share a beat), the same checks as cfo_zp
   * - cfo_axi_error
     - ZP at N = 128 with no guard on channels 0 and 7 and a comb wholly above DC. Slot 0 answers SLVERR on the first window burst of channel 0 and on its info words, and its blocks must finish with axi_error and nothing outstanding. The blocks in slot 1 get the full checks
   * - cfo_abort
     - ZP with a guard of two tail bursts and pilot 15 on DC, aborts in the first cycle, in the grid, in the refinement and late in the demodulation pass, no burst outstanding at done, and each abort followed by a block that must pass the full checks
   * - cfo_edge
     - ZP at N = 256 on three channels (partial sums over one channel), a grid from -64 in steps of 64 and a true offset more than a step below it, so the grid best is candidate 0 and refinement points below e* - s are skipped, with the same checks as cfo_zp in both slots
   * - cfo_slow_write
     - ZP at N = 128 on eight channels with a grid of one candidate and no refinement, in both slots. Every B response comes 150 to 600 cycles after the burst's last W beat, so the info words wait while the demodulation transforms leave the engine back to back. The same checks as cfo_zp
   * - cfo_slow_read
     - the case of cfo_slow_write with every B response on time and the R beats of every burst 150 to 600 cycles after its AR

OMP channel estimator
~~~~~~~~~~~~~~~~~~~~~

eu_omp estimates the channel of every active hydrophone of a block from its comb pilots by
orthogonal matching pursuit. It takes one block command at a time from the job sequencer and
keeps two channels of cmd.chan_mask in flight, handed out in ascending order. For each channel it reads the
pilot array into on-chip y and r arrays, runs the greedy loop with one inverse transform on the
FFT engine per chosen atom, and then writes the channel impulse response to the CIR stream, the
frequency response to the H slot and its info beat to scratch. The unit uses client port B of
eu_fft, the MemOmpRd read port and the MemOmpWr write port.

Ports
^^^^^

============  =========  =============================================================
Port          Direction  Use
============  =========  =============================================================
job_i         in         Job record; only job_i.mode and job_i.scratch_base are read
abort_i       in         Job abort, see below
cmd_valid_i   in         Block command offered
cmd_ready_o   out        Command taken (only when idle, never in the first cycle after reset)
cmd_i         in         eu_blk_cmd_t: tag, blk, slot, chan_mask
done_valid_o  out        One pulse per command, in order
done_o        out        eu_blk_done_t: tag, blk, slot, axi_error
fft_req_o     out        FFT client B, inverse transforms only
fft_rsp_i     in         FFT client B; out_ready is held high at all times
cir_o         out        eu_cir_entry_t, valid inside the struct
cir_ready_i   in         Handshake with cir_o.valid
rd_req_o      out        Reads of the info beats and pilot arrays
rd_rsp_i      in
wr_req_o      out        Writes of H and of the OMP info beats
wr_rsp_i      in
============  =========  =============================================================

Structure
^^^^^^^^^

==============  ===========================================================================
Module          Contents
==============  ===========================================================================
eu_omp          stop threshold, MAC pass setup and the connections of the units below
eu_omp_blk      block commands, channel claims, sharing of the units between the contexts
eu_omp_job      job record and slot taken with each command, sizes and scratch addresses
eu_omp_ctx      control of one context, from its claim to its info beat, and its gain walks
eu_omp_load     info beat and pilot reads, y and r words, exact energy
eu_omp_arrays   y and r arrays of both contexts
eu_omp_corr     stream of r into the inverse transform, with eu_omp_argmax on its output
eu_omp_mac      MAC lanes for the Gram, projection, residual and H passes, with eu_omp_phasor
eu_omp_qr       incremental QR, back substitution and E for both contexts
eu_omp_qr_seq   sweeps and operations of one context's QR, with the issue ages of its sweeps
eu_omp_cir      CIR entries of both contexts in channel order, with the output register
eu_omp_wr       H bursts and info beats
eu_omp_hbuf     H buffer of the writer, a FIFO on a one-port RAM
eu_omp_slices   register slices on the AR, AW and W channels
==============  ===========================================================================

The job record is constant while its job runs, so eu_omp_job takes it together with the slot of
each command it accepts. Over the next two cycles it forms the comb sizes, eta P and the scratch
offsets of the block in registers, and channels are claimed only after that. The pilot, H and
info addresses of a context are registered from its channel in the cycle after its claim, which
is before the loader raises its first AR. R beats are registered as they arrive. No path
therefore runs from an input port through arithmetic to an output or into a multiplier.

The memory ports and the CIR stream leave from flops. eu_omp_slices places an eu_skid on each
of the AR, AW and W channels, so ``rd_req_o`` and ``wr_req_o`` come from registers and the
readies that the loader and the writer see are the slices' own registered readies. A slice
passes one transfer a cycle, so the W beats of a burst stay back to back, and it adds one cycle
to every AR, AW and W. The loader and the writer count a burst as in flight once its slice has
taken it, so the idle checks before done already cover a burst that waits in a slice. eu_omp_cir
sends each entry through an output register that loads whenever it is empty or taken, which
adds one cycle to every CIR entry and still passes one entry a cycle. The entry in that register counts
as pending, so done waits until eu_dma has taken it. An abort withdraws an entry not yet taken,
as it did before. ``fft_req_o`` is left to the FFT engine, which registers its client ports.

Processing of one channel
^^^^^^^^^^^^^^^^^^^^^^^^^

We read the channel's info beat (eu_off_info(slot) + 16 c) as a single-beat burst, then the P
pilot entries from eu_off_pilot in bursts of up to 16 beats, with up to four bursts in flight.
The info beat gives y_exp and sigma^2 (the noise word, absolute units). Pilots are stored eight
to a word in the y and r arrays of the context (256 words each). The y array keeps the loaded
16-bit I and Q (256-bit words), and its words are sign-extended to 18 bits as they are read. The
r array holds 18-bit I and Q (288-bit words), split over a 256-bit and a 32-bit RAM with the same
address.
Entries from P up to the next multiple of eight are stored as zero, so every later pass runs
whole words. The energy E = ``|\|y|\|^2`` is summed exactly while the beats arrive.

The stop threshold T = eta P sigma^2 2^(-2 y_exp) is formed in floating point, in the units of
the pilot mantissas. Its one product per channel is made on the first multiplier of the QR
pipeline, in the first cycle in which no QR operation enters it, so it takes no multiplier of
its own. The loop then repeats the following steps for k = 0, 1, ...

- **Correlation.** The r array is streamed into an inverse transform of F = O N / Dp points,
  entry p at index p and zeros from P on. ``|X[q]|^2`` is compared as the result streams out, over
  q = 0 to Lg O and skipping the atoms already chosen, and the first largest value wins a tie.
  The transform exponent is not needed for the argmax.
- **Gram entries.** G[i][k] = sum over p of conj(a_i[p]) a_k[p] for every chosen i < k, as sums of
  P twiddle phasors on the eight MAC lanes (P / 8 cycles each).
- **Projection.** c = sum over p of conj(a_k[p]) r[p] on the same lanes. The fixed-point terms
  drop 8 bits so that 2,048 of them fit the 40-bit lane accumulators.
- **QR update.** Forward substitution gives the new column of R, eu_fp_rsqrt gives 1/R[k][k],
  z_k = c / R[k][k] and E is replaced by E - ``|z_k|^2``, clamped at zero. Q is never stored.
  Back substitution then gives the gains x of all chosen atoms.
- **Dependent atom.** Forward substitution leaves R[k][k]^2, the energy of the new atom
  orthogonal to the atoms already chosen. When it is negative or below 2^-8 P (P being the
  atom's own energy), the atom is dependent. It takes no column and no reciprocal square root,
  E stays as it was, and back substitution over the older atoms gives their gains back. The
  loop then ends with the k atoms chosen before it.
- **Stop test.** The loop ends when k + 1 atoms reach mode.s_max, when E < T, or at a
  dependent atom. Otherwise the
  residual r = y - A x is recomputed at all P pilots on the MAC lanes (k cycles per word of
  eight pilots) and written back to the r array.

The floor of 2^-8 keeps the decision clear of the rounding of the 18-bit Gram sums, and it lies
far below the share of any atom that a sparse channel needs. In the sparse cases of the unit
tests below, the smallest orthogonal share of a chosen atom in the double-precision reference is
0.31. In omp_dense the design stops after as many atoms as a double-precision OMP with the same
rule in 23 of 24 channel blocks. In the other, the reference's share of the deciding atom is
0.0020, within a factor of two of the floor, where the rounding of the Gram sums decides. A dense
dictionary behaves differently. With N 256, Dp 2, O 2 and Lg 16 there are 33 atoms at half-sample spacing
but only about 16.5 degrees of freedom over the comb, and after about 20 picks the chosen atoms
span nearly all of the dictionary. Without the rule the new diagonal then fell to the rounding
level of the Gram sums, and its reciprocal square root gave gains up to 6e7. A double-precision
OMP with the same rule, run in NumPy on the pilots of omp_dense_dict (seed 1), stops after 19
to 20 atoms. Its H over the used subcarriers is at least 1.5 dB closer to the true channel
than that of the same OMP run to 32 atoms in each of the 16 block-channel pairs, and its LLRs
have the same signs.

The loop is also skipped entirely when ``|\|y|\|^2 < T`` or s_max is zero, and the channel then has
no paths and an all-zero H.

Lane l of group m carries the phasor exp(+j 2 pi ((b + (8 m + l) s) d mod 2^W) / 2^W) with
W = log2(O N). The pilot passes use s = Dp and b = k0, where the signed k0 is sign-extended to
the 15-bit phase width. The H pass uses s = 1 with b = 0 for groups below N/16 and b = -N from
there on, so bin k carries its signed subcarrier f (k for k < N/2, k - N above). The delay d is
q_i - q_k for a Gram entry, q_k for the projection and -q_i for the residual and for H.
Phasors are 18-bit with 1.0 at 2^16.

Phasor generator
""""""""""""""""

The lanes of a group step by the fixed angle s d, so eu_omp_phasor rotates only two phases per
group, the phase of lane 3 (the seed) and the lane step s d. Lane l is then the seed times the
step phasor to the power l - 3, and a negative power is taken as the conjugate of the positive
one. The atom changes from one group to the next in the residual and H passes, so every group is
seeded afresh and no error is carried from one group to the next.

- Both rotators are CORDICs of 24 micro-rotations on 27-bit x and y with 1.0 at 2^25, four
  micro-rotations to a pipeline stage. They start from the unit vector divided by the CORDIC
  gain, so no gain multiply follows, and round their outputs to 23 bits with 1.0 at 2^21.
- The squared, cubed and fourth powers of the step phasor are complex products rounded to
  1.0 at 2^21. The lane products round to 18 bits with 1.0 at 2^16, and lane 3 is the rounded
  seed.
- Lanes 3 + m and 3 - m (m = 1 to 3) take the seed times the power and times its conjugate,
  which are sums and differences of the same four real products, so each pair takes four
  multipliers. A square takes two, as (re + im) (re - im) and twice re times im. The generator
  thus has 24 multipliers of about 23 by 23 bits (and the 15-bit phase product) instead of 40,
  and its outputs are the same bit for bit.
- Phasors leave 25 cycles after the request, the PhasorLatency that eu_omp_mac is built for. The
  two phases wait 13 cycles in a delay line ahead of the rotators to make up that latency.

The error of the step phasor grows with its power. With e the largest error of a rotator output
and r that of one rounding to 2^-21 (2^-22 in each part), the fourth power is within 4e + 3r of
its exact value, and lane 7 within 5e + 3r before its own rounding. Lane 0 takes the cube and is
within 4e + 2r. Over all 2^15 phases e is 0.044 LSB of the 2^-16 output, and r is 0.022 LSB, so
no lane is more than 0.29 LSB from exp(j theta) before the output rounding, which adds at most
0.71 LSB. We take the following error budget for every phasor, as a complex distance in LSBs of
2^-16.

======================================  ==========  =============
Phasor error (LSB of 2^-16)             Largest     rms
======================================  ==========  =============
Budget                                  1.0         0.44
Bound from the widths above             0.99
eu_cordic, Width 18, all 2^15 phases    1.05        0.443
======================================  ==========  =============

omp_phasor checks the budget against double-precision rotation on 40,000 random groups per seed,
in runs of groups with one delay and phase width and in single groups that change them.
The bound and the rotator error come from ``scripts/phasor_error.py``, a fixed-point model of
the generator and of eu_cordic. In a one-off comparison outside the testbench, its lanes equalled
the RTL's bit for bit in the first 3,000 groups of each omp_phasor seed. With one fraction bit fewer in the rotators and the products
(1.0 at 2^24 and 2^20) the same bound is 1.26 LSB, above the budget.

Two channels in flight
^^^^^^^^^^^^^^^^^^^^^^

eu_omp keeps two channels of a block in flight. Each channel runs in its own context, and the
contexts share one loader, one correlation stream into port B of eu_fft, one set of MAC lanes, one
QR pipeline and one writer. While one channel waits for its inverse transform, the other one can
use the MAC lanes and the QR unit, so the transform of one channel overlaps the argmax, QR update
and residual of the other. The ports of eu_omp are unchanged, and eu_uam_rx needs no edit.

Contexts
""""""""

Channels of cmd.chan_mask are handed out in ascending order, one to each context that is idle.
A context steps through the sequence below:

- read the info beat and the pilots into its own y and r arrays;
- form the stop threshold;
- per atom, stream r into an inverse transform and take the argmax, run one MAC pass for the new
  Gram column and the projection, update QR, scale the gains and recompute the residual;
- send its CIR entries, write H and write its info beat.

A shared unit serves one context from its start to its end. When both contexts ask for a unit in
the same cycle, the context with the lower channel is served first. The writer is held from the
start of the H pass to the info beat, so the H bursts of two channels never mix.

CIR entries still leave in ascending channel order, because the completion check groups them by
the rising channel. A context whose loop ends while the other context still owes the entries of a
lower channel waits before it sends its own. The last entry of the block carries the last flag as
before.

MAC passes
""""""""""

The Gram entries and the projection of a new atom are one MAC pass of k + 1 sums. The last sum is
the correlation with r, and its terms drop 8 bits. A pass is done 33 cycles after its
last issue, the cycle after its last sum, r word or H group is written (38 before).

The residual pass of a channel starts together with the last walk over its gains (the conversion
to fixed point). This is safe because the lanes read gain i at least 26 cycles after the start of
the pass, and the walk writes it i cycles after its own start.

QR interleave
"""""""""""""

The QR unit keeps two sets of register files (Gram column and gains, projections, inverse squared
diagonal, c, E) and two blocks of rows in its R RAM, one per context. Two sequencers share the one
pipeline of four multipliers and four adders, and at most one operation issues a cycle. When both
contexts can issue, they alternate.

A substitution sweep depends on the sweep before it in two ways. Operation n reads registers that
operation n + 1 of the previous sweep wrote, and it reads the entry of R that operation n wrote.
R is read in the issue cycle and the registers one cycle later, so the first must be 17 cycles old
(issue to writeback) and the second 18. The sequencer counts, per context, the operations of the
previous sweep that have reached each age, and operation n issues once both conditions hold. The
rule holds however the two contexts share the issue slots. A lone context starts a short sweep 18
cycles after the first operation of the one before, and a long sweep two cycles
after the last one.

The steps after forward substitution are grouped so that they need one drain fewer:

- after the reciprocal square root, the new inverse squared diagonal, \|c\|^2 and the copies of the
  older projections into the gain registers issue together;
- then zt[k] and v[k] = c / R[k][k]^2 and E - \|c\|^2 / R[k][k]^2 issue together;
- back substitution follows.

Fixed-point gains
"""""""""""""""""

The gain exponent e is chosen so that the sum of abs(re) + abs(im) over the paths stays
below 2^(15 + e). The gains enter the lanes with two more fraction bits than the H mantissa, as 18-bit values in
units of 2^(e - 2), and the H mantissa is round(sum / 2^18). The stored H format and h_exp = y_exp
+ e are unchanged. With 17-bit gains the rounding of the gains alone left the recomputed residual
about 2 LSB rms away from the exact least-squares residual, which is enough to swap two atoms that
double-precision OMP ranks 0.2% apart (see the near-tie analysis below).


Outputs
^^^^^^^

When job_i.mode.cir_enable is set, one eu_cir_entry_t goes out per chosen atom, in the order
of choice: ch, delay = q (in 1/O samples) and the gain x 2^y_exp as eu_float_t re and im. Each
entry is held until the next one is known, so last is set on the final entry of the block. A
block in which no channel has a path sends no entry.

H(f) = sum over i of x_i exp(-j 2 pi f q_i / (O N)) is evaluated for the signed subcarriers f
and stored in bin f mod N. The MAC lanes produce bins 0 to N - 1 in order, eight bins per K
cycles for K atoms, and they are written to eu_off_h in 16-beat bursts. Note that bins k and
k - N differ by exp(+j 2 pi q_i / O) for a fractional delay, so the unsigned index would give
a wrong H on the lower half of the band whenever O is 2 or 4. The base switch costs no
cycles. The gains enter the lanes as 18-bit fixed-point values in units of 2^(e - 2), with one exponent e per channel, chosen from
the float exponents so that the sum of the magnitudes of the real and imaginary parts of the
gains stays below 2^(15 + e). The stored mantissa is round(sum / 2^18), saturated to 16 bits,
and h_exp = y_exp + e. The same fixed-point gains give the residual. The info beat eu_info_omp_t at eu_off_info(slot) + 16 (8 + c) carries
h_exp in bits 7:0 and paths in bits 31:16, with flags (bits 15:8) zero, and is written after the last H burst of the channel.

done_valid_o follows once every write of the block has its B response and every read has
returned its last beat.

Arithmetic
^^^^^^^^^^

============================  =====================================================
Quantity                      Format
============================  =====================================================
y, r arrays                   18-bit I and Q, r saturated to 18 bits
Phasors                       18-bit I and Q, 1.0 at 2^16, see Phasor generator
Lane accumulators             40 bits, lane sum 44 bits
Gram entries, projection      eu_float_t, converted from the lane sum with rounding
R, 1/R[j][j]^2, z, x, E, T    eu_float_t, eu_fp_mul, eu_fp_add and eu_fp_rsqrt
Fixed-point gains             18-bit I and Q with one exponent per channel
============================  =====================================================

Row j of R is stored divided by R[j][j] (in a 2,048 by 64-bit one-port RAM, one half per
context, see Memory below), and the diagonal is kept as 1/R[j][j]^2. Forward and back
substitution then need no division, and every floating-point step is a complex multiply-subtract on one pipeline of four multipliers
and four adders, 17 cycles from issue to writeback. A substitution sweep issues one operation
per cycle, and its first operation produces the only value that the next sweep waits for, so
the next sweep waits for the ages that the QR interleave above gives.

Abort, errors and reset
^^^^^^^^^^^^^^^^^^^^^^^

- abort_i stops new read and write bursts at once. Outstanding bursts complete, a transform
  already requested on the FFT port is streamed and drained to its last point, and done follows
  for the current command with no further output for the remaining channels. A pilot load that
  the abort cuts asks for no further burst and takes the beats still owed. The channel is not
  reported loaded, so nothing of the load reaches a context or the stop threshold after done.
- An R or B error response sets axi_error in the done of the block. Processing goes on with
  whatever data arrived.
- A reset discards the command in progress. cmd_ready_o stays low in the first cycle after reset.

Assertions
^^^^^^^^^^

Every run checks that the residual energy never increases, that no atom is chosen twice (a
chosen-bit vector per channel) and that every chosen atom lies within 0 to Lg O. A dependent
atom must leave E unchanged and can never be the first atom. The argmax must end each transform
with an atom inside the guard and off the chosen list, and its largest magnitude never falls
within a transform. Every phasor has a squared magnitude within 1/256 of 1.0, neighbouring lanes
differ by their group's lane step to within 3 LSB, both rotators leave no more than their last
micro-rotation angle unresolved, the fourth power of the lane step has a squared magnitude within
2^-14 of 1.0, and no phasor group leaves the generator without a request. No channel is claimed before the job stage is
ready, no shared unit is granted while busy, and only one context sends CIR entries at a time.
The FFT command, AR, AW and W stay asserted until taken, no R beat or B response arrives without a
burst, the H buffer never overflows, and a CIR entry does not change while it waits.

Measured results
^^^^^^^^^^^^^^^^

Unit tests drive eu_omp with blocks of sparse channels of five paths, one of them exactly at the
guard edge Lg, at 25 dB SNR per pilot, and compare it with a double-precision OMP in NumPy on
the same quantized pilots, with the same atoms and stop rule. Every comb starts at a negative
k0, crosses DC and leaves nulls at both band edges, and the model uses the signed subcarrier
throughout (dictionary, true channel and H). The checks are:

- The frequency-response error of a channel block is 10 log10(sum of abs(H - H_true)^2 over
  sum of abs(H_true)^2) over the pilot band, signed subcarriers k0 to k0 + (P - 1) Dp. The
  design's error must be within 1 dB of the reference error in 95% of the channel blocks of a
  seed.
- Atoms must match in order, except that a different choice counts as a near tie when the
  reference correlation of the design's atom is at least 0.98 of the largest.
- Gains must agree within 2e-3 of the largest reference gain.
- Where the atoms match, H over all N bins must lie within -40 dB of the reference H, and a
  channel without paths must have an all-zero H.

==============  ==========================================================  =================================================
Test            Cases                                                       Result of the last run
==============  ==========================================================  =================================================
omp_behav       8 modes (N 256, 1,024 and 4,096, Dp 2 and 4, O 1, 2 and     96 channel blocks, all atoms equal, worst gain
                4), 3 blocks of 4 channels, behavioral IFFT in the          error 1.1e-4, all H within 1 dB, H at most
                testbench, one mode at 3 dB SNR that stops at 0 or 1 atom,  -71.2 dB from the reference
                one mode with O N = 2^14
omp_fft         4 modes on eu_fft, 2 blocks, 1 to 8 channels, one mode      32 channel blocks, all atoms equal, worst gain
                with the CIR output off                                     error 1.1e-4, all H within 1 dB, H at most
                                                                            -72.6 dB from the reference
omp_abort       8 seeds, abort at a random cycle of block 1, SLVERR on the  76 channel blocks checked, all atoms equal,
                pilots of block 2, CIR ready 40%                            worst gain error 4.5e-5, all H within 1 dB
omp_abort_load  4 seeds, abort of block 1 during the pilot reads of its     32 channel blocks, all atoms equal, worst gain
                first channel (N 256, P 250), read latency 40 to 300        error 2.5e-5, all H within 1 dB, no request
                cycles, odd seeds with bursts still to ask for, even seeds  between a done and the next command
                with beats still due
omp_reset       4 seeds on eu_fft, core reset at a random cycle of block 1  32 channel blocks, 1 near tie at the stop (E/T
                and the next command in the first cycle after it            0.9964), worst gain error 1.8e-4, all H within
                                                                            1 dB
omp_cycles      N 256, Dp 2, P 128, O 2, S 32 on 8 channels, eu_fft         8 channel blocks, 2 near ties (0.9995, 0.9994),
                                                                            worst gain error 1.3e-4, all H within 1 dB
omp_dense       N 256, Dp 2, P 128, O 2, Lg 16 (33 atoms), S 32, eta        Fails. 24 channel blocks, each stopped at a
                1/256, 3 seeds at 25, 15 and 35 dB SNR, 2 blocks of 4       dependent atom after 19 to 21 atoms, all H
                channels, behavioral IFFT                                   within 1 dB (worst +0.07 dB), H at most
                                                                            -62.8 dB from the reference, but 12 blocks
                                                                            with a gain error above 2e-3 (worst 1.4e-2),
                                                                            one block with its last two atoms swapped
                                                                            and one that takes a 20th atom at the
                                                                            dependence floor (a near tie)
omp_phasor      eu_omp_phasor alone, 3 seeds of 40,000 groups, W 7 to 15,   Worst error 0.82 LSB, rms 0.40 LSB
                lane step 2^0 to 2^3, against double-precision rotation
omp_stop        pilots and noise words that eu_omp read in mode_change      40 channel blocks, all atoms and stops equal,
                packet 0 and cp_modes seed 3 (N 256, Dp 4, P 56, O 2, S     E/T within 1.6e-3 of the reference, closest
                14, eta 1.5), eu_fft                                        reference stop margin 0.0039
==============  ==========================================================  =================================================

The omp_abort row is from all eight seeds, run before the phasor generator took its present form.
Seeds 1 to 4 on the present generator give 40 channel blocks, all atoms equal, worst gain error
3.0e-5 and all H within 1 dB.

Where the atoms agree, the design's error against the true channel lies within 0.02 dB of the
reference's, and the design's H differs from the reference H by -70 dB or less over all N bins
in the sparse cases. In the near-tie blocks the atoms differ from the tie on, and the two
responses fit the pilots equally well while differing over the pilot band (up to 0.91 dB apart
in their error against the true channel, in omp_budget).

The gain errors of omp_dense come from the conditioning of the chosen atoms. When the pursuit
stops, the chosen atoms of that test have condition numbers up to 68 (NumPy, on the reference's
atoms), against 5.3 in omp_cycles. Gain vectors that differ along the weakest directions of such
a set give nearly the same H. The design's H therefore agrees with the reference to -62 dB over
all bins, while single gains differ by up to 1.4% of the largest gain and fail the 2e-3 limit.

With the eight eu_cordic lanes, every omp_dense block stopped at the reference's atom, with a
worst gain error of 2.6e-2. The present phasors round differently, and at the end of a pursuit
in this dictionary that is enough to change a choice. In seed 2 block (0, 4) the design takes
atoms 1 and 31 as the last two in the other order (the reference's correlation of atom 1 at step
19 is 0.89 of the largest), and in seed 3 block (0, 2) it takes a 20th atom that the reference
finds at an orthogonal share of 0.0020, within a factor of two of the 2^-8 floor. Both blocks
keep H within 1 dB, and the second lies 1.8 dB closer to the true channel than the reference.
The same tree with the earlier eu_omp_qr, whose zt and diagonals were in flops, gave the same
omp_dense output line for line.

omp_reset and the sparse tests can still miss the 95% rule through a near tie. A seed holds few
channel blocks, so one tie that leaves H 2 to 3 dB further from the true channel fails the seed.

Cycle cost
^^^^^^^^^^

Every row of the budget table was measured with eight channels at the largest S of the mode and
eta = 0, so that every channel runs to S atoms, on eu_fft. The share is the sum of the IFFT,
MAC-lane and other columns of the row.

=========================================  ============  ============  =====  ===========================================
Mode                                       Share         Measured      Ratio  Command
=========================================  ============  ============  =====  ===========================================
N 128, Dp 2, P 63, O 2, S 16               80,000        70,901        0.89   ``python3 dv/run_tests.py '^omp_budget$'`` (seed 1)
N 256, Dp 2, P 128, O 2, S 32              310,000       305,494       0.99   ``python3 dv/run_tests.py '^omp_cycles$'``
N 1,024, Dp 2, P 511, O 2, S 32            1,180,000     1,002,750     0.85   ``omp_budget`` seed 2
N 4,096, Dp 2, P 2,047, O 2, S 32          4,650,000     3,889,916     0.84   ``omp_budget`` seed 3
N 8,192, Dp 4, P 2,047, O 4, S 32          7,170,000     8,032,853     1.12   ``omp_budget`` seed 4
=========================================  ============  ============  =====  ===========================================

A block command waits two cycles for the job stage before its first claim, and a channel load
takes one more cycle for the registered R beats. The figures above include both. They moved by
fewer than 50 cycles a block against the schedule without them, in either direction, because
the contexts then meet the shared units in a slightly different order.

The register slices on AR, AW and W and the CIR output register add one cycle to every read
burst, write burst and CIR entry. They moved the rows by -11 to +38 cycles (the N 256 row from
305,505 to 305,494).

P is one below N / Dp so that the comb leaves nulls at both band edges. It needs the same number
of lane words as N / Dp, so the cycle count is that of the table's P. The single-channel schedule
took 574,908 cycles in the N 256 mode.

In the N 256 mode one inverse transform costs 821 cycles from request to argmax, and the engine is
busy for 256 of them per block, 69% of the block. The remaining margin is about 1%, so a change
that lengthens any step of the loop by a few cycles per atom will show up in omp_cycles.

The N 8,192 row misses its share. Port B of eu_fft carries one transform at a time, from its first
input point to its last output point, so the two channels never have transforms in the engine
together. The block divided by its 256 transforms is 31,378 cycles, which is what one
8,192-point transform takes from its first point in to its last point out, against the 14,436
cycles of the back-to-back figure. Letting the stream load the other channel's
transform while the engine still computes or unloads the current one would bring the transforms
near the back-to-back rate. It needs a second argmax context in eu_omp_corr and has not been
built.

At the top level, e2e_qpsk (``python3 dv/run_tests.py '^e2e_qpsk$'``) measured 230,466 and 229,418
cycles from the postamble to the last LLR, against 250 k and 256 k with one channel in flight.

Memory
""""""

Every array of eu_omp over 1 kbit is in a RAM wrapper, with the macros that the tiling rule of
the RAM wrappers gives. The y and r words are as wide as the eight MAC lanes that read them
together. The figures are from the synthesis of eu_omp alone (see below).

==============================  ==============  ===========  ==========================  ======
Array                           Depth x width   Wrapper      Macro                       Macros
==============================  ==============  ===========  ==========================  ======
y, per context                  256 x 256       eu_ram_sp    fakeram7_256x256            2
r bits 0 to 255, per context    256 x 256       eu_ram_sp    fakeram7_256x256            2
r bits 256 to 287, per context  256 x 32        eu_ram_sp    fakeram7_256x32             2
R, zt and 1/R[j][j]^2           2,048 x 64      eu_ram_sp    fakeram7_2048x39 (2 wide)   2
H buffer of the writer          16 x 256        eu_ram_sp    fakeram7_64x256             1
Words of eu_omp_corr            4 x 288         flops
Gram column and gains           2 x 32 x 64     flops
Atom list and fixed gains       2 x 32 x 50     flops
==============================  ==============  ===========  ==========================  ======

Before this layout the unit had 43 macros at its last synthesis (486,117 cells). The y and r
arrays were four RAMs of 256 by 288 bits, five fakeram_256x64 each, because 288 bits spill past
a 256-bit macro. R was a one-read one-write RAM of 2,048 by 64 bits (16 fakeregfile_128x64), zt
and the diagonals another of 128 by 64 bits (one more), and the H buffer took six
fakeregfile_32x46, which the wrappers now replace by four fakeregfile_64x64.

The y array holds the pilots as loaded, and an assertion checks that every load word is the
sign extension of its 16-bit parts. The r array keeps 18 bits, because the residual can exceed
the pilots' range before it saturates. Each context keeps its own y and r RAMs. The loader, the
stream into the transform and the MAC lanes may each use a different context in the same cycle,
and the residual pass reads y and writes r in every cycle when k is 1, so neither the contexts
nor y and r can share a port.

R is stored as a full 32 by 32 array per context, of which only the entries above the diagonal
hold R. zt[i] takes the diagonal entry (i, i), and 1/R[i][i]^2 the entry in row 16 + (i mod 16)
and column i / 16, below the diagonal, so the three arrays of both contexts fill one RAM. No
operation reads two of them, so the read in the issue cycle serves every operation. The write of
a writeback goes to the port when no operation reads in that cycle. Otherwise it is held for one
cycle, and in that cycle no operation that reads the RAM issues, so the written entry is in place
before any read of it, as with the separate read and write ports before. The held writes cost
1,165 cycles in omp_cycles (0.4%).

The Gram column and gains (4,096 bits over both contexts) stay in flops. One operation of a
forward or back substitution reads them as operand b and as the accumulator, both gain outputs
read them in the same cycle, and the MAC sums and the writeback can write them in the same
cycle, which is more ports than a macro has. The H buffer takes a one-port RAM, as described
below. The four-word buffer of eu_omp_corr (1,152 bits) stays in flops, since a macro of that
depth would be mostly empty.

H buffer
""""""""

The writer keeps sixteen groups of eight H bins (256 bits each) in eu_omp_hbuf, a FIFO on one
eu_ram_sp of 16 by 256 bits behind a two-entry output stage in flops, built like the RAM option
of eu_fifo. The RAM has one port, so a write and a read never share a cycle. A write always
takes the port, and a read that meets it waits one cycle. The W stream never starves, for two
reasons:

- The MAC lanes push at most one group every two cycles. With K atoms a group takes K issue
  cycles, and with one atom the lanes hold each H group for one cycle after the one before. That
  costs nothing, because the W stream drains a group (two beats) every two cycles anyway.
- While W beats stream, the writer pops a group every two cycles, and the pop lets the read of a
  further group issue in the same cycle. That group is needed three cycles later, so a read that
  waits one cycle still reaches the output stage in time.

A push that finds the RAM empty and room in the output stage goes straight to the output stage,
so the head is visible in the cycle after its push, as before. Assertions check that pushes are
at least two cycles apart, that the head group is visible whenever the writer owes a W beat and
that the count agrees with the RAM and the output stage. The memory port model of the unit
testbench checks that every accepted burst's beats follow back to back.

Synthesis
"""""""""

eu_omp was synthesized alone with ``DESIGN=eu_omp NUM_CORES=1 bash syn/run_flow.sh synth`` and
timed at the slow corner (WC) with ideal clocks. The first table compares the last synthesis
before the memory layout above with the first one after it.

================================  ===========  ===========
Figure                            Earlier      Layout
================================  ===========  ===========
Cells                             486,117      425,075
Macros                            43           12
eu_omp_phasor                     171,528      120,018
eu_omp_mac, without the phasors   107,653      107,109
eu_umul                           53,294 (7)   45,770 (6)
================================  ===========  ===========

The register slices, the CIR output register and the one-port H buffer were then measured with
the same command, on the tree before the change and on the tree after it.

==========================  ===========  ===========
Figure                      Before       After
==========================  ===========  ===========
Cells                       425,075      429,423
Macros                      12           9
Macro area (um²)            19,321       19,921
Worst setup slack at WC     +634 ps      +823 ps
==========================  ===========  ===========

The macros are now two fakeram7_2048x39, four fakeram7_256x256, two fakeram7_256x32 and one
fakeram7_64x256. The fakeram7_64x256 of the H buffer takes 1,520 um² against 917 um² for the
four fakeregfile_64x64 it replaces, so the macro count falls by three while the macro area grows
by 600 um². The slices and the CIR output register account for about 2,400 of the 4,348 added
cells. The MAC lanes and the phasor generator make up most of the rest (about 1,900), although
their RTL gained only the one flop that spaces the H groups. The writer with its new buffer is
within 10 cells of its earlier size. Before the change the worst path ran from a context's state through the
writer's burst address to wr_req_o. The memory and CIR outputs now leave flops, and the worst
path is between two registers of the phasor generator.

The multipliers were checked against what the cycle budget needs. The MAC lanes have 32
multipliers of 18 by 18 bits, four for the complex product of each of the eight lanes, and the
MAC-lane column of the budget table needs all eight lanes (with seven, the N 256 row would take
about 20,000 cycles more and miss its share), so none can go. A three-product complex multiply
would save eight of them, but its sum of the coefficient's parts would lie between the r read
and the multiplier, which takes another pipeline stage, and it has not been built. The phasor
generator went from 40 multipliers to 24, as described under Phasor generator. The stop
threshold's own eu_fp_mul (one eu_umul) was dropped, and its product is made on the QR
pipeline instead.

Known limits
^^^^^^^^^^^^

- omp_budget fails on seed 4 (N 8,192, Dp 4, O 4, S 32): 8.03 M cycles against a 7.17 M share,
  because transforms on port B do not overlap, as described above.
- mode_change misses the 1 dB rule on two channel blocks of packet 0, one stopped an atom early
  and one with two atoms ranked the other way round (correlation ratio 0.965). A double-precision
  OMP on the device's own pilots and noise word stops where the device does in every traced
  block, and the noise estimate carries no bias against the model's (mean -0.00%, standard
  deviation 0.48%), so the difference lies in the OMP input.
- The second context needs 204,800 bits of RAM (its y and r arrays and its half of the QR RAM)
  against the 175 kbit in the budget.
- omp_dense fails its gain limit of 2e-3 in 12 of 24 channel blocks (worst 1.4e-2), and two of
  its blocks part from the reference in the last steps of the pursuit, while H agrees with the
  reference in every block, as described above.


Combiner and demapper
~~~~~~~~~~~~~~~~~~~~~

eu_combiner takes one block command at a time from the job sequencer. For every bin of the block it
reads Y and H of the active channels from scratch, forms the MMSE combination over the channels,
and turns the equalized symbol of every data bin into 8-bit max-log LLRs for eu_dma. It also gives
the DMA one statistics record per block and, when enabled, the equalized symbols. The combiner
writes nothing to scratch.

Ports
^^^^^

=============  =========  ==================================================================
Port           Direction  Meaning
=============  =========  ==================================================================
job_i          in         Record of the running job. Only mode and scratch_base are read.
abort_i        in         Job abort, held by the sequencer until the done of the held block
cmd_*          in/out     Block command (eu_blk_cmd_t), taken only while the unit is idle
done_*         out        One pulse per command, in order, with axi_error
map_req_o      out        Subcarrier map read, bank job_i.mode.map_bank, one request a cycle
map_rsp_i      in         Map entry, one cycle after its request
llr_o          out        LLR words (eu_llr_beat_t) with llr_ready_i backpressure
stats_*        out        One eu_blk_stats_t per block while mode.stats_enable is set
snap_*         out        One 64-bit equalized symbol per data bin while mode.snap_enable is set
rd_req_o       out        Internal burst read port (AXI ID 7)
rd_rsp_i       in         Read responses, r_ready always high
=============  =========  ==================================================================

Block sequence
^^^^^^^^^^^^^^

A command runs through these steps:

1. The 16-beat info burst of the slot, eu_off_info(slot), is read. Beat c gives y_exp, the CFO
   index, the refined CFO offset, the map-mismatch flag and the noise variance of channel c, and
   beat 8 + c gives h_exp and the path count. Beats of channels outside cmd.chan_mask are read but never used.
2. The channel weights of the block are formed (about 20 cycles, see below).
3. The bins are processed in increasing order. A data bin takes one cycle per active channel and
   any other bin takes one cycle.
4. When the last bin has left the pipeline, the statistics record is offered and, on the job's
   last block (cmd.last), the end of the LLR stream is marked.
5. done is reported once every read has returned its last beat, the pipeline is empty and every
   LLR word, symbol and statistics record of the block has been taken by the DMA. On the last
   block this includes the word that carries last, so no output of a job can reach the DMA after
   its completion.

A new command can be taken from the cycle in which done is reported.

Registered ports
^^^^^^^^^^^^^^^^

The map port and the two output streams to the DMA are registered inside the combiner, because
their far sides (eu_regs and eu_dma) drive or take them through logic.

- ``map_req_o`` leaves from a flop and ``map_rsp_i`` is taken into a flop before any logic. With
  the one-cycle answer of eu_regs, an entry reaches the map queue three cycles after the combiner
  decides to request it, which is two cycles later than with the unregistered port. Requests in
  that window count against the queue, which holds eight entries so that the five cycles from a
  request to the pop that frees its place still allow one entry a cycle.
- ``llr_o`` and ``snap_valid_o`` with ``snap_data_o`` leave through ``eu_comb_slice``, a two-entry
  register slice that is flushed with the queues. The LLR slice takes the place of the packer's
  two-word output FIFO, so the LLR timing is unchanged. The snapshot slice follows the snapshot
  queue, which adds one cycle to every symbol and two symbols of storage beyond the queue.

The map prefetch runs far ahead of the bins during the info read and the weights, so neither change
moves the cycles of comb_rate.

Scratch reads
^^^^^^^^^^^^^

Y and H are read in 8-beat bursts of 128 bytes, which hold 32 bins of one channel. For each group
of 32 bins we read Y then H of every active channel in channel order, and call each Y and H burst a
pair. Pairs land in a ring of 16 pair slots held in two 128 x 128 one-read one-write RAMs, one for Y
and one for H. A pair is requested only when its slot is free, so room for every beat is reserved
before ar_valid and r_ready stays high. At most four bursts are in flight (Cfg.MemOutstanding).
The slots of a group of bins are freed when its last bin has been read from the RAMs. With eight
channels the ring holds two groups, so the next group loads while the current one is processed.
The block info is still read as one 16-beat burst. The benches of the comb tests check every
burst length and allow at most one 16-beat burst per block.

Every burst address is aligned to its size, and the scratch base must be aligned to 256 bytes as
the scratch layout already assumes. Array addresses are formed with shifts from the layout
functions of the package, which an assertion compares against eu_off_y in simulation.

Number formats
^^^^^^^^^^^^^^

With a_c = 2^(y_exp + h_exp) / sigma_c^2 and b_c = 2^(2 h_exp) / sigma_c^2, the sums are
num = sum_c a_c conj(Hm) Ym and den = sum_c b_c abs(Hm)^2, where Hm and Ym are the stored 16-bit
mantissas. Once per block, eu_recip gives 1 / sigma_c^2 as a 20-bit mantissa m_c and an exponent,
so a_c = m_c 2^(ea_c) and b_c = m_c 2^(eb_c). The block exponents are Ea = max ea_c and
Eb = max eb_c over the active channels.

================================  ===============================================================
Quantity                          Format
================================  ===============================================================
channel weight                    m_c (20 bits, top bit set) and a shift Ea - ea_c (or Eb - eb_c),
                                  limited to 63
conj(Hm) Ym, abs(Hm)^2            33-bit signed, exact
weighted term                     (product x m_c) >> (12 + shift), truncated
NUM, DEN                          43-bit signed sums over the channels of a bin,
                                  num = NUM 2^(Ea + 12) and den = DEN 2^(Eb + 12)
x                                 eu_float_t, NUM / DEN 2^(Ea - Eb) with the 20-bit reciprocal
                                  of DEN from eu_recip and eu_fp_mul
u = x / scale                     signed 24 bits with 14 fraction bits, saturating at ±512
LLR scale K = g den scale^2       eu_float_t, of which 16 mantissa bits are used
LLR                               round(K D), rounding half up, saturated to -127 to +127
================================  ===============================================================

The channel shift is applied after the product, so a weak channel keeps every bit of its weight.
Dropping only 12 bits keeps 16 significant bits in a term down to a mantissa magnitude of 23, which is 57 dB under
the block peak of H, and is the reason the sums are 43 bits wide rather than under 40.
A block exponent counts only active channels, so a dead channel with zero noise cannot move it.

Demapping
^^^^^^^^^

Each axis of the constellation is a Gray PAM with levels l = ±1, ±3, ±5, ±7 in units of the scale
(1, 1/sqrt(2), 1/sqrt(10), 1/sqrt(42)) and the bit labels of the Constellations table. Because
``|u - l|^2 - u^2 = l^2 - 2 u l``, we form that metric for every level of the modulation from shifts and
adds of u, and take for every bit D = (min over levels with the bit set) - (min over levels with the
bit clear). This is the max-log difference of the specification without any approximation, and
the LLR is K D. BPSK uses the in-phase axis only. The bits of a symbol leave in the order b0 first,
in-phase bits before quadrature bits.

LLR stream
^^^^^^^^^^

Sixteen LLRs are packed into a 128-bit word, the first LLR in the low byte, and words carry count
16 except the last word of the job, which may be partial. LLRs of consecutive blocks are packed
without a gap. The last complete word is held back until either another LLR arrives or the end of
the job is marked, so that last can be set on it. A job without any data bin sends no word at all.

Statistics and snapshot
^^^^^^^^^^^^^^^^^^^^^^^

================  =======================================================================
Field             Value
================  =======================================================================
blk               cmd.blk
cfo_index         CFO index of the lowest active channel, undefined with no active channel
cfo_offset        refined CFO offset of the same channel, 1/256 subcarrier, undefined likewise
map_mismatch      OR of the mismatch flags of the active channels
paths             path count of each active channel, zero for the others
noise             log2 of each active channel's noise variance, signed 8.8, zero for others
post_snr          sum of den over the data bins of the block, eu_float_t
================  =======================================================================

The log2 uses a 65-point table of log2(1 + f) with linear interpolation and is within 2/256 of the
exact value.

A snapshot word holds x of one data bin as two eu_float_t values, I in bits 31:0 and Q in bits
63:32, in bin order.

Special cases
^^^^^^^^^^^^^

- A data bin whose power sum DEN is zero gives x = 0 and LLRs of 0.
- A block with no active channel still sends one group of zero LLRs per data bin.
- A noise variance of zero is taken as 2^-127 and gives that channel all the weight.
- A post_snr sum above the largest eu_float_t value saturates to that value (exponent 254, all
  fraction bits set, about 3.403e38). It does not become infinite.
- An error response on any read sets axi_error in the done of the block. The block still runs to
  its end with the data as returned, so the LLR count of the job is kept.

Abort
^^^^^

While abort_i is asserted no new burst is requested. A bin whose first channel has entered the
pipeline is still completed, every outstanding burst is drained, and then LLRs, symbols and
statistics not yet taken by the DMA are discarded and done is reported. A command offered during
an abort is taken and reported done at once. An abort while the unit is idle discards the
outputs that are still waiting, such as a partial LLR word of an earlier block. The valid of an
output may therefore fall without a handshake in the cycle of the discard.

Measured figures
^^^^^^^^^^^^^^^^

The cycles from the command to done were measured by comb_rate at a fixed memory latency of 30
cycles with no backpressure. A channel-bin is one active channel of a data bin, and every other
bin counts as one.

========  ==========  =====  =========  =============  ======  ===================
N         Channels    Mod    Data bins  Channel-bins   Cycles  Cycles per ch-bin
========  ==========  =====  =========  =============  ======  ===================
256       1           QPSK   160        256            359     1.40
256       1           64QAM  159        256            361     1.41
256       3           QPSK   164        584            726     1.24
256       8           QPSK   161        1,383          1,741   1.26
1,024     8           16QAM  643        5,525          6,327   1.15
8,192     8           64QAM  5,207      44,641         49,062  1.10
8,192     1           QPSK   5,190      8,192          8,300   1.01
========  ==========  =====  =========  =============  ======  ===================

The MAC lane has four stages, one fewer than before its weighting products were merged, so every
block finishes one cycle earlier than with the five-stage lane.

A block costs about 100 cycles before its first bin (the info read, the weights and the first
group of bins) and about 45 cycles of pipeline drain at the end. With eight channels the ring also
stalls in the null band at the centre of the block, where a group of 32 bins is processed faster
than the next group loads, which costs about 9% at N = 8,192. With 64-bin groups and 256 x 128
slot RAMs the same cases took 373, 375, 767, 1,726, 6,287, 48,089 and 8,314 cycles, so the
smaller ring costs about 2% with eight channels and nothing with fewer. All of this stays far
inside the share of the block budget that the architecture gives to other work.

Over the seeds of comb_modes, every unsaturated LLR is within 0.51 of the double-precision value
of the specification's formula (so within 1 after rounding), and every saturated one is exact. The
equalized symbols are within ``4.7e-6 \|x\|`` of the double-precision x, and the test allows
``2^-15 \|x\| + 2^-18``.

Storage and area
^^^^^^^^^^^^^^^^

The output queues (the LLR queue with its end marker, the packer and the symbol snapshot) are
built in ``eu_comb_out``, and ``eu_combiner`` keeps the block sequence, the map prefetch and the
bin sequence.

.. list-table::
   :header-rows: 1

   * - Array
     - Depth x Width
     - Wrapper
     - Macros
   * - Y slots (``eu_comb_fetch``)
     - 128 x 128
     - ``eu_ram_1r1w``
     - two fakeregfile_128x64
   * - H slots (``eu_comb_fetch``)
     - 128 x 128
     - ``eu_ram_1r1w``
     - two fakeregfile_128x64
   * - LLR queue (``eu_comb_out``)
     - 64 x 52
     - ``eu_ram_1r1w`` in ``eu_fifo``
     - one fakeregfile_64x64
   * - snapshot queue (``eu_comb_out``)
     - 64 x 64
     - ``eu_ram_1r1w`` in ``eu_fifo``
     - one fakeregfile_64x64

Both slot RAMs are read in the same cycle at the same address, and each is written by its own
bursts while the other side reads, so they need a read and a write port each and stay in register
files. Fewer macros than these six would take one-port SRAM for the slots, which only works with a
read order that uses each word for four bins in a row.

The slots cannot simply shrink to three register files either. Three 128x64 macros hold 12 of the
16 pairs, so with eight channels only four pairs of the next group are loaded when a group ends,
and the bins wait for the other eight bursts at every group boundary. That costs far more than the
10% that comb_rate allows. Shorter bursts would keep the ring full in less storage, but every
burst of Y and H is 8 beats by the scratch read rules that the comb benches check. The LLR and
snapshot queues each need their own read port and at least as many entries as the bins in the
pipeline, so they cannot share a macro or move to flops.

The channel weights have no reciprocal of their own. They feed the noise variances of a block
through the equalizer's ``eu_recip`` with a tag bit, which is free because the first bin of a block
enters the equalizer only after the weights are done and the previous block has drained.

Synthesized alone with ``DESIGN=eu_combiner bash syn/run_flow.sh synth`` (ASAP7, 333 MHz):

.. list-table::
   :header-rows: 1

   * - Design
     - Cells
     - Macros
     - Setup slack, slow corner
   * - 64-bin groups, two 256 x 128 RAMs
     - 169,359
     - 8 fakeregfile_128x64, 2 fakeregfile_64x64
     - not recorded
   * - 32-bin groups, two 128 x 128 RAMs
     - 168,749
     - 4 fakeregfile_128x64, 2 fakeregfile_64x64
     - 111 ps
   * - the same RTL, run again on this release's tree
     - 168,137
     - 4 fakeregfile_128x64, 2 fakeregfile_64x64
     - 111 ps
   * - registered map, LLR and snapshot ports, reciprocal shared with the weights
     - 163,462
     - 4 fakeregfile_128x64, 2 fakeregfile_64x64
     - 523 ps
   * - one 33 x 21 product for each weighted MAC term
     - 154,814
     - 4 fakeregfile_128x64, 2 fakeregfile_64x64
     - 523 ps
   * - one 24 x 24 product in each of the equalizer's eu_fp_mul
     - 146,860
     - 4 fakeregfile_128x64, 2 fakeregfile_64x64
     - 523 ps

The worst setup path of the last three rows is the weights' gain product, and the 111 ps path of the
earlier rows was ``map_req_o``, which now leaves from a flop. In the last row the largest
contributors are the demapper (43,685 cells), the MAC lane (33,038) and the five
24 x 24 mantissa products of the equalizer (29,983). The MAC lane lost about 8,000 cells when
each weighted term became one product in place of two half-width products, their sum and a
pipeline stage. The equalizer's products lost about 7,400 in the same way, because
``eu_fp_mul`` now takes the partial-product width of its ``eu_umul`` as a parameter (12 by
default) and the equalizer sets it to 24. Every product is still registered. A demapper that forms D M from one u M
product per axis and the nearest level indices gave the same LLRs but 54,100 cells against 44,017,
and adding the rounding constant inside the demapper's products gave 45,556, so neither was kept. The MAC takes one channel-bin a cycle, and
the equalizer and the demapper take one bin a cycle, which comb_rate needs with one active
channel. The block budget would allow a combiner several times slower than that, so a lower
specified rate is what would let the per-bin multipliers be shared.

Tests
^^^^^

===========  ========================================================================================
Test         What it checks
===========  ========================================================================================
comb_modes   1, 3 and 8 active channels and a dead channel excluded by the mask, all four
             modulations, N = 128 and 256, random memory latency and backpressure on every output.
             LLRs against an independent NumPy model, packing, order and last, statistics and symbols
comb_abort   aborts right after the command, early in a block, in mid-block and while idle between
             blocks, with heavy output backpressure. No read is outstanding at done, no output
             follows it, every LLR sent before it matches the model, and the next job is correct
comb_rate    cycles per block as in the table above, against 1.1 cycles per channel-bin plus the
             start and drain allowance, and that four read bursts are in flight at once
comb_corner  N = 8,192 with one channel, a block with no active channel (all LLRs zero), the largest
             gain (mostly saturated LLRs) and the smallest gain (mostly zero LLRs)
comb_error   SLVERR on every read of one block: axi_error in its done, no hang, LLR count and last
             kept, and the next job correct
===========  ========================================================================================

Output DMA
~~~~~~~~~~

eu_dma fetches job descriptors from the host's ring (``eu_dma_fetch``), packs the LLR stream into
16-byte words (``eu_dma_llr``), buffers the four output streams (LLR, CIR, statistics and
snapshot) and writes them out in bursts, and writes each completion record back into its
descriptor. The descriptor ring, the output buffers and the completion record are described in
the interface specification.

The LLR, CIR, statistics and snapshot inputs are valid and ready pairs, and eu_dma takes an item
only at its handshake. An item stays unchanged while it is offered. Its valid may fall without a
handshake, because the combiner and eu_omp drop an item not yet taken when their job is aborted.
The assertions of eu_dma and eu_dma_llr therefore flag only a change of a held item.

Port registers
^^^^^^^^^^^^^^

Every handshake that eu_dma drives towards the sequencer and the AXI manager comes from a flop.
We load each of these flops with the value that its old decode would have in the next cycle, so
no cycle moves at the ports and the DMA unit tests run unchanged.

- The descriptor read address is loaded into a register together with the read's ``ar_valid``.
  The index does not change while the read is offered, and a new DESC_BASE is used from the next
  read on.
- ``desc_valid_o`` is loaded with the occupancy of the two-descriptor queue after the cycle's
  push and take.
- ``desc_error_o`` is loaded with the next values of the fetch error and the write-back error,
  and an assertion checks that it equals their OR in every cycle.
- ``desc_failed_o`` is loaded with the rise of the next fetch error or a refused write-back, so
  it pulses for one cycle per failure on the edge where that failure sets the error flags. The
  top drives the IrqDescError event from it.
- The write engine loads ``aw_valid`` and ``w_valid`` from its next burst counts and the next
  occupancy of its read-ahead queue, so the AW still leaves once the first beat is read and W
  still follows in the next cycle.

Synthesized alone with ``DESIGN=eu_dma bash syn/run_flow.sh synth``, the unit keeps its 25,702
cells and two fakeregfile_64x64. The area grows from 3,532.5 to 3,545.3 um^2, and the setup slack
at the slow corner grows from 316 ps to 688 ps, because the descriptor address adder, which ended
the worst path at ``rd_req_o``, now sits in front of a register.

Write buffer
^^^^^^^^^^^^

The four output streams share one write buffer, an ``eu_ram_1r1w`` of 64 words of 128 bits
(``eu_dma_wram``) with a region of 16 words, one full burst, per stream. The control of a region
(``eu_dma_wbuf``) keeps its pointers and occupancy, and offers a burst once the region holds the
beats up to the next 256-byte boundary, or any beats while the job drains.

- A word pushed by a stream first waits in the stream's stage register. A round-robin arbiter
  writes one staged word a cycle into the RAM, and a stream sees the wait only in its full flag,
  so a single stream still pushes a word in every cycle. The streams together never need more
  than the one beat a cycle that the W channel carries.
- The strobes are not stored in the RAM. Only the last word of a stream in a job can have partial
  strobes (the LLR remainder and a snapshot half word, both written while the job drains), so a
  region keeps the strobes of its newest word alone, and every older word is read with all
  strobes set. An assertion flags a word written behind one with partial strobes.
- The write engine (``eu_dma_wr``) reads the beats of a taken burst one a cycle, in AW order,
  into a three-beat queue, and the completion record's beats are read through the same path. A
  beat is read only while the queue has room for every read in flight, so W_READY never reaches
  a RAM enable.
- The port rule wants a burst's W beats back to back from the cycle after its AW, so the AW of a
  burst is offered only once its first beat has been read. An isolated burst therefore leaves one
  cycle later than it did from per-stream FIFOs, with AW two cycles after the burst is taken and
  the first W beat in the cycle after AW. Bursts that follow each other keep W busy in every cycle,
  because the next burst is read while the current one is sent.

Storage
^^^^^^^

.. list-table::
   :header-rows: 1

   * - Array
     - Depth x Width
     - Wrapper
     - Macros
   * - stream write buffer (``eu_dma_wram``)
     - 64 x 128
     - ``eu_ram_1r1w``
     - two fakeregfile_64x64
   * - stage registers, one per stream
     - 4 x (128 + 16)
     - flops
     -
   * - read-ahead queue (``eu_dma_wr``)
     - 3 x 145
     - ``eu_fifo``, flops
     -

Synthesized alone with ``DESIGN=eu_dma bash syn/run_flow.sh synth`` (ASAP7, 333 MHz):

.. list-table::
   :header-rows: 1

   * - Write buffers
     - Cells
     - Macros
     - Setup slack, slow corner
   * - four ``eu_fifo`` of 16 x 144 bits in flops
     - 64,126 (43,478 in the buffers)
     - none
     - not recorded
   * - one shared 64 x 128 RAM
     - 25,702
     - 2 fakeregfile_64x64
     - 316 ps

The largest contributors after the change are the descriptor fetch (5,289 cells), the LLR packer
(3,687) and the write engine (3,137). The four region controls take 1,092 cells each.

Register block
~~~~~~~~~~~~~~

eu_regs holds the APB4 registers, the shadow, pending and active mode sets with the commit checker
(``eu_regs_check``), the drop counters (``eu_regs_count``) and the subcarrier map
(``eu_regs_map``). The package ``eu_regs_pkg`` gives the address map, the reset values of the mode
set and the packing of the mode words, so the register logic itself stays in ``eu_regs``.

APB response
^^^^^^^^^^^^

The read multiplexer and the error decode only feed flops, so ``apb_rsp_o`` comes from three
registers (``pready_q``, ``prdata_q``, ``pslverr_q``) and meets the output rule of Port registering.
The response is decided in the first access cycle of every transfer and driven in the second.

- Reads used to complete in their first access cycle and now take one wait state, as writes
  always did. A read returns the value of the first access cycle.
- Writes still take effect in their second access cycle, the one with ``PREADY``, so the edges of
  Table writes and the interrupt timing are unchanged. Their error is the one decided a cycle
  earlier.
- The only write error that depends on state is the bank test of TBL_DATA. To keep the registered
  ``PSLVERR`` true for the second cycle, the shadow set's banks are refused while the checker runs,
  because an accept between the two cycles would turn the granted bank into a pending one.
- The response flops are reset, and the first access cycle may fall in the first cycle after the
  unit leaves reset. The wait states of a transfer started at reset release are therefore unchanged
  (three at most on the block).
- The tests regs_header (2 cycles for every read and write), regs_commit (back-to-back writes) and
  regs_reset (a write cut in its first access cycle) count the access cycles. regs_banks writes
  TBL_DATA in the transfer after COMMIT, into the committed bank and into a free one.

Subcarrier map
^^^^^^^^^^^^^^

Each of the two read ports has its own copy of both banks, so a port reads one RAM per cycle and a
host write into one bank never meets a read of the other. A RAM row holds four host words (32
entries), which makes every bank copy one 256x128 macro. A host word fills a quarter of a row, so
it is merged by read-modify-write in ``eu_tbl_merge``. The merge reads the old row from the copy of
port a and writes the merged row into both copies of the bank, so the two copies stay equal.

- Counting edges as in Table writes, the merge reads the old row of a map write on edge 1 and
  writes the merged row on edge 2. A write into the row that the merge already holds is written on
  edge 1, which is when every map write landed before. Both are well ahead of edge 7, the earliest
  on which a set committed after the write becomes active.
- The merge holds both copies of the bank for up to three cycles after a write, and a read of that
  bank in those cycles returns an undefined entry. Bank protection keeps every job off a bank that
  the host can write, and an assertion flags such a read.
- Reads of the other bank are answered one cycle after the request as before. The test regs_map
  reads the active bank on both ports in every cycle while the host loads the other bank in order
  and at scattered words.

Storage
^^^^^^^

.. list-table::
   :header-rows: 1

   * - Array
     - Depth x Width
     - Wrapper
     - Macros
   * - subcarrier map, one copy per read port and bank
     - 4 x (256 x 128)
     - ``eu_ram_sp``
     - one fakeram_256x128 each

Synthesized alone with ``DESIGN=eu_regs bash syn/run_flow.sh synth`` (ASAP7, 333 MHz):

.. list-table::
   :header-rows: 1

   * - Map storage
     - Cells
     - Macros
     - Setup slack, slow corner
   * - 1,024 x 32 per copy, four fakeram7_256x32 each
     - 32,964
     - 16 fakeram7_256x32
     - not recorded
   * - 256 x 128 per copy, merged writes
     - 37,326
     - 4 fakeram_256x128
     - 92 ps
   * - as above, registered APB response
     - 37,044
     - 4 fakeram_256x128
     - 1,166 ps

The merge and the wider read and write paths add about 4,400 cells, most of them the merge's
128-bit line and its lane multiplexers. With the APB response registered the worst path no longer
ends at ``apb_rsp_o``, and the slack is given with the reset trees cut.

Common library
~~~~~~~~~~~~~~

Every unit builds its storage, clock crossings, queues and shared arithmetic from one library of
modules in ``rtl/common``. The file list ``rtl/common/common.f`` names them after the package, and
``rtl/macros/macros.f`` adds the simulation models of the ASAP7 memory macros. All modules use the
active-low asynchronous reset ``rst_ni`` and reset their control state only. Data registers and
memories start undefined.

Storage
^^^^^^^

``eu_ram_sp`` has one port and ``eu_ram_1r1w`` one read and one write port on the same clock. Both
take the parameters ``Depth`` and ``Width`` and return read data one cycle after the access.

.. list-table::
   :header-rows: 1

   * - Module
     - Ports
     - Read behaviour
   * - ``eu_ram_sp``
     - ``clk_i``, ``ce_i``, ``we_i``, ``addr_i``, ``wdata_i``, ``rdata_o``
     - every access with ``ce_i`` high reads, so a write returns the old word at its address
   * - ``eu_ram_1r1w``
     - ``clk_i``, ``we_i``, ``waddr_i``, ``wdata_i``, ``re_i``, ``raddr_i``, ``rdata_o``
     - a read of the address written in the same cycle returns the old word

``rdata_o`` holds its value while ``ce_i`` (or ``re_i``) is low. An array of at most 1,024 bits
is built from flops unless ``UseMacro`` is set, because a flop bit with its write enable and read
multiplexer takes several times the area of a register file bit. A larger array is tiled from
macros in width and depth, and the tile that serves a read is registered for the output
multiplexer. At elaboration the wrapper takes, among the macro shapes whose total footprint
(with a 2 um halo around each macro) lies within 10% of the smallest, the one with the fewest
tiles, and the smaller footprint on a tie. Every tile adds a read multiplexer input and a halo,
so a few percent of area buys far fewer macros. An array of 4,160 by 18 bits, for example,
takes 17 tiles of 256x32 (5% above the smallest footprint) instead of 65 of 64x20. Shapes of
fewer than 4,096 bits are never taken, because the floorplan takes no smaller macro, so an
array of 33 by 32 bits fills part of one 128x64 macro.
An address at or past ``Depth`` must not be used.

- One-port arrays use the fakeram macros 2048x39, 256x256, 256x32, 256x34, 128x64 and 64x256
  (``fakeram7_``) and 256x128, 256x64 and 512x8 (``fakeram_``). An 8,192 by 36 FFT bank, for
  example, becomes four 2048x39 macros.
- Arrays with one read and one write port use the fakeregfile macros 128x64 and 64x64,
  which have separate read and write ports, so both ports are available in every cycle.

The macro models write the whole word (the regfile write mask is tied high) and return the old
word on a read of the address being written. The PDK's own Verilog of the 128x64 and 64x64
regfiles has one-port pins, so we model them from their LEF and Liberty pins (``raddr_in``,
``ren_in``, ``rdata_out``, ``waddr_in``, ``wen_in``, ``wdata_in``, ``wmask_in``, ``rclk``,
``wclk``).

``eu_tbl_merge`` merges host table writes of one lane into the wide words of one-port RAMs by
read-modify-write, for the detector's reference banks and the resampler's prototype banks. It keeps
the word it last wrote, so a write into another lane of that word goes to the RAM at once, and a
write into any other word first reads it and writes the merged word in the next cycle. Its port
takes precedence over every other client of the chosen RAM. The parameters are ``Rams``,
``Lanes``, ``LaneWidth`` and ``RowWidth``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``write_i``, ``write_ram_i``, ``write_row_i``, ``write_lane_i``, ``write_data_i``
     - in
     - one lane written by the host
   * - ``ram_rdata_i``
     - in
     - read data of every RAM, one cycle after its access
   * - ``port_en_o``, ``port_we_o``, ``port_ram_o``, ``port_row_o``
     - out
     - access of the merge port
   * - ``port_wdata_o``
     - out
     - merged word to write

Writes into three different words in consecutive cycles cannot be taken, and an assertion flags
them.

Queues and handshakes
^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Module
     - Behaviour
   * - ``eu_fifo``
     - First-word fall-through, ``Width`` and ``Depth`` of any size. A word is visible on
       ``data_o`` in the cycle after its push. ``count_o`` counts the stored words, and a push
       while ``full_o`` or a pop while ``empty_o`` is ignored. ``flush_i`` empties the FIFO.
       Above 4,096 bits, or with ``UseRam`` set, the words are held in ``eu_ram_1r1w`` behind a
       two-entry output stage with the same timing. The combiner sets ``UseRam`` for its LLR and
       snapshot queues.
   * - ``eu_async_fifo``
     - Dual-clock FIFO with Gray-coded pointers, ``Depth`` a power of two of at least 4, at most
       4,096 bits. A pushed word reaches ``empty_o`` in the read domain after two or three read
       clocks.
   * - ``eu_skid``
     - Two-entry valid/ready buffer with registered ``ready_o`` and data, one transfer per cycle.
   * - ``eu_rr_arb``
     - Combinational one-hot grant for ``N`` requesters. ``advance_i`` with a grant moves the
       lowest priority to the granted requester.
   * - ``eu_sync``, ``eu_rst_sync``
     - Flop chains of ``Stages`` (default 2) for one bit, and for a reset that is asserted
       asynchronously and released on the ``Stages``-th clock edge. ``eu_sync`` needs two stages.
       ``eu_rst_sync`` with one stage is used only behind another synchronizer, as in every unit.

Either reset of ``eu_async_fifo`` flushes both of its sides, and each side leaves reset only after
both resets are released. The write side carries the AND of the two resets through a reset
synchronizer. The read side catches a write reset of any length in one flop and takes it into
``rclk_i`` with two more (``rrst_no``), so its flops and ``empty_o`` change only on ``rclk_i``
edges. The write pointer crosses in three flops, one more than that reset, so the read side is in
reset before the pointer's jump to zero reaches it. A short write reset must reach the read side
before the write side pushes again, which holds when two write clock periods span three read
clock periods, as the bit clock and the core clock do. While a side is held,
``full_o`` or ``empty_o`` is high and no transfer is accepted. A write-side reset therefore also
discards words that the read side has not yet taken.

Arithmetic
^^^^^^^^^^

Every pipelined module takes one operation per cycle with ``valid_i`` and returns it with
``valid_o`` after a fixed latency, which is the localparam ``Latency`` of the module. An optional
type parameter ``tag_t`` carries data alongside (``tag_i`` to ``tag_o``). There is no
backpressure.

.. list-table::
   :header-rows: 1

   * - Module
     - Latency (cycles)
     - Function
   * - ``eu_div``
     - ``QuoWidth`` + 1 from ``start_i`` to ``done_o``
     - restoring unsigned division, one quotient bit per cycle
   * - ``eu_cordic``
     - ``Stages`` + 3 (23 at the default ``Width`` of 18)
     - ``(x_o, y_o) = (x_i + j y_i) exp(+j 2 pi phase_i)``
   * - ``eu_recip``
     - 6
     - ``1/x_i = mant_o * 2^-shift_o``
   * - ``eu_fp_add``
     - 6
     - ``a_i + b_i``, or ``a_i - b_i`` with ``sub_i`` high
   * - ``eu_fp_mul``
     - 4
     - ``a_i * b_i``
   * - ``eu_fp_rsqrt``
     - 15
     - ``1/sqrt(\|x_i\|)``

``eu_div`` computes the ``QuoWidth`` low bits of the quotient and the remainder. ``busy_o`` is
high from the cycle after ``start_i`` until ``done_o``, and ``start_i`` must stay low meanwhile.
A zero divisor sets ``div_zero_o`` and, like a quotient that does not fit in ``QuoWidth`` bits,
gives a quotient of all ones and an undefined remainder.

``eu_cordic`` takes ``phase_i`` in cycles as an unsigned 0.32 number. The nearest quarter turn is
removed exactly before the micro-rotations, and the CORDIC gain is removed by a registered
multiplier, so the output has the scale of the input. Each rail is rounded and saturates to the
``Width`` range, which a full-scale input can reach at angles off the axes.

With ``Lanes`` above 1 (default 1), ``x_i``, ``y_i``, ``x_o`` and ``y_o`` hold one sample per lane,
and every lane is rotated by the same ``phase_i``. The lanes share the angle path, the quadrant
decode and the valid and tag pipeline, and each lane gives the result of a one-lane instance bit
for bit.

``eu_recip`` normalizes a nonzero ``Width``-bit input, takes a 256-entry seed and makes one
Newton step. ``mant_o`` has ``MantWidth`` bits (default 20) with its top bit set. An input of
zero gives ``mant_o`` all ones and ``shift_o`` zero.

The floating-point modules use ``eu_float_t`` (sign, 8-bit exponent biased by 127, 23-bit
fraction) with these rules:

- An input with exponent 0 is zero, whatever its fraction.
- Results are rounded to nearest even. A rounded result below the smallest normal number becomes
  zero with its sign.
- A result above the largest finite value saturates to it (exponent 254, fraction all ones).
  Exponent 255 is never produced, and an input that has it is read as an ordinary number.
- The sum of two zeros is negative only if both are negative, and an exact cancellation gives
  positive zero.
- ``eu_fp_rsqrt`` ignores the sign of its input, and a zero input gives the largest finite
  value.

The mantissa product of ``eu_fp_mul`` is made by ``eu_umul`` from partial products of
``ChunkWidth`` multiplier bits (12 by default) and their sum, with the same latency for any
width. A width of 24 forms the product whole, which is smaller where the cycle allows it.

Measured accuracy
^^^^^^^^^^^^^^^^^

The bounds below are checked in every run of the named unit test against an independent model.

.. list-table::
   :header-rows: 1

   * - Module
     - Bound
     - Measured
     - Test
   * - ``eu_cordic`` (``Width`` 18, 20 stages)
     - 1.5 LSB per rail
     - 1.09 LSB worst, 0.29 LSB rms, 60,000 vectors
     - ``common_cordic``
   * - ``eu_cordic`` (``Width`` 12, 14 stages)
     - 1.5 LSB per rail
     - 0.99 LSB worst, 60,000 vectors
     - ``common_cordic``
   * - ``eu_cordic`` (``Width`` 16, 18 stages, four lanes)
     - 1.5 LSB per rail
     - 1.07 LSB worst, 0.27 LSB rms, 60,000 vectors of four samples
     - ``common_cordic``
   * - ``eu_recip`` (``Width`` 32, ``MantWidth`` 20)
     - relative error 2^-17
     - 4.64e-6 (2^-17.7), every input below 65,536 and 84,464 edge and random ones
     - ``common_recip``
   * - ``eu_fp_add``
     - bit exact
     - 80,000 sums and differences, no mismatch
     - ``common_fp_add``
   * - ``eu_fp_mul``
     - bit exact
     - 80,000 products, no mismatch
     - ``common_fp_mul``
   * - ``eu_fp_rsqrt``
     - 1 ulp
     - 0.516 ulp worst over 80,000 inputs
     - ``common_fp_rsqrt``

The CORDIC test compares with double-precision rotation in the testbench, with the reference
clipped to the output range. The reciprocal test checks ``mant_o * 2^-shift_o * x - 1`` in double
precision. The floating-point tests compare with a Python model that rounds the double-precision
result to 24 bits and applies the rules above.
