Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and got only the requirements and the plan. They worked concrete cases through it and reported only faults they could show. A second review of the plan, done the same way, added six cases. A third review, of the revised plan, worked cases through the Doppler refinement pass and the two-channel OMP schedule and added five more, numbered on from the first review. A fourth review read the plan's rules for area, layout and CI and the widened claim rule, and added four. A fifth review read the rules of the capture stop, which now takes effect at the first discarded ADC frame, and the exact claim end, and added twelve. Each row below gives the failing case, its severity, the fix in the design or the reason for none, and the test or run that covers it. "Not yet covered" means that no test exists yet, and the row is also in the known-issues list of the README.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - Radix-4 at four points a cycle keeps two buffers of one-port banks busy with compute, so load and unload cannot overlap and an 8,192-point transform costs at least 2.25 N.
     - high
     - Three buffers of four one-port banks. Two ping-pong between passes, the third unloads one transform and loads the next. Budget 1.75 N + 100 cycles back to back.
     - fft_cycles (N = 128, 1,024 and 8,192 against 1.75 N + 100)
   * - 2
     - Dp = 2 with O = 4 at N = 256, P = 128, S = 32 needed 102% of the block's air time before the resampler and combiner.
     - high
     - Rule O <= Dp, so the OMP IFFT has at most N points, one IFFT per iteration and the residual summed at the pilots.
     - regs_rules (O > Dp refused); omp_cycles (OMP share, 0.304 M against 0.31 M); lat_n256 (the top-level run at N = 256, Dp = 2, S = 32 with 8 channels, 0.28 of the air time)
   * - 3
     - OMP's arrays held 2,048 pilots while N = 8,192, Dp = 2 allowed 4,096. The prototype RAM held 64 phases, not the 65 that interpolation needs.
     - medium
     - Rule P <= 2,048 checked at commit. Prototype RAM of 65 phases of 64 taps.
     - regs_rules (P = 4,096 refused), rs_poly (last phase)
   * - 4
     - B = 4 kHz, OSR 2, 0.5 s packets: a parabola through three samples of \|c\|^2 is biased by up to 0.07 sample, and a third of noise-free trials miss the Doppler target.
     - high
     - Complex correlation kept for ±4 samples, evaluated at 1/16-sample offsets by an 8-tap interpolator, parabola on that grid, 8 fractional bits.
     - det_chirp and det_pn (fine timing against the model), doppler_trials (coarse estimate at B = 4 kHz, OSR 2, 0.5 s, 5 dB), doppler_refine (the target with the refinement pass)
   * - 5
     - A 4 s packet followed at once by a 0.1 s packet: jobs run one at a time, so the short packet's last LLR lands about 2 s after its postamble. A burst of short packets overflowed the queue with no outcome defined.
     - high
     - None in this release for the latency, because interleaving jobs is the later two-packet work. A packet that closes with the queue full is dropped, counted and reported, and its claim released.
     - seq_queue (queue full); lat_long_short (a short packet queued behind a four-block one, 1.15 M cycles against 0.83 M of air time, listed as a known issue)
   * - 6
     - N = 1,024, Dp = 4 with band-edge nulls: a quarter of the comb fell on nulls, so OMP never reached its stop threshold.
     - high
     - Pilots are a contiguous comb of P entries from a signed k0, inside the used band. The IFFT has O N / Dp points with the pilots zero-padded.
     - regs_rules (comb limits), omp_behav (band-edge nulls); e2e_qpsk uses edge nulls
   * - 7
     - a = +1%, fc = 140 kHz, B = 4 kHz, N = 8,192: the carrier step left 28 subcarriers uncorrected, and M in 1/16 samples was divided by L_nom in samples.
     - high
     - Carrier step from the ratio with a second division, applied at the input rate as -(a/(1 + a)) fc/fb, equal to -a fc/B at the output rate. M and L_nom in the same unit. CFO grid spaced at most 1/2 subcarrier, golden-section refinement of at most 12 evaluations.
     - seq_doppler (steps against exact fractions at a = -1%, 0, +1%), rs_doppler (rotation ahead of the filter); top-level runs at -1%, 0 and +1% are not yet covered
   * - 8
     - A core reset after 6 of 16 W beats: a memory that did not see it takes the next burst's beats as the rest of the old one.
     - medium
     - The core reset is the ARESETn of the AXI port, so the interconnect and memory reset with it, and the specification says so. The testbench memory resets with the core.
     - axi_mgr and dma_reset (reset with bursts in flight, then traffic from the first cycle); reset_core at the top level
   * - 9
     - Back-to-back packets with references of 1,024 then 4,096 samples: one running energy subtracted samples it never added, so the threshold sat 6 dB low.
     - high
     - A wrapping cumulative energy beside each history entry, differenced over each reference's own length.
     - det_mode
   * - 10
     - N = 1,024, Dp = 4, Lg = 256: the atom at delay 256 aliases onto delay 0 on the comb.
     - medium
     - Rule Lg < N / Dp at commit.
     - regs_rules (Lg = N/Dp refused); omp_behav places a path at delay Lg; guard_edge (top-level paths at both edges of the guard, both edge atoms found)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - fc = 140 kHz, B = 4 kHz, \|a\| = 1%: the band arrives shifted by 1,400 Hz and the resampler's low-pass cuts 35% of the subcarriers before eu_cfo could rotate them back.
     - high
     - The resampler rotates the ring samples by the carrier Doppler at the input-rate step ahead of its filter, and eu_cfo is left with the residual CFO. The carrier rule at commit requires 0.99 fc - B/2 > 0 and 1.01 fc + B/2 < 0.45 fs, so the DDC passband covers B/2 + 0.01 fc.
     - rs_doppler (a band shifted by a fc survives the filter), regs_rules (carrier edges)
   * - 2
     - fc = 140 kHz, B = 4 kHz, a = 1%, 512-sample preamble: a pseudo-noise reference loses its peak, and a sweep's peak moves by about 90 samples at rate B, so every block window is off by more than the guard.
     - high
     - Modes with large carrier Doppler use sweeps for both references. A host-set sweep_delay (peak shift per unit scale) corrects t_pre and t_post by sweep_delay a before the resampler start is computed.
     - seq_doppler (correction arithmetic); a top-level run with a biased sweep is not yet covered
   * - 3
     - Two equal-power paths 2 ms apart fading independently: the preamble and postamble maxima fall on different paths, and a = 4e-3 is reported for a true scale of 0.
     - high
     - The detector stores the preamble's \|c\|^2 profile from the first crossing, finds the lag that best aligns the postamble's profile with it, and refines the postamble peak of that same path.
     - det_paths; doppler_trials reports the two-path trials separately
   * - 4
     - The resampler's scratch W data waits on its own ring reads, eu_dma's LLR write waits behind it in W order, the combiner stalls and holds R, and the resampler's ring data sits behind that R beat: a deadlock.
     - high
     - A rule of the internal memory port: a write burst is requested only when all its beats are buffered, and a read only when there is room for all its beats, with R and B always accepted. The AXI manager and the memory-port model assert it.
     - axi_mgr (ten rule-abiding clients under backpressure), the port assertions in every unit test that uses the memory-port model
   * - 5
     - The same waveform loaded as preamble and postamble: each postamble opens a false packet that blanks the next preamble, and every packet after the first is lost.
     - high
     - When both references peak at one position inside a postamble window, only the larger normalized peak is kept, a tie goes to the postamble, and no packet is opened from it.
     - det_equal
   * - 6
     - Ring grown from k = 17 to 18 while a job is queued: the writer computes new slots and overwrites the job's claimed frames, and the job completes with good status and wrong LLRs.
     - high
     - A change of ring base or size is refused with RING_BUSY while capture is enabled or any claim is held, and a pending ring change is dropped if a claim appears before it applies.
     - regs_rules

Review of the Doppler refinement pass and two-channel OMP
---------------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 11
     - fc = 140 kHz, B = 4 kHz, a = +1%: the refinement as first planned removed the carrier Doppler after the resampler's filter, which cuts 35% of the shifted sweep, and 2,870 of 8,192 subcarriers in the block pass.
     - high
     - The resampler turns the ring samples by the carrier Doppler ahead of its filter in both passes, and a span request carries the job's carrier step and its own rotation origin. The capture passband rule covers B/2 + 0.01 fc.
     - rs_span, rs_span_scratch and dr_resampled (span mode, rotation ahead of the filter against the model), rs_doppler (block pass); doppler_refine and doppler_trials (the pass at fc/B = 35 and a = ±1% in RTL); dop_scale (top level at fc/B = 35, a = -1%, 0, +1%; seeds 1 and 2 miss one OMP pair and are listed)
   * - 12
     - B = 96 kHz, N = 1,024, Lg = 256, a surface path 192 samples after the direct path and the direct path faded at the postamble: the coarse peaks sit on different paths, and a refinement window of ±64 samples shares no path between the two ends, so a stays 2e-3 off. The cost estimate also counted only the resampler's cycles.
     - high
     - The pass has its own window W_r, which a commit rule holds at or above OSR·Lg plus the coarse peak error. The hydrophone-summed profiles are aligned as amplitudes over the whole window, and per-channel complex values are needed only at the chosen lags. The profiles are correlated by transforms on the FFT engine, whose cost does not grow with W_r, and the pass's cycles are counted in the latency of the first block.
     - regs_refine and regs_rules (W_r commit rule), dr_basic (alignment on one path, seed 4 being a case where powers would take the wrong path), dr_cycles (cost of the pass), faded_direct (top level, B = 96 kHz, N = 1,024, Lg = 256, direct path faded at the postamble), refine_latency (latency with the pass at the real bit clock) and refine_worst (largest window and references, make top-refine-worst)
   * - 13
     - T = 64, W_r = 64, a = +1%, job waiting for a descriptor: the claim starts at t_pre - 32 while the refinement reads from t_pre - 97, and the writer overwrites the frames in between before the pass reads them.
     - high
     - With the pass enabled, the claim starts at t_pre less the filter margin, W_r with room for the coarse scale, the largest sweep-bias correction and half the prototype, rounded down to a burst, and a queued job keeps it until it starts. The claim end covers the postamble span, so the pass never waits for the writer.
     - seq_refine_claims (the claim covers the widened spans of open and queued packets, including the postamble span), held_wrap (top level: a job held without a descriptor while the ring wraps onto its claim, refined scale and LLRs checked)
   * - 14
     - The Doppler trials injected baseband into the detector only, so they measured the coarse estimate (50% within 2e-5 at 5 dB) and never the refined one.
     - high
     - The trials run on the detector, ring writer, memory model, eu_job_seq, resampler and eu_dop_refine, with baseband injected at the capture output.
     - doppler_trials (the test plan's trials on that path in RTL, six in CI), doppler_refine and make doppler-refine (the longer runs); make doppler (the same method in the floating-point model); doppler_coarse keeps measuring the coarse estimate alone
   * - 15
     - N = 4,096, Dp = 2, P = 2,048: a second OMP channel in flight needs another 147 kbit of y and r and 26 kbit of R, and the refinement profiles about 70 kbit, so the planned 1.9 Mbit of RAM was 15% short.
     - medium
     - RAM budget raised to about 2.2 Mbit, with the new arrays in the macro list.
     - elaboration for synthesis: the second OMP channel takes 18 macros and 212,992 bits, above the estimate because R is kept as a full 32 by 32 square, and eu_dop_refine holds 152 kbit, above the estimate because its profiles are sized for W_r up to 1,024 (case 12 needs more than 512); make synth of the whole block by parts gave 354 macros on the previous release's RTL

Fourth review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 16
     - A layout of every full-size unit cannot finish here. eu_omp alone is about 467 k cells, which at about 0.3 GB per thousand cells needs some 90 GB and days of routing, and ten of the thirteen units are above 60 k cells.
     - high
     - The full-size block is synthesized and timed. eu_ring_wr, eu_axi_mgr and eu_regs are laid out at full size, and the block is laid out at a reduced size that changes only the configuration struct, every unit at most about 40 k cells, hardened unit by unit and assembled from their abstracts. The reduced netlist passes one top-level test and leaves reset from X in Icarus.
     - Partly covered. The README's layout table (``make pnr``): eu_ring_wr, eu_axi_mgr and eu_regs pass at full size on this release's RTL, eu_regs after its APB response was registered and eu_ring_wr once hold was repaired to 20 ps of slack. ``make synth`` synthesized and timed the full-size block (1,564,132 cells, +823.0 ps with the reset trees cut). The reduced configuration (``CFG_SIZE=reduced``) builds, but ten units stay above 40 k cells in it, because the lanes are not yet set by the struct, so no reduced unit was hardened and the block was not assembled. ``dv/gate/run.py``: the routed eu_ring_wr, eu_axi_mgr and eu_regs of this release leave reset from X in Icarus, and ``e2e_reduced`` with synthesized unit netlists in the block matched the RTL run in the previous release. The reduced block's netlist was not simulated.
   * - 17
     - A budget of 1.2 M cells from 1.98 M is not reachable with today's lanes. Removing the CORDIC copies and the flop-held arrays leaves about 1.5 to 1.6 M cells, and halving OMP's lanes to go further takes the N 256, Dp 2, S 32 mode from 58% to 73% of its air time.
     - medium
     - The budget is 1.6 M cells and 80 macros, with each unit's lanes still sized by the budget table.
     - The synthesis table of the README, from ``make synth`` on this release's final RTL: 1,568,429 cells and 78 macros in the linked netlist, so both budgets are met, with no negative setup slack at 333 MHz once the reset trees are cut (+823.0 ps). The detector, OMP, refinement, resampler, CFO, register, DMA and combiner memories are packed, and no macro is under 4 kbit.
   * - 18
     - Moving coverage and mutants out of CI lets a landing drop coverage below 90% or leave a mutant alive and still pass. A suite of 30 minutes on eight cores is 240 core-minutes, which is over two hours on two cores.
     - medium
     - CI keeps lint, test, elab, coverage, formal and mutants within 160 core-minutes. The tests run once with coverage on, each mutant runs against its own unit's test on a build that shares the test's compiled parts, and the long seeds and benches run in ``make regress``.
     - The CI runs with eight and two jobs in the README and in the verification plan (CI budget): 71.2 core-minutes and 38.0 minutes on two cores, 86.3 core-minutes and 27.4 minutes on eight with a layout run and a model sweep beside it, the tests' share taken from ``dv/run_tests.py``'s count of processor seconds for every build and simulation. ``make regress`` runs the long seeds and benches (144 passed, 3 failed in this release, see the verification plan, Regression).
   * - 19
     - W_r at its commit minimum and the chosen path at lag -W_r. Fine timing reads four lags further, about five frames before a claim rounded down to a burst, so in about five alignments of eight a writer pressed against the claim overwrites them with no OVERRUN status. A down-sweep's bias reaches furthest back at the most negative scale.
     - medium
     - The claim covers the window and the four fine-timing lags at the largest scale that the postamble window and its margin allow, and the sweep-bias term by its magnitude at the end of the range that reaches further back. The WINDOW commit rule bounds the margin, and the postamble span's far end is widened the same way.
     - seq_claim_edge (the claim against the specification's formula with the peak at both window edges, up-sweep and down-sweep), regs_rules (WINDOW rule at and one past its bound), claim_edge_up and claim_edge_down (top level, ring pressed against the claim), and the memory model's frame tags, which check every ring read of every top-level test

Fifth review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 20
     - A packet opens after a stop, for example at floor(t_pre) = G + 40 after a resume. Its preamble span reads back to about G - 87, and frames G to G + 15 still hold pre-stop samples in the FIR history. With the HFM references of the specification the sweep correction can also move t_pre well below the detector's time. The job completes OK across the gap.
     - high
     - A packet that opens after a stop keeps G of the last stop, and its record gets CAPTURE_GAP when its claim_end is beyond G and its first read lies below G + 22 (16 frames of FIR history, 2 of CIC and 4 of clock-crossing FIFO). The first read comes from the estimator's span start and rs_start.
     - seq_capture_drain (first read one below and at G + 22, claim ends at G and one above, opened in the cycle of a gap)
   * - 21
     - A capture gap comes while a job runs its pass and waits on the postamble span. The held-frame rule applies only to CAPTURE_EN stops, so the running job would read across the gap.
     - high
     - At every stop the queue marks the head that runs its pass, as well as every queued job, when claim_end is beyond G.
     - seq_capture_drain (capture gap while a pass reads ahead), capture_gap_span seed 1
   * - 22
     - REFINE off, a packet closing at a stop whose record is computed across a quick resume. A resume rule that covered closing slots would drop a packet whose frames are all written.
     - medium
     - The resume rule marks only packets whose postamble has not been found. A closing packet is judged at its close against G.
     - seq_capture_drain, capture_resume_close seeds 1 and 2
   * - 23
     - A job whose reads end in the held burst [E, G) is marked while capture is off, although the burst is written once capture resumes, so the outcome depends on the host's timing.
     - medium
     - The held-frame rule marks only the head job, so a job behind it that reaches the head after a resume is decoded. A head job that needs held frames while capture is off is marked, because it would otherwise block the queue. The rest of the case is listed in the README.
     - seq_capture_drain (second job reaching the head after and before the resume)
   * - 24
     - CTRL.CAPTURE_EN is cleared and the bit clock stops or the TDM reset is held within the same ADC frame. No frame is discarded, so no stop happens, and a head job that needs frames of the burst being filled waits for ever.
     - medium
     - A capture gap while capture is off starts the held-frame rule with its G. The interface specification asks for one ADC frame of bit clock after the clear, and the README lists the case.
     - seq_capture_drain (gap while capture is off)
   * - 25
     - The resume comes in the cycle of the skip, so the held-frame rule would start after capture is already on and hold through the next on period.
     - medium
     - The held-frame rule is a level, a stop since capture_off_i rose and capture_off_i high. A skip in the resume cycle counts as a stop before the resume.
     - seq_capture_drain (skip in the last off cycle and in the resume cycle)
   * - 26
     - The mark latency of 135 cycles after the CTRL write no longer holds, because the stop waits for the next ADC frame.
     - low
     - The specification gives the mark two cycles after the skip, ``job_abort_o`` a cycle later, and the skip one cycle after the first discarded frame.
     - seq_capture_drain (mark and abort cycles)
   * - 27
     - A stop in the cycle of a DetPreamble or of a push is missed by a judgement that reads registers of the cycle before.
     - low
     - A stop in the cycle of a preamble event counts as before it, and a stop in the cycle of a push judges the pushed record.
     - seq_capture_drain (gaps in the cycle of a DetPreamble and of a push, and one before)
   * - 28
     - With a large sweep delay, a refinement that moves the blocks by a residual scale can give a refined block end past the postamble span that the pass has read, so a job whose pass has answered would wait on uncommitted frames and could read across a stop.
     - low
     - A recomputed claim_end beyond the coarse one is treated as RefineNoPeak, so a job whose pass has answered reads only committed frames.
     - seq_refine_claims (refined end one past and exactly at the coarse claim end)
   * - 29
     - REFINE on with the preamble span below frame 0: the pass is skipped, but claim_end would still hold the postamble span, so a drop or a stop past the block reads marks a job that reads none of it.
     - low
     - A job whose pass is skipped has claim_end at the block reads' end.
     - seq_refine (skipped jobs), seq_capture_drain (skipped span after a stop)
   * - 30
     - A preamble far longer than the interval (L_pre 4,096, L_nom 296) makes the preamble span end past claim_end, which covers only the blocks and the postamble span.
     - low
     - None in this release. The commit rules accept such a packet, whose postamble starts inside its preamble. The README lists it.
     - not yet covered
   * - 31
     - The interface text said that a packet still open when CAPTURE_EN is set again completes with CAPTURE_GAP, also after a quick resume with no frame discarded.
     - low
     - The interface specification defines the stop as the first discarded frame and applies the rule to a resume after a stop.
     - capture_resume_close seed 3, capture_stop_written seed 5
