Eutin-UAM receiver interface
============================

The receiver has two clock domains, four TDM data lines, an APB4 register port, an AXI4 manager port and one interrupt. Everything the host sees is given here: the pins, the registers and tables, the memory formats it reads and writes, and the outcome wherever two requests meet on one address or resource. The behaviour behind them is in the specification.

Ports
-----

Every port except the TDM lines is synchronous to ``clk_i``. The APB and AXI ports are the request and response structs of ``eu_pkg`` (``eu_apb_req_t``, ``eu_apb_rsp_t``, ``eu_axi_req_t``, ``eu_axi_rsp_t``), whose fields carry the AMBA signal names.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - description
   * - ``clk_i``
     - in
     - 1
     - core clock, 333 MHz
   * - ``rst_ni``
     - in
     - 1
     - core reset, active low, asynchronous assertion. It is also PRESETn and ARESETn.
   * - ``tdm_bclk_i``
     - in
     - 1
     - TDM bit clock, 24.576 MHz nominal, asynchronous to ``clk_i``
   * - ``tdm_rst_ni``
     - in
     - 1
     - bit-clock domain reset, active low
   * - ``tdm_fsync_i``
     - in
     - 1
     - TDM frame sync
   * - ``tdm_data_i``
     - in
     - 4
     - TDM data lines, two channels each
   * - ``apb_req_i``
     - in
     - struct
     - PSEL, PENABLE, PWRITE, PADDR (12 bits), PWDATA (32 bits), PSTRB, PPROT
   * - ``apb_rsp_o``
     - out
     - struct
     - PREADY, PRDATA (32 bits), PSLVERR
   * - ``axi_req_o``
     - out
     - struct
     - AW, W, AR channels with valid, and BREADY, RREADY. ID 4 bits, address 40 bits, data 128 bits.
   * - ``axi_rsp_i``
     - in
     - struct
     - AWREADY, WREADY, ARREADY, and the B and R channels with valid
   * - ``irq_o``
     - out
     - 1
     - level interrupt, high while any enabled IRQ_STATUS bit is set

Resets
------

- While ``rst_ni`` is low, PREADY stays low and no AXI valid is raised, so no port accepts or starts a transfer. The release of ``rst_ni`` passes a two-flop synchronizer and one more flop in every unit, so the block leaves reset on the third rising edge of ``clk_i`` after it, with every unit on the same edge. An APB setup phase may start in the first cycle after ``rst_ni`` rises, and a transfer started before the block is out of reset completes with wait states (three extra cycles at most).
- The memory and interconnect behind the AXI port must reset with ``rst_ni``. A burst cut off by the reset is not resumed, and its remaining W beats are never sent.
- A core reset returns every register to its reset value, empties the job queue and the descriptor state, and resets the frame index to 0.
- ``tdm_rst_ni`` alone resets the deserializer and the FIFO on both sides. The core keeps running, counts one capture gap, and every open packet and every job that reads frames from both sides of the gap completes with CAPTURE_GAP.

AXI transactions
----------------

Every transaction is an INCR burst of 1 to 16 beats of 16 bytes (AxSIZE 4) that never crosses a 4 KB boundary. AxCACHE is 0011 (normal non-cacheable bufferable), and AxLOCK, AxPROT and AxQOS are zero. Each internal client has its own AXI ID, so responses may return out of order across IDs as AXI allows. Read data is always accepted (RREADY high), and a write burst's W beats follow its AW without waiting on any other transaction.

Scratch layout
--------------

Each job's descriptor gives a scratch area. With N subcarriers, guard Lg and P pilots, and every size rounded up to a multiple of 256 bytes, the area holds, in this order and each twice (slot 0, then slot 1) for each of the eight channels:

.. list-table::
   :header-rows: 1

   * - array
     - entries per channel
     - stride
   * - block info
     - 16 beats per slot, one per channel for eu_cfo and one for eu_omp
     - 256 bytes per slot
   * - resampled block
     - N + Lg samples
     - S_rs = round256(4 (N + Lg))
   * - Y
     - N bins
     - S_y = round256(4 N)
   * - pilot array
     - P pilots
     - S_p = round256(4 P)
   * - H
     - N bins
     - S_y

The offset of array X for slot s and channel c is its region start plus the stride times (8 s + c). The regions start at 512 (resampled), 512 + 16 S_rs (Y), 512 + 16 (S_rs + S_y) (pilots) and 512 + 16 (S_rs + S_y + S_p) (H), and the whole area is 512 + 16 (S_rs + 2 S_y + S_p) bytes. A complex sample is 32 bits with I in bits 15:0 and Q in bits 31:16. The scratch area is the block's own working memory while the job runs, and the host must not touch it until the completion is written.

When the mode enables the refinement pass, the pass uses the same area before the first block, overlapping the block arrays. With W the refinement window, L_max the longer of the two reference lengths and Nf = 2^ceil(log2(L + 2 W)) for the longer reference, it holds the span of each of the eight channels, L + 2 W samples in steps of S_span = round256(4 (L_max + 2 W)), channel c at 512 + c S_span, and then the reference spectrum of Nf samples at 512 + 8 S_span. Such a mode needs max(512 + 16 (S_rs + 2 S_y + S_p), 512 + 8 S_span + 4 Nf) bytes. A descriptor's ``scratch_size`` is not checked by the block, so a smaller area is overwritten past its end.

TDM interface
-------------

Each of the four data lines carries two 32-bit slots per frame, so a frame is 64 bit clocks long.
Data and frame sync are sampled on the rising edge of ``tdm_bclk_i`` and sent MSB first.
The bit clock may stop between any two edges. The deserializer then waits, and a frame that
continues after the stop is kept.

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
~~~~~~~

The deserializer locks on the first frame sync after reset. Once locked it expects the next sync
exactly 64 bit clocks after the previous one.

- A sync at any other bit position is an early sync. The partial frame is dropped and the
  deserializer restarts the frame at that sync.
- A missing sync at bit 64 is a late sync. The deserializer unlocks and waits for the next sync.
  The frame before it was complete and is kept.

Each early or late sync gives one ``health_o.frame_err`` pulse and one capture gap. A line that
falls silent therefore reports exactly one late sync.

Resets
~~~~~~

The deserializer, the FIFO and the event crossings leave reset only when both ``tdm_rst_ni`` and
the core reset are released. The core reset counts as released at the block's own release, the
third rising edge of ``clk_i`` after ``rst_ni`` rises. The bit-clock side is released through a
two-flop reset synchronizer, so the first frame sync that is taken is the one sampled on the third
rising edge of ``tdm_bclk_i`` after the later of the two releases. The core side of the FIFO and
the event crossings see ``tdm_rst_ni`` only on ``clk_i`` edges. They enter reset on the second
rising edge of ``clk_i`` after ``tdm_rst_ni`` falls and leave it on the third rising edge of
``clk_i`` after the later of the two releases.

- A TDM reset alone flushes the FIFO, drops the frame in progress and any frame not yet read by the
  DDC, and gives one capture gap when the core sees the reset. The DDC keeps its state and its frame
  index.
- A core reset alone resets the DDC, the health monitor, the gap counter and the frame index to 0.
  The deserializer is reset with it and writes again from the first frame sync after release. A
  core reset is not counted as a gap.

Capture events
~~~~~~~~~~~~~~

``health_o.gap`` pulses for one core cycle for each framing error, each frame lost to a full FIFO
and each TDM reset, and ``gap_count_o`` counts the pulses from the last core reset. Events that
fall in the same core cycle give one pulse. The events cross from the bit clock as toggles, so the
counts are exact only while the core clock is at least twice the bit clock.

Registers
---------

The host configures the receiver through ``eu_regs``, an APB4 completer with a 12-bit byte address
and 32-bit data. Configuration is written into a shadow set, checked against the range rules when
the host writes COMMIT, and copied into the active set (``mode_o``) at a packet boundary. The block
also holds the control and status registers, the interrupt, the descriptor ring registers, the
indirect port to the table RAMs and the subcarrier map itself.

The C header ``sw/eu_uam_rx_regs.h`` and the testbench include ``dv/tb/eu_reg_map.svh`` are
generated from one table in ``scripts/regmap.py``. The RTL is written by hand and a unit test
compares it with that table.

APB transfers
~~~~~~~~~~~~~

APB shares the core clock and reset. Every transfer is word-wide and the address bits 1:0 are
ignored.

.. list-table::
   :header-rows: 1

   * - Transfer
     - Access phase
     - Notes
   * - read
     - two cycles (``PREADY`` low, then high)
     - ``PSTRB`` is ignored
   * - write
     - two cycles (``PREADY`` low, then high)
     - ``PSTRB`` masks bytes of RW registers, W1C clears and strobe bits
   * - any transfer in reset
     - never completes
     - ``PREADY`` stays low while ``rst_ni`` is low

Every transfer has exactly one wait state. The completer decides the response in the first access
cycle and drives ``PREADY``, ``PRDATA`` and ``PSLVERR`` from flops in the second, so a read returns
the register value of the first access cycle. A write takes effect in the second access cycle,
where it completes, and this fixed wait state also keeps the shadow set unchanged while the commit
checker reads it. A setup phase may start in the first cycle after reset is released and in the
cycle after a transfer completes. ``PPROT`` is ignored.

``PSLVERR`` is asserted with ``PREADY`` in these cases, and the transfer then changes nothing:

- a read or write of an address that is not in the map,
- a write to a read-only register, which includes every register of the active set,
- a TBL_DATA write that the table port refuses (see Tables).

Reads of the write-only registers (COMMIT, TBL_DATA) return zero without an error.

Register map
~~~~~~~~~~~~

Reset values of the status registers assume idle inputs. STATUS.BOUNDARY is set one cycle after
the block leaves reset, so a STATUS read that the completer decides in the first cycle out of
reset, as it does for a read started during reset, returns 0x00000000.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x45555258
     - block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - MAJOR in bits 31:16, MINOR in bits 15:0
   * - 0x008
     - CTRL
     - RW
     - 0x00000000
     - enables and strobes
   * - 0x00C
     - STATUS
     - RO
     - 0x00000020
     - commit, job and descriptor status
   * - 0x010
     - COMMIT
     - WO
     - 0x00000000
     - GO in bit 0 starts a commit
   * - 0x014
     - COMMIT_STATUS
     - RO
     - 0x00000000
     - result of the latest commit
   * - 0x018
     - IRQ_STATUS
     - W1C
     - 0x00000000
     - latched interrupt events
   * - 0x01C
     - IRQ_ENABLE
     - RW
     - 0x00000000
     - interrupt enables
   * - 0x020
     - IRQ_PENDING
     - RO
     - 0x00000000
     - IRQ_STATUS masked by IRQ_ENABLE
   * - 0x024
     - HEALTH
     - RO
     - 0x00000000
     - channel health flags
   * - 0x028
     - CAPTURE_GAPS
     - RO
     - 0x00000000
     - capture gaps since reset
   * - 0x02C
     - COMMIT_PTR_LO
     - RO
     - 0x00000000
     - committed ring pointer, bits 31:0 of the frame index
   * - 0x030
     - COMMIT_PTR_HI
     - RO
     - 0x00000000
     - committed ring pointer, bits 47:32 of the frame index
   * - 0x034
     - JOB_STATUS
     - RO
     - 0x00000000
     - running job
   * - 0x038
     - JOB_RATIO_LO
     - RO
     - 0x00000000
     - 1 + a of the running job, fraction bits 31:0
   * - 0x03C
     - JOB_RATIO_HI
     - RO
     - 0x00000000
     - 1 + a of the running job, integer bits 3:0
   * - 0x040
     - DESC_BASE_LO
     - RW
     - 0x00000000
     - descriptor ring base, address bits 31:0
   * - 0x044
     - DESC_BASE_HI
     - RW
     - 0x00000000
     - descriptor ring base, address bits 39:32 in bits 7:0
   * - 0x048
     - DESC_COUNT
     - RW
     - 0x00000000
     - descriptors in the ring, bits 15:0
   * - 0x04C
     - DESC_HEAD
     - RO
     - 0x00000000
     - next descriptor the DMA fetches, bits 15:0
   * - 0x050
     - DESC_TAIL
     - RW
     - 0x00000000
     - one past the last descriptor posted by the host, bits 15:0
   * - 0x054
     - REFINE_NO_PEAK
     - RO
     - 0x00000000
     - jobs with the refinement pass enabled that kept their coarse times (no usable peak, a refined result out of range, or a preamble span below frame 0), bits 31:0, wrapping, cleared by a core reset
   * - 0x058
     - DROP_FRAMES
     - RO
     - 0x00000000
     - baseband frames lost by the ring writer, eight for each burst it refused, found no buffer for or had answered with an error, bits 31:0, saturating at 0xFFFFFFFF, cleared by a core reset
   * - 0x05C
     - DROP_PACKETS
     - RO
     - 0x00000000
     - packets lost for want of room (closed with the job queue full, a DetDrop event, or a preamble refused because its slot was still busy), one for every lost packet, also when two are lost in the same cycle, bits 31:0, saturating at 0xFFFFFFFF, cleared by a core reset
   * - 0x060
     - TBL_SEL
     - RW
     - 0x00000000
     - table port select and index
   * - 0x064
     - TBL_DATA
     - WO
     - 0x00000000
     - table port data
   * - 0x100 to 0x168
     - shadow set
     - RW
     - see below
     - configuration written by the host
   * - 0x300 to 0x368
     - active set
     - RO
     - see below
     - the set in use, at the shadow offset plus 0x200

.. list-table:: Control and status fields
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Description
   * - CTRL
     - 0
     - CAPTURE_EN
     - capture and ring writing enabled (``capture_en_o``)
   * - CTRL
     - 1
     - DET_EN
     - detector enabled (``det_en_o``)
   * - CTRL
     - 8
     - ABORT
     - writing 1 gives one ``abort_o`` pulse, reads 0
   * - CTRL
     - 9
     - DESC_CLEAR
     - writing 1 gives one ``desc_clear_o`` pulse and clears STATUS.DESC_ERROR, reads 0
   * - STATUS
     - 0
     - COMMIT_PENDING
     - an accepted set waits for a boundary
   * - STATUS
     - 1
     - COMMIT_BUSY
     - the checker is running
   * - STATUS
     - 2
     - JOB_ACTIVE
     - a job is running
   * - STATUS
     - 3
     - DESC_ERROR
     - a descriptor fetch failed and the sequencer is halted, set by the IrqDescError event
   * - STATUS
     - 4
     - CLAIMS_HELD
     - an open packet or a job holds a ring claim
   * - STATUS
     - 5
     - BOUNDARY
     - the detector has no open packet
   * - COMMIT_STATUS
     - 2:0
     - RESULT
     - 0 none, 1 busy, 2 pending, 3 applied, 4 refused
   * - COMMIT_STATUS
     - 12:8
     - RULE
     - ``rule_e`` code of the broken rule, 0 unless refused
   * - IRQ_*
     - 10:0
     - one bit per cause
     - bit positions of ``irq_bit_e``
   * - HEALTH
     - 7:0, 15:8, 16, 17
     - DEAD, CLIP, GAP, FRAME_ERR
     - ``eu_health_t`` from the capture chain
   * - JOB_STATUS
     - 1:0, 7:4, 15:8
     - TAG, STATUS, CHAN_MASK
     - job tag, ``status_e`` and channel mask of the job record
   * - TBL_SEL
     - 2:0
     - TABLE
     - ``table_e`` code
   * - TBL_SEL
     - 4
     - BANK
     - bank written
   * - TBL_SEL
     - 29:16
     - INDEX
     - word index of the next TBL_DATA write

Clearing CAPTURE_EN makes the capture discard every ADC frame that arrives from then on, and a
frame already taken still gives its baseband frame when its FIR pass ends, at most 133 core cycles
later. Capture stops at the first frame discarded. Setting CAPTURE_EN again before that loses no
sample and affects no packet or job. A job waiting for frames of the burst being filled waits until then, so
the bit clock must keep running for at least one ADC frame after CAPTURE_EN is cleared. After a stop, the frames taken once capture resumes follow the
earlier ones with the next frame indices and a gap in time between them. While capture stays off,
the ring writer keeps the burst that it is filling until capture resumes, so the frames from the
start of that burst on are not in memory. A job that needs one of them completes with status
CAPTURE_GAP and no block, and so does a job that reads frames from both sides of the stop, also when
its packet closes while capture is off and its job is queued after capture resumes. A queued job
does so when it reaches the head, and a job whose refinement pass is running does so once its
outstanding reads have drained. Jobs whose frames are all written and lie on one side of the stop
are decoded as usual. A packet that is still open when CAPTURE_EN is set again after a stop
completes with CAPTURE_GAP, because its samples lie on both sides of the stop. While capture is off the
detector sees no samples, so an open packet keeps its claim (CLAIMS_HELD) until DET_EN is cleared, which closes it with NO_POSTAMBLE.

Shadow set
~~~~~~~~~~

Each field below maps to the ``eu_mode_t`` member of the same name. Unused bits read as zero and
ignore writes. The reset values form a legal mode (N = 1,024, Dp = 4, P = 128, k0 = -256, OSR 2,
R 1 and fc = fs/4), so a COMMIT right after reset is accepted.

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Reset
     - Fields (bits, ``eu_mode_t`` member)
   * - 0x100
     - NCO_WORD
     - 0x40000000
     - 31:0 ``nco_word``
   * - 0x104
     - CIC
     - 0x0C000001
     - 6:0 ``cic_ratio``, 12:8 ``cic_shift``, 16 ``fir_bank``, 28:24 ``health_log2``
   * - 0x108
     - CLIP_LEVEL
     - 0x007F0000
     - 23:0 ``clip_level``
   * - 0x10C
     - CLIP_LIMIT
     - 0x00000010
     - 15:0 ``clip_limit``
   * - 0x110
     - DEAD_FLOOR
     - 0x00000100
     - 31:0 ``dead_floor``
   * - 0x114
     - DET_CTRL
     - 0x004000FF
     - 7:0 ``det_mask``, 8 ``pre_bank``, 9 ``post_bank``, 27:16 ``det_hold``
   * - 0x118
     - REF_LEN
     - 0x04000400
     - 12:0 ``pre_len``, 28:16 ``post_len``
   * - 0x11C
     - DET_THETA
     - 0x00002000
     - 15:0 ``det_theta``
   * - 0x120
     - L_NOM
     - 0x00003000
     - 23:0 ``l_nom``
   * - 0x124
     - POST_MARGIN
     - 0x00000100
     - 15:0 ``post_margin``
   * - 0x128
     - SWEEP_DELAY
     - 0x00000000
     - 31:0 ``sweep_delay``
   * - 0x12C
     - BLOCK_FMT
     - 0x000000A1
     - 1:0 ``osr_log2``, 7:4 ``n_log2``, 8 ``cp_mode``, 9 ``map_bank``
   * - 0x130
     - GUARD
     - 0x00200080
     - 12:0 ``lg``, 28:16 ``lpc``
   * - 0x134
     - D0
     - 0x00000800
     - 23:0 ``d0``
   * - 0x138
     - NBLK
     - 0x00000004
     - 15:0 ``nblk``
   * - 0x13C
     - PILOT
     - 0x00021F00
     - 12:0 ``pilot_k0``, 19:16 ``pilot_dp_log2``
   * - 0x140
     - PILOT_COUNT
     - 0x00000080
     - 12:0 ``pilot_count``
   * - 0x144
     - OMP
     - 0x01000110
     - 5:0 ``s_max``, 9:8 ``omp_o_log2``, 31:16 ``omp_eta`` (unsigned 8.8, 0x0100 is 1.0)
   * - 0x148
     - CFO_GRID
     - 0x0080FE00
     - 15:0 ``cfo_start``, 31:16 ``cfo_step``
   * - 0x14C
     - CFO_CTRL
     - 0x00000809
     - 5:0 ``cfo_count``, 11:8 ``cfo_refine``
   * - 0x150
     - RESAMPLER
     - 0x00000020
     - 6:0 ``rs_taps``, 8 ``rs_bank``
   * - 0x154
     - OUTPUT
     - 0x0100FF01
     - 1:0 ``modulation``, 4 ``cir_enable``, 5 ``stats_enable``, 6 ``snap_enable``,
       15:8 ``hydro_mask``, 31:16 ``llr_gain``
   * - 0x158
     - JOB_WATCHDOG
     - 0x00000000
     - 31:0 ``job_watchdog``
   * - 0x15C
     - RING_BASE_LO
     - 0x00000000
     - 31:0 ``ring_base[31:0]``
   * - 0x160
     - RING_BASE_HI
     - 0x00000000
     - 7:0 ``ring_base[39:32]``
   * - 0x164
     - RING_SIZE
     - 0x00000010
     - 4:0 ``ring_log2``
   * - 0x168
     - REFINE
     - 0x00400000
     - 0 ``refine_enable``, 27:16 ``refine_win`` (W_r, fb samples on each side of the coarse peak)

PILOT_COUNT keeps 13 bits in the shadow set although ``pilot_count`` has 12, so that a value of
4,096 is refused by the pilot rule instead of wrapping to zero. Its active copy reads the 12 bits
that were applied.

Commit
~~~~~~

Writing COMMIT with GO set starts the checker on the shadow set. COMMIT_STATUS reads BUSY for the
three cycles that the checker takes and then gives the outcome. The shadow set is never modified
by a commit, so the host can correct one field and commit again.

.. list-table::
   :header-rows: 1

   * - Outcome
     - When
     - COMMIT_STATUS
     - Effect
   * - accepted
     - no rule is broken
     - PENDING, rule 0
     - the shadow set is copied into the pending set
   * - applied
     - a set is pending and ``boundary_i`` is high, or DET_EN is 0
     - APPLIED, rule 0
     - the pending set becomes the active set in that cycle, IrqCommit is raised
   * - refused
     - a rule is broken
     - REFUSED, rule code
     - shadow, pending and active sets are kept, IrqCommit is raised

With detection disabled a set is applied one cycle after it is accepted, so software normally
reads APPLIED. A set waiting for a boundary is not changed by later shadow writes.

Range rules
^^^^^^^^^^^

Rates are ratios to the ADC frame rate fs. With D = 2·R·OSR the band is B/fs = 1/D, and
fc/fs = NCO_WORD/2^32. The carrier rule includes the ±1% carrier Doppler, and the checker
evaluates it exactly with integer products (99·D·nco > 50·2^32 and
101·D·nco + 50·2^32 < 45·D·2^32). When several rules are broken, the lowest code is reported.

.. list-table::
   :header-rows: 1

   * - Code
     - Rule
     - The commit is refused when
   * - 1
     - DECIMATION
     - R = 0 or R > 64
   * - 2
     - OSR
     - ``osr_log2`` is not 1 or 2
   * - 3
     - CARRIER
     - 0.99·fc - B/2 <= 0 or 1.01·fc + B/2 >= 0.45·fs
   * - 4
     - SUBCARRIERS
     - ``n_log2`` outside 7 to 13
   * - 5
     - GUARD
     - Lpc >= Lg
   * - 6
     - PILOTS
     - Dp = 1 or Dp > 4,096, P < 32, P > 2,048, P·Dp > N, k0 < -N/2, or k0 + (P - 1)·Dp > N/2 - 1
   * - 7
     - SPARSITY
     - S_max = 0, S_max > 32 or 4·S_max > P
   * - 8
     - DICTIONARY
     - ``omp_o_log2`` > 2, O > Dp, or Lg·Dp >= N
   * - 9
     - REFERENCE
     - a preamble or postamble length outside 64 to 4,096
   * - 10
     - PACKET
     - Nblk = 0, d0 + OSR·Nblk·(N + Lg) > L_nom, or (L_nom + post_len)·R > 768,000
   * - 11
     - RING
     - ``ring_log2`` outside 7 to 20, or the base not a multiple of 32·2^k bytes
   * - 12
     - RING_BUSY
     - the ring base or size differs from the active set while CAPTURE_EN is 1 or ``claims_held_i`` is high
   * - 13
     - CFO_GRID
     - count 0 or above 32, step above 128 (half a subcarrier in 1/256 units), or refine above 12
   * - 14
     - RESAMPLER
     - ``rs_taps`` 0 or above 64
   * - 15
     - DETECTOR
     - ``det_mask``, ``det_theta`` or ``det_hold`` is zero
   * - 16
     - REFINE
     - ``refine_enable`` is set and W_r > 1,024 (RefineWinMax), W_r < OSR·Lg + 32, or S·(L_nom + E_hi) / L_nom + \|sweep_delay\|·(E_hi + E_lo) / (256·L_nom) + 2·``rs_taps`` + 32 > 2^k, with S = L_nom + post_len + 2·W_r + 8, k = ``ring_log2``, and E_hi and E_lo as in rule 17
   * - 17
     - WINDOW
     - 4·E_hi > L_nom, with E_hi = d + ``post_margin`` + ``det_hold`` + 8, E_lo = d + ``post_margin`` + 4 and d = floor(L_nom·10,486 / 2^20) + 1

The packet rule keeps the blocks inside L_nom and the packet, from preamble start to postamble
end, within 4 s. The limit 768,000 is 4 s of fb samples times R at fs = 384 kS/s.

The refinement rule applies only while the pass is enabled. Its lower bound keeps the path that
carried the coarse peak at one end inside the window at the other end. Paths spread over at most
OSR·Lg fb samples, and 32 fb samples are allowed for the error of the coarse peak
(RefineCoarseError, a build constant of ``eu_regs_check``). The last condition keeps the widened
claim of one packet inside the ring, because a claim larger than the ring would stop the ring
writer for good. It takes the spans at the largest scale E_hi / L_nom that the postamble window
can produce and the sweep correction at both ends of the scale range, because the claim start
and the claim end can each take their own worst case. The checker multiplies both sides by
256·L_nom, so the compare is exact and needs no division. sweep_delay is taken as its raw
signed 24.8 value.

The window rule bounds the postamble margin. E_hi is the largest number of samples by which a
packet's coarse interval can exceed L_nom (the window's half width d + m, the hold window, four
positions of the same-path choice, two of a merged peak and one sample of fine timing at each
end), and E_lo the largest by which it can fall short, so the rule keeps every coarse scale that
the detector can report at or below 1/4. Each ring claim is taken at the worst scale of the
window, and the rule keeps that claim bounded. It applies with and without the refinement pass.

A ring move is refused while capture runs or a claim is held because the writer would then
overwrite frames that a packet still needs. The same test is repeated when a pending set is about
to be applied. If capture was enabled or a claim appeared after the set was accepted, the set is
dropped with REFUSED and RING_BUSY, IrqCommit is raised and the active set is kept.

Tables
~~~~~~

Each table has two banks, and the bank select of every table is a field of the committed set. The
host loads a bank through TBL_SEL and TBL_DATA. Every accepted TBL_DATA write goes out on
``tbl_wr_o`` one cycle later and advances TBL_SEL.INDEX by one. The capture, the detector and the
resampler register ``tbl_wr_o`` once more at their inputs, and the specification (Clocks and
resets, Table writes) shows that a commit written after a table write still takes effect after it.

.. list-table::
   :header-rows: 1

   * - Table
     - Code
     - Words per bank
     - Word format
   * - preamble reference
     - 0
     - 4,096
     - one sample, I in bits 7:0 and Q in bits 15:8, signed
   * - postamble reference
     - 1
     - 4,096
     - as the preamble
   * - subcarrier map
     - 2
     - 1,024
     - entries of subcarriers 8w to 8w + 7, entry k in bits 4k+3:4k (``map_entry_t``). An entry
       holds the kind in bits 1:0 (NULL 0, PILOT 1, DATA 2), pilot bit b0 in bit 2 and b1 in bit 3.
   * - DDC FIR taps
     - 3
     - 32
     - one signed 18-bit tap in bits 17:0
   * - resampler prototype
     - 4
     - 4,160
     - one signed 18-bit coefficient in bits 17:0, index phase·64 + tap, 65 phases of 64 taps

A TBL_DATA write is refused with ``PSLVERR`` when any of these holds. The refused write changes no
table and leaves the index where it was.

- TBL_SEL.TABLE is 5 or above.
- TBL_SEL.INDEX is at or beyond the words per bank.
- ``PSTRB`` is not 0xF.
- The bank is selected by the active set, by a pending set, or by a queued or running job
  (``bank_use_i``).
- The bank is selected by the shadow set while the commit checker runs (STATUS bit 1).

The pending set is protected as well as the active set, so that no table write can land in a
bank in the cycle it becomes active. The test is made in the first access cycle of the TBL_DATA
write, and the shadow set is protected during a check because a set accepted before the second
access cycle would otherwise become pending under a write already granted. The host therefore loads a bank before it commits the set
that selects it.

Subcarrier map ports
^^^^^^^^^^^^^^^^^^^^

The map is stored in ``eu_regs``, with a RAM copy per bank for each of the two read ports
(``map_req_a_i`` for eu_cfo and ``map_req_b_i`` for eu_combiner). Both ports take a request every
cycle and answer exactly one cycle later with ``valid`` set. A read of a bank returns an
undefined entry for up to three cycles after an APB write to that bank completes, because the
write is merged into the RAM's four-entry word by a read and a write of the RAM after the
table-write register. Bank protection rules this out for the bank that a job uses.

Interrupt
~~~~~~~~~

IRQ_STATUS bits are set by the one-cycle pulses on ``irq_events_i`` and by the commit outcomes
(applied, refused, dropped) on bit IrqCommit. Writing 1 to a bit clears it. ``irq_o`` is the
registered OR of IRQ_STATUS and IRQ_ENABLE, so it follows a change one cycle later. Bits set while
disabled stay latched and raise ``irq_o`` when they are enabled.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests in the same cycle or window
     - Outcome
   * - COMMIT while a set is pending, new set accepted
     - the new set replaces the pending set, which is never applied
   * - COMMIT while a set is pending, new set refused
     - the earlier pending set stays pending and is applied at the next boundary
   * - checker accepts a set in the cycle the previous pending set is applied
     - the previous set becomes active and the new set is pending, COMMIT_STATUS reads PENDING
   * - COMMIT write in the cycle a pending set is applied
     - the set is applied, COMMIT_STATUS reads BUSY and then the new outcome
   * - second COMMIT while the checker runs
     - cannot happen, because the next write completes no earlier than the checker's result
   * - shadow write while a set is pending
     - only the shadow changes
   * - interrupt event and W1C of the same bit
     - the event wins and the bit stays set
   * - IrqDescError event and DESC_CLEAR in the same cycle
     - the event wins and STATUS.DESC_ERROR stays set, ``desc_clear_o`` still pulses
   * - TBL_DATA write to a bank of the active set, the pending set or a job
     - ``PSLVERR``, no table write, index unchanged
   * - DESC_TAIL write while the DMA fetches a descriptor
     - ordered by eu_dma, which samples ``desc_tail_o`` and is specified with the DMA
   * - ring move pending when capture or a claim appears
     - the pending set is dropped with RING_BUSY, see Range rules

Reset
~~~~~

Reset returns every register to the value in the map, clears the pending set, sets the active
set to the reset values and drops a transfer in progress without effect. The table RAMs and the
subcarrier map are not cleared, so the host reloads them after a reset before it commits a set
that uses them.

Memory interface
----------------

Every memory client inside the block owns one or two internal burst ports, and eu_axi_mgr
merges them onto the AXI4 manager. eu_dma is the client that the host sees directly. It reads
job descriptors from a ring in system memory, writes the outputs of each job to the buffers that
the descriptor names, and writes a completion record back into the descriptor.

AXI4 manager
~~~~~~~~~~~~

Each internal port has its own AXI ID, equal to its port index. The ID is used for both reads and
writes, so R and B are routed back by ID and the order within one port is the AXI order of one ID.

.. list-table:: AXI IDs
   :header-rows: 1

   * - ID
     - Port
     - Direction
   * - 0
     - ring writer
     - write
   * - 1
     - resampler ring read
     - read
   * - 2
     - resampler scratch write
     - write
   * - 3
     - CFO scratch read
     - read
   * - 4
     - CFO scratch write
     - write
   * - 5
     - OMP scratch read
     - read
   * - 6
     - OMP scratch write
     - write
   * - 7
     - combiner scratch read
     - read
   * - 8
     - DMA descriptor read
     - read
   * - 9
     - DMA output and completion write
     - write
   * - 10
     - Doppler refinement scratch read
     - read
   * - 11
     - Doppler refinement scratch write
     - write

Every burst is INCR with 16-byte beats (AxSIZE 4), at most 16 beats, starts on a 16-byte
boundary and never crosses a 4 KB boundary. AxCACHE is 0011 and AxPROT, AxLOCK and AxQOS are 0.

Arbitration works as follows:

- AW goes to the ring writer whenever it requests, and round robin among the other ports
  otherwise.
- AR is round robin among all ports.
- W beats leave in the order in which the AWs were granted. A granted burst's beats are sent
  back to back, because the port rule lets a port raise aw_valid only with the whole burst in
  hand.
- A port may have four bursts in flight in each direction (Cfg.MemOutstanding). A port at its
  limit is skipped by the arbiter until a B response, or the last R beat, comes back.
- SLVERR and DECERR responses are passed to the port that issued the burst, on its B or on every
  R beat that carries them. The manager itself never retries or drops a burst.

W beats may reach the AXI port before their AW, as AXI4 allows. AW, W and AR are registered
before the port. B and R pass through a skid buffer and then a register with one valid per
internal port, so a response reaches its port two cycles after its AXI handshake at the earliest.
A burst stops counting as in flight when its B, or its last R beat, is taken at the internal port.

The core reset is the ARESETn of the port. While it is asserted no channel accepts or offers a
transfer, and every count of bursts in flight returns to zero. The memory system must reset
with it, because a burst cut off after some of its W beats would otherwise take the next
burst's beats as its own.

Descriptor ring
~~~~~~~~~~~~~~~

The ring holds DESC_COUNT descriptors of 128 bytes from DESC_BASE. DESC_BASE must be aligned to
128 bytes, so no descriptor crosses a 4 KB boundary. DESC_COUNT is a power of two from 2 to
65,536, and the value 0 stands for 65,536. Descriptor i sits at DESC_BASE + 128·i.

The host owns the tail and the block owns the head. The host fills descriptors at the tail and
then advances DESC_TAIL past them. The head is the next descriptor to complete, and it advances
by one, modulo DESC_COUNT, in the cycle in which that descriptor's cpl_done_o pulses. The ring
is empty when head equals tail, so the host can post at most DESC_COUNT - 1 descriptors at a
time. A descriptor between head and tail belongs to the block and must not be changed.

We read the host half of a descriptor (the first 64 bytes, one 4-beat burst) as soon as the
fetch index differs from the tail. The descriptor is presented on desc_valid_o and desc_o until
the job sequencer takes it, and the next one is read meanwhile. At most two descriptors are held
at once, counting a read in flight. desc_o.index gives the descriptor's position in the ring.

Descriptor layout
~~~~~~~~~~~~~~~~~

All fields are little-endian. Addresses are 64-bit fields of which the low 40 bits are used.
Output buffer addresses must be aligned to 16 bytes, and their low four bits are ignored.

.. list-table:: Host half, written by the host
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0x00
     - 8
     - LLR buffer address
   * - 0x08
     - 8
     - CIR buffer address
   * - 0x10
     - 8
     - statistics buffer address
   * - 0x18
     - 8
     - snapshot buffer address
   * - 0x20
     - 8
     - scratch area address
   * - 0x28
     - 4
     - LLR buffer size in bytes
   * - 0x2C
     - 4
     - CIR buffer size in bytes
   * - 0x30
     - 4
     - statistics buffer size in bytes
   * - 0x34
     - 4
     - snapshot buffer size in bytes
   * - 0x38
     - 4
     - scratch area size in bytes
   * - 0x3C
     - 4
     - reserved, not read

.. list-table:: Completion half, written by the block
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0x40
     - 1
     - bits 3:0 status code, bit 4 LLR overflow, bit 5 CIR overflow, bit 6 statistics
       overflow, bit 7 snapshot overflow
   * - 0x41
     - 1
     - channel mask of the job
   * - 0x42
     - 2
     - blocks processed
   * - 0x44
     - 4
     - snapshot bytes written
   * - 0x48
     - 8
     - 1 + a, unsigned 4.32 in the low 36 bits
   * - 0x50
     - 8
     - t_pre, frame index with 8 fractional bits in the low 56 bits
   * - 0x58
     - 8
     - t_post, same format
   * - 0x60
     - 4
     - LLRs delivered by the combiner, dropped ones included
   * - 0x64
     - 4
     - LLR bytes in memory from the start of the LLR buffer, see Completion
   * - 0x68
     - 4
     - CIR bytes written
   * - 0x6C
     - 4
     - statistics bytes written
   * - 0x70
     - 8
     - core cycles from the block's release of the core reset, counted at the postamble event
   * - 0x78
     - 8
     - the same count when the write-back was formed

The whole completion half is written as one 4-beat burst, and the host half is never written.
The status codes are those of the job (OK 0, NO_POSTAMBLE 1, OVERRUN 2, CAPTURE_GAP 3,
AXI_ERROR 4, ABORTED 5, TIMEOUT 6). The write-back time is taken after the last output B
response and before the write-back's AW.

A NO_POSTAMBLE job has no scale. Its t_pre is the detector's fine-timed preamble time in 1/256
samples with no sweep-bias correction, because the correction needs the scale, which is unknown.
Its t_post, 1 + a, blocks processed, LLRs delivered and LLR bytes written are 0.

Output buffers
~~~~~~~~~~~~~~

Each output is written from the start of its buffer, in arrival order, and never past the
buffer's size. The bytes written are counted in the completion, and the rest of the buffer is
left as it was. Writes are made in bursts that end on 256-byte boundaries, so a buffer may start
anywhere on a 16-byte boundary.

.. list-table:: Output streams
   :header-rows: 1

   * - Output
     - Unit written
     - What does not fit
   * - LLR
     - one byte per LLR, first LLR at the lowest address
     - dropped per LLR, overflow bit set
   * - CIR
     - 16-byte record per entry
     - whole records dropped, overflow bit set
   * - statistics
     - 64-byte record per block
     - whole records dropped, overflow bit set
   * - snapshot
     - 8-byte equalized symbol
     - whole symbols dropped, overflow bit set

A partial last word is written with byte strobes, so the bytes after the last LLR or the last
snapshot symbol keep their old contents. CIR, statistics and snapshot entries that arrive while
their enable bit in the job's mode (cir_enable, stats_enable, snap_enable) is clear are taken and
dropped. They are not counted and do not set the overflow bit.

.. list-table:: CIR record
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0x0
     - 4
     - gain, real part, floating point
   * - 0x4
     - 4
     - gain, imaginary part, floating point
   * - 0x8
     - 2
     - delay in atoms of 1/O samples, 14 bits used
   * - 0xA
     - 1
     - channel, 3 bits used
   * - 0xB
     - 1
     - bit 0 last entry of its list
   * - 0xC
     - 4
     - zero

.. list-table:: Statistics record
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0x00
     - 2
     - block index in the job
   * - 0x02
     - 1
     - chosen CFO grid candidate
   * - 0x03
     - 1
     - bit 0 subcarrier map mismatch
   * - 0x04
     - 2
     - CFO offset, signed, 1/256 subcarrier
   * - 0x06
     - 2
     - zero
   * - 0x08
     - 4
     - post-equalization SNR sum, floating point
   * - 0x0C
     - 4
     - zero
   * - 0x10
     - 8
     - OMP paths per channel, one byte each, channel 0 first
   * - 0x18
     - 8
     - zero
   * - 0x20
     - 16
     - noise variance per channel, 16 bits each in 8.8 log2 scale, channel 0 first
   * - 0x30
     - 16
     - zero

A snapshot symbol is the 64-bit word from the combiner, stored as it arrives.

Completion
~~~~~~~~~~

The job sequencer hands over the completion with cpl_valid_i when a job ends. We then stop
taking output entries, write out every partial word and burst, and wait until every output write
of the job has its B response. Only then is the completion half formed and written, and
cpl_done_o pulses for one cycle after the write-back's own B response. The head advances in the
same cycle. A write error on any output burst turns the status into AXI_ERROR if it was OK, and
leaves any other status as it was. The bytes of the failed burst are undefined and the other
bursts are still written.

The LLR byte count at 0x64 is taken from the B responses of the LLR bursts, which arrive in the
order the bursts were issued. It is the number of LLR bytes from the start of the LLR buffer up to
the first LLR burst that was answered with an error, so the host knows that bytes 0 to count - 1
of the buffer hold the job's first LLRs. With no error on an LLR burst it equals the LLR bytes
written. Bursts after the failed one are still written, but they are not counted, and an error on
a CIR, statistics or snapshot burst does not change the LLR count.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - tail written while a descriptor read is in flight
     - the read completes and is presented, and the new tail is compared before the next read,
       so no descriptor is read twice or skipped
   * - tail moved back over descriptors that were already read
     - not supported; descriptors already read are used as read
   * - DESC_BASE written while a descriptor read is offered
     - the offered read keeps the address it was raised with, and the next read uses the new base
   * - DESC_BASE written while a descriptor is held or its job runs
     - the completion half is written at DESC_BASE + 128·index + 64 with the DESC_BASE in force
       when the write-back is issued
   * - descriptor read returns SLVERR or DECERR on any beat
     - the descriptor is discarded, desc_error_o is set and held, desc_failed_o pulses once, and
       nothing more is read until desc_clear_i, after which the same ring index is read again
   * - write-back returns an error
     - cpl_done_o still pulses and the head advances, desc_error_o is set, desc_failed_o pulses
       once, and fetching stops until desc_clear_i
   * - job aborted with output bursts still outstanding
     - the completion (ABORTED) waits until every output burst already issued has its B
       response, partial words are written first, and no AXI transaction is dropped
   * - output entry offered after the completion was taken
     - held until the next descriptor is taken, and written as that job's output
   * - descriptor taken before the previous job's cpl_done_o
     - not allowed, the sequencer takes the next descriptor only after cpl_done_o
   * - core reset in mid-traffic
     - every transaction in flight is dropped on both sides of the AXI port, and the head and
       the fetch index return to 0 as DESC_TAIL does

Unit tests
~~~~~~~~~~

The DMA tests share one testbench. It posts descriptors, drives the four output streams and the
completion, and checks every byte of the output buffers (with 48 bytes past each one), the
completion half and the host half of each descriptor against its own record of what it sent.
The expected LLR byte count is taken from the LLR bursts that its memory monitor sees answered, in
B order. The bursts must tile the buffer from its start, and the count stops at the first one that
was refused.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``dma_ring``
     - ten jobs on a ring of four, tail writes during fetches, LLR overflows, aborted jobs, and
       SLVERR on one 256-byte chunk of job 3's LLR buffer
   * - ``dma_axi``
     - as ``dma_ring``, through ``eu_axi_mgr`` and the AXI memory model, with a core reset in job 6
   * - ``dma_reset``
     - core reset with output writes in flight, then a fetch in the first cycle after it
   * - ``dma_withdraw``
     - ten jobs on a ring of four, half of them aborted, memory ready 35% of cycles. The producers
       of an aborted job offer items back to back and drop the first item that eu_dma stalls and
       every later one, so each seed drops at least one LLR beat, CIR entry and statistics record
   * - ``dma_fetch_error``
     - a failed descriptor read holds ``desc_error_o`` until ``desc_clear_i``
   * - ``dma_desc_error``
     - as ``dma_fetch_error``, with the first read after ``desc_clear_i`` refused as well, and
       ``desc_failed_o`` high for exactly one cycle per refused read
   * - ``dma_llr_error``
     - twelve jobs, of which three in four with at least 600 LLR bytes get one refused 16-byte
       word (SLVERR or DECERR) 256 bytes or more into the buffer, and one in three of those a
       second one anywhere in it. On four seeds, 5 to 7 jobs a seed end with an LLR count below
       the bytes they wrote, from 16 to 1,024 bytes

Ring layout
-----------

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
