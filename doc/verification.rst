Verification
============

The block is verified at the top level by a C++ Verilator testbench that drives the ADC ports from
a channel model, programs the receiver through the AXI4-Lite port and checks the LLR port. Three
references stand behind it. A bit-accurate C++ model of every unit, written from the unit
documents, is run on the design's own unit-boundary buses, so that a mismatch names the unit, and
as a whole receiver on the design's ADC samples. A float64 NumPy receiver of the same chain sets
the accuracy that the fixed-point design is measured against. The theoretical BER of Gray-mapped
QPSK and 16QAM is the third. Unit testbenches are described with their units and are not repeated
here.

Environment
-----------

.. list-table::
   :header-rows: 1

   * - Component
     - Location
     - Function
   * - Channel model
     - ``dv/top/channel/``
     - Transmitter of the frame format, root-raised-cosine pulse, impairments, 8-bit ADC
   * - Channel self-checks
     - ``dv/top/channel/check/``
     - One program per function, each printing one PASS or FAIL line
   * - Channel generator
     - ``dv/top/channel/chgen.cpp``
     - Writes a channel record to files for the float receiver
   * - Bench
     - ``dv/top/bench.cpp``
     - Clock, reset, ADC feed, AXI4-Lite master with random handshake timing, port checks
   * - LLR sink
     - ``dv/top/llr_sink.cpp``
     - Stream rules of the LLR port, frame collection
   * - BER meter
     - ``dv/top/ber.cpp``
     - Alignment of received to transmitted frames, bit errors, theory curves
   * - Reference model
     - ``dv/model/``
     - Bit-accurate model of every unit, one class per unit, and the closed-loop receiver that
       chains them
   * - Model self-checks
     - ``dv/model/tests/``
     - Unit rules and closed-loop links of the reference model, run by ``dv/model/run_model_tests.sh``
   * - Model check
     - ``dv/top/model_check.cpp``
     - Feeds each unit model from the design's input bus of that unit and compares its output bus,
       and runs the closed-loop model against the LLR port
   * - Float receiver
     - ``dv/float/rx_float.py``
     - Float64 receiver of the architecture's chain
   * - Theory and penalty
     - ``dv/float/theory.py``, ``dv/float/penalty.py``
     - Theoretical BER, SNR penalty of measured curves at BER 1e-2

``dv/top/run_top.sh`` builds the channel programs and the Verilator model once (``sbr_top`` with
``P`` = 8 and ``VARIANT`` = 0 from ``rtl/sbr_metro_p8.f``, with ``--assert``, the bound checkers of
``dv/checkers/``, random initial state and ``--public-depth 1`` for the unit-boundary buses) and
prints one ``PASS name`` or ``FAIL name (reason)`` line per test. ``P`` and ``VARIANT`` can be set
in the environment (``P=64 VARIANT=campus``). Logs go to ``build/dv/``.

Channel model
-------------

The transmitter follows the frame format: training, pilots with the frame-number code on pilots 0
to 23, QPSK or 16QAM Gray-mapped data from a seeded generator, known symbols on the outer corners
in 16QAM frames, the frame number advancing by one per frame from a programmable start, a
programmable start position inside the first frame and an optional modulation switch at a given
frame number. Pulses are root-raised-cosine with a roll-off of 0.2 over +-64 symbols at two
samples per symbol, with unit-energy taps, so that Es/N0 equals the inverse of the complex noise
variance per sample. Impairments are applied in the order below, each one switchable.

.. list-table::
   :header-rows: 1

   * - Impairment
     - Parameter
     - Model
     - Self-check
   * - Chromatic dispersion
     - ps/nm
     - ``exp(-j pi lambda^2 D f^2 / c)`` over the whole record, lambda 1,550 nm
     - ``channel_cd``: +D then -D restores the signal, group delay over 20 GHz, energy
   * - Differential group delay
     - ps
     - Delay of +-DGD/2 on the axes of a fixed random unitary
     - ``channel_dgd``: delay from the cross-spectrum slope, power
   * - Sampling offset
     - ppm
     - Kaiser-windowed sinc interpolation (64 taps), ADC sample n at transmitter sample
       n (1 + ppm)
     - ``channel_sampling``: error against sums of tones below -60 dB, position of a symbol
   * - SOP rotation
     - rad/s
     - Fixed random unitary, then a rotation at the given rate
     - ``channel_sop``: unitarity, angle after 2^20 samples, power
   * - Frequency offset
     - Hz
     - Common carrier rotation of both polarizations
     - ``channel_freq``: measured frequency and phase
   * - Laser phase noise
     - Hz
     - Wiener process, variance 2 pi linewidth / fs per sample, common to both polarizations
     - ``channel_phase_noise``: increment variance within 1 %
   * - AWGN
     - Es/N0 (dB)
     - Complex Gaussian noise per polarization
     - ``channel_awgn``: Es/N0 after a matched filter within 0.1 dB
   * - Quantization
     - rms codes
     - One gain for all lanes, round to nearest, clip to -128 .. 127
     - ``channel_quant``: lane rms, clip count, code scale

``channel_frame`` checks the CRC examples of the frame format, the position counts, the
maximal-length sequence, the symbol maps and energies, the pilot signs, the frame numbering and
the modulation switch, and ``channel_rrc`` the residual ISI after a matched filter and the
out-of-band power.

Bench
-----

Each cycle the bench applies the next ``2P`` samples per lane with ``adc_valid`` (optionally
dropped at random), evaluates the model before the clock edge to sample handshakes and the LLR
port, and advances the AXI4-Lite master. The master raises AWVALID, WVALID and ARVALID after
independent random delays of 0 to 3 cycles and drives BREADY and RREADY high on 70 % of cycles.
Its port checks are:

* no ready or response valid, and no LLR beat, while ``rst_n`` is low,
* BVALID and RVALID stay high with stable BRESP, RDATA and RRESP until taken,
* no response without a request, and responses are OKAY or SLVERR,
* a watchdog on the cycle count of every test.

From a random initial state a reset net that starts low has no falling edge, so the design
reaches its reset state only at the first clock edge. The bench therefore gives ``rst_n`` a
falling edge before the first clock edge and switches the assertions and the reset-state port
checks on from the third cycle of reset.

The LLR sink checks the stream rules of the interface specification on every beat:

* the filled-slot count is 1 to ``P``, ``P`` on every beat of a frame but the last, and the last
  holds the remaining ``3906 mod P`` symbols,
* a frame starts with ``tuser[0]``, never starts inside a frame, and ends with ``m_axis_tlast``
  after exactly 3,906 symbols,
* the modulation bit is constant within a frame,
* unused LLR fields and empty slots are zero, and no used LLR is zero,
* cycles without TVALID carry zeros on TDATA, TUSER and TLAST,
* a frame in progress never pauses for longer than two frames of input.

A reset drops the frame in progress. The sign of an LLR against the transmitted bit is not a
rule of the port. It is counted as a bit error.

BER measurement
---------------

Every complete frame is compared with the transmitted frames. The first frame is matched by
searching all transmitted frames (and both polarization orders) for the fewest errors, and each
later frame must match the next frame number. A frame that matches none (more than 20 % errors)
or a frame number that does not follow is a failure, which reports the error rate of each bit
position so that a symbol-map error can be told from noise. The first aligned frame is not
counted. The BER is converted to the Es/N0 at which theory gives the same BER, and the penalty is
the channel Es/N0 minus that value.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass criteria
   * - ``top_smoke``
     - Reset, ID and BUILD read, ACQ_START, 20,000 cycles of DP-QPSK at Es/N0 12 dB with a
       STATUS read every 500 cycles
     - ID and BUILD as the register map states, no assertion, port and stream rules hold, and two
       runs from different random initial states give identical outputs (the X check), compared
       separately for the control outputs and for LLR and read data in 1,000-cycle windows; on a
       difference the first unit-boundary bus, in stream order, whose valid contents differ is
       named
   * - ``top_registers``
     - No traffic. Reset value of every RW register and of CTRL, CMT_STATUS, CMT_APPLIED, ACTIVE, IRQ_STATUS,
       SEQ_INFO and MON_SNR; random write and read back with reserved bits reading zero; writes
       with random WSTRB; SLVERR with zero data on ten unmapped addresses; SLVERR and no change on
       writes to read-only registers; address bits 1:0 ignored; a second commit while one is pending
       refused with COMMIT unchanged; reset values again after a second ``rst_n``
     - Every read and response as the register map states
   * - ``top_model_<unit>``
     - 20,000 cycles of DP-QPSK at 12 dB after ACQ_START
     - Every output beat and status field of the unit equals its model, run on the design's own
       input bus of the unit (one line per modelled unit)
   * - ``top_model_chain``
     - DP-QPSK at 12 dB after ACQ_START, and DP-16QAM at 18 dB after SHADOW.MOD = 1 and an
       immediate commit, each until 4 frames have left the LLR port
     - Every LLR beat (TDATA, TUSER, TLAST, TVALID) equals the closed-loop model in the same cycle
   * - ``top_awgn_qpsk``
     - DP-QPSK at the Es/N0 of theoretical BER 1e-2 (7.33 dB), ACQ_START
     - First frame within 2^18 symbols, frames in sequence with the right modulation, penalty at
       most 0.2 dB over 16 frames
   * - ``top_awgn_16qam``
     - DP-16QAM at 13.90 dB, SHADOW.MOD = 1 and an immediate commit
     - As above

Each AWGN test measures 16 frames (2^16 symbols per polarization, about 2.6 x 10^5 bits for QPSK),
which puts the statistical error of the penalty near 0.02 dB. The requirement measures 2^20 symbols,
which is the same test with ``+frames=256``.

Control and reconfiguration tests
---------------------------------

These tests run from ``dv/top/run_control.sh`` in three groups, each with its own make target
(``make control`` for the resets, commits, monitors and interrupts, ``make target3``, and
``make target4`` for acquisition and relock). They share the symbol accounting of
``dv/top/accounting.cpp``. It matches each received frame to the transmitted frame that follows the
previous one, so a lost or repeated frame fails at once. Within a frame it compares the hard
decision (LLR sign) of every data symbol with the transmitted bits and checks the modulation bit of
TUSER. A frame whose errors a shift of one to three symbols explains fails at once, and the failure
names the first wrong symbol and the shift. At the Es/N0 used here (16 dB or more for QPSK) no other
bit error is allowed either, except in ``top_mod_switch``. Its 16QAM frames show rare isolated
errors even at 24 dB, so there the errors of each modulation under switching are compared with a
reference stretch of the same record without changes. The first frame after a reset or an outage may
be any later frame. The reconfiguration tests also read the slip counter (CNT_CPR_FS.SLIP) in TRACK
before the first change and after the last one.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass criteria
   * - ``top_reset_traffic``
     - DP-QPSK at 16 dB in TRACK, settings changed and a commit pending, then ``rst_n`` low at a
       random cycle with a write and a read in flight. A write and a read are presented from the
       first cycle after ``rst_n`` rises
     - No ready, response or LLR beat and ``irq`` low while ``rst_n`` is low. Both accesses
       complete at the third edge after ``rst_n`` rises (edge 1 of the control unit) and not
       earlier. Reset values of the control, commit, status, counter and monitor registers.
       Re-acquisition and frames in sequence after the reset
   * - ``top_soft_reset``
     - Three soft resets in TRACK, the second one retriggered, with a commit pending and back to
       back reads through each
     - STATUS.DP_RST high in exactly the 16 cycles after the write cycle (extended by the
       retrigger), unit status fields, unit counters and monitors at their reset values, no LLR
       beat, a read and a write executing in the first cycle after each soft reset, DP_RST_DONE
       and its W1C, SEQ_INFO cause 3, configuration and SHADOW kept, the pending commit applied
       after relock, frames in sequence
   * - ``top_commit_corners``
     - Commits written at positions spread over the frame for the frame two ahead (on time) and
       one ahead (late), a second commit while one is pending, an immediate commit under a grid,
       and a commit whose frame passes during a 12-frame ADC outage
     - On time or late as the frame at the send decides, LATE and CMT_LATE with ``irq`` and W1C,
       SLVERR with COMMIT and CMT_STATUS unchanged, OVERDUE, FRAME.ESTIMATED and CMT_OVERDUE in
       the outage, the overdue commit applied late after relock, no slip
   * - ``top_relock``
     - ADC valid low for LOS_CFG + 200 cycles or more in TRACK
     - STATUS.LOS, SEQ_INFO cause 7 from TRACK to SETTLE, LOS and ACQ_RESTART interrupts, the
       states climbing from SETTLE to TRACK within 2^18 symbols, frames in sequence
   * - ``top_mod_switch``
     - DP-QPSK at 24 dB with a 150 ppm sampling offset. One switch to 16QAM, 24 frames without
       changes, then the transmitter alternating QPSK and 16QAM every 4 frames, 20 switches, each
       committed for its frame at a random point three or four frames ahead
     - Every commit on time at its frame, every frame with the transmitted modulation, no frame
       missing, no slip. The bit errors of each modulation under switching stay within three
       standard deviations of the rate of the frames without changes (one error added to the
       reference count)
   * - ``top_taps_step``
     - DP-QPSK at 18 dB with -150 ppm, tap counts 14 down to 0 and 1 up to 15, then eight step
       sizes from 8 to 12, each committed for a frame
     - Every commit on time at its frame, no bit error, no slip, no frame missing
   * - ``top_cd_change``
     - DP-QPSK at 16 dB, CD_TARGET alternated between +200 and -200 ps/nm in TRACK 20 times with
       the channel at 0 ps/nm
     - MON_CD.CURRENT reaches each setting within its steps, CNT_SWAP counts one swap per step,
       no bit error, no slip, no frame missing
   * - ``top_acq_m<mod>_cd<D>``
     - Acquisition from ``rst_n`` with CD_TARGET = D (0, +-2,500, +-5,000 ps/nm) loaded in one
       step (CD_STEP.STEP_MAX = 0), DP-QPSK at 12 dB (ACQ_START) or DP-16QAM at 18 dB
       (immediate commit)
     - First frame start within 2^18 symbols of the starting write, MON_CD.CURRENT = D
   * - ``top_acq_scan_cd<D>``
     - Blind scan (CTRL.SCAN_EN) over the reset range at D = -3,700, 1,200 and 4,900 ps/nm
     - First frame start within 2^21 symbols, MON_CD.SCAN_BEST within one SCAN_STEP of D,
       IRQ_STATUS.SCAN_DONE set
   * - ``top_monitors``
     - DP-QPSK at 16 dB with 1 GHz offset, 100 ppm and 1,000 ps/nm
     - ACQ_LOCKED and CMT_DONE with W1C, MON_SNR within 0.5 dB of the value computed from
       MON_NVAR, MON_CD equal to CD_TARGET, MON_TR within 25 ppm, MON_FOE within 1 % plus 1 MHz.
       The SNR against the channel is logged, because no tolerance is specified for it
   * - ``top_interrupts``
     - CMA_TO = 1 during acquisition, then an ADC outage in TRACK with LOS_CFG = 0
     - ACQ_TIMEOUT with SEQ_INFO cause 4 from CMA to TR, FRAME_LOST without LOS and a restart
       toward FOE (cause 5, or cause 6 toward CMA when a divergence is not cured first), ``irq``
       and W1C for each, relock and frames in sequence

Results at ``P`` = 8 (metro) with the seeds of ``run_control.sh``:

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Figures
   * - ``top_mod_switch``
     - pass
     - 21 switches, 143 frames (67 of them 16QAM), no slip. Under switching no QPSK error in
       624,960 bits and one 16QAM error in 1,343,664 bits, against one in 687,456 bits of the
       16QAM reference
   * - ``top_taps_step``
     - pass
     - 37 commits, 119 frames, no bit error in 1,843,632 bits, no slip
   * - ``top_cd_change``
     - fail
     - MON_CD.CURRENT stays at 0 after CD_TARGET is written in TRACK
   * - ``top_acq_m*_cd*``
     - pass
     - worst 179,056 symbols (QPSK at 0 ps/nm), 16QAM worst 142,040 symbols
   * - ``top_acq_scan_cd*``
     - pass
     - worst 1,293,000 symbols, estimates 60 to 80 ps/nm from the true value
   * - ``top_relock``
     - pass
     - relock in 188,176 symbols from SETTLE
   * - ``top_reset_traffic``, ``top_soft_reset``, ``top_commit_corners``, ``top_monitors``,
       ``top_interrupts``
     - pass
     - relock after ``rst_n`` in 154,192 symbols and after the soft resets in 139,256, MON_TR
       101.8 ppm for 100 ppm, MON_FOE 999.9 MHz for 1 GHz, the SNR monitor 0.94 dB below the
       channel at 16 dB

With the reset value of STEP_MAX (100 ps/nm) the load at +-5,000 ps/nm alone takes 50 steps,
and neither DP-QPSK at +5,000 nor DP-16QAM at -5,000 ps/nm delivers a frame within 2^18 symbols
(``+step_max=100``, run by hand). Software should therefore load the acquisition setting in one
step.

With ``OPT_FAST=-O1`` the groups take 126 s (``control``), 105 s (``target3``) and 312 s
(``target4``) of wall time, two tests at a time, after a build of about 15 minutes on a loaded
machine. At the default ``-O0`` the model runs about ten times slower, and ``target3`` takes
about 15 minutes.

Reference model
---------------

The reference model in ``dv/model/`` is written from the unit documents and is the one model
behind every comparison. Each unit is a class of its own (``Fe``, ``Cdc``, ``Cdg``, ``Tr``, ``Eq``,
``Eqa``, ``Foe``, ``Cpr``, ``Fs``, ``Dmap``), so a change of a unit document is followed in that
class alone. A unit class has two calls per clock cycle. ``present()`` sets the outputs that the
unit drives during the cycle from its state, and ``clock(in)`` takes the input bus of the same
cycle and advances the state to the next edge. Cycle 0 is the first cycle after the datapath
reset. The classes share the primitives of ``common.h`` (rounding, saturation, the complex
multiply, the sine table and the frame format). Both uses below build the same sources.

.. list-table::
   :header-rows: 1

   * - Use
     - Inputs of a unit
     - Outputs compared
   * - Closed-loop receiver (``Receiver`` in ``receiver.cpp``)
     - Outputs of the other unit classes in the same cycle, configuration from a ``Controls``
       record named like the wires of ``sbr_top``
     - By the self-checks and by ``top_model_chain``
   * - Model check (``top_model_<unit>``)
     - The design's own input bus of the unit, read from the public wires every cycle
     - Against the design's output bus of the unit

``dv/model/run_model_tests.sh`` builds the model with its 48 self-checks and runs them. They check
single rules of the documents (tables, the deskew taps, the search tables, the correlator, bus
packing, commit timing) and closed-loop links at ``P`` = 8 to 64 in both variants, in which the
frames leaving the demapper must carry the transmitted bits. ``MODEL_ONLY=name`` runs the checks
whose name contains ``name``. The program is built in ``model/`` under ``BUILD_DIR``, or in
``MODEL_BUILD_DIR`` when that is set.

Model check
-----------

The model check starts every unit class in the first cycle after a datapath reset that the bench
saw. In each cycle it calls ``present()``, compares the outputs with the design's wires and then
calls ``clock()`` with the design's input bus of the unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Compared
   * - ``sbr_fe``
     - ``fe_valid``, ``fe_nodata``, every sample
   * - ``sbr_cdc``
     - ``cdc_active_bank``, valid (which needs a swap since reset), ``cdc_bank``, every sample of
       blocks whose bank was written completely at least one latency earlier (the banks have no
       reset)
   * - ``sbr_cdg``
     - every coefficient write, ``cdg_swap_req``, ``cdg_sts_cd_current``, ``cdg_sts_busy``
   * - ``sbr_tr``
     - ``tr_valid``, ``tr_index``, every sample, ``tr_tone_valid``, ``tr_tone_mag``,
       ``tr_sts_freq``
   * - ``sbr_eq``
     - ``eq_valid``, ``eq_index``, ``eq_tapset``, every symbol
   * - ``sbr_eqa``
     - every tap load (cycle and all fields)
   * - ``sbr_foe``
     - ``foe_valid``, ``foe_index``, every symbol and lane phase, ``foe_sts_freq``,
       ``foe_sts_coarse_done``
   * - ``sbr_cpr``
     - ``cpr_*`` and ``cpr_fb_*`` beats, phase reports, ``cpr_sts_lock``, slip count and event
   * - ``sbr_fs``
     - ``fs_*`` beats, the grid fields, ``fs_sts_lock``, ``fs_sts_frnum_ok``,
       ``fs_sts_check_fail``, ``fs_evt_lost``
   * - ``sbr_dmap``
     - every LLR beat with TUSER and TLAST, both noise variances
   * - ``sbr_ctl``
     - not modelled

A tone-magnitude mismatch of timing recovery is reported and the beats are still compared. Any
other mismatch ends the comparison of that unit and is reported with the cycle, the field, the
expected and the seen value. ``+mod=1`` runs the comparison on DP-16QAM, and
``+eqa_mode_delay=n`` delays ``seq_eqa_mode`` into the adaptation model by ``n`` cycles to tell a
timing offset from an arithmetic mismatch.

``top_model_chain`` runs the closed-loop receiver on the ADC samples of the design. The control
unit is not modelled, so its configuration and sequencer outputs (``dp_rst_n``, ``ctl_*``,
``seq_*`` and the commit bus) are read from the design in every cycle into ``Controls``. Every
cycle with a beat on either side is compared. The unit-boundary buses of the model are compared
with the design's in every cycle as well, but only to name the unit, so a difference that never
reaches the LLR port does not fail the test. On the first LLR mismatch the test reports the
datapath cycle, the beat count, the slot and the boundary (in stream order, with the grid and the
tap loads) that differed first. ``+frames``, ``+cycles``, ``+mod`` and ``+seed`` set the run.

Float receiver
--------------

``rx_float.py`` reads a channel record and runs the chain in float64: DC removal and Gram-Schmidt
over the record, frequency-domain dispersion compensation, feedforward timing from the same
two-sample clock tone (per 512 symbols, smoothed over nine blocks and unwrapped) with a windowed
sinc interpolator, a 15-tap T/2 butterfly adapted by block CMA (2^16 symbols), then RDE for 16QAM
(2^15 symbols) and decision-directed LMS, the differential fourth-power frequency estimate over
2^16 symbols with fine tracking from the phase steps, the two-stage blind phase search (8 coarse
and 8 fine test phases over 32-symbol windows) with quadrant unwrap, training correlation for
swap, conjugation and quadrant, the frame-number read, pilot-aided slip correction from the first
pilot of a run of three, and a scale correction ahead of the decisions. Each window is derotated
with its own estimate, and slips are corrected retroactively. BER is counted from 2^16 symbols
after the start of decision-directed adaptation.

Measured penalties at BER 1e-2 (2^19 symbols per point, two points per curve, seed 1):

.. list-table::
   :header-rows: 1

   * - Receiver
     - QPSK
     - 16QAM
   * - Matched filter, known phase (channel check)
     - 0.00 dB
     -
   * - Matched filter and the blind phase search
     - 0.11 dB
     - not measured
   * - Float receiver
     - 0.13 dB
     - 0.17 dB (0.21 dB at the 13.6 dB point)

The blind phase search over 32-symbol windows alone costs about 0.1 dB, so the requirement of
0.2 dB against theory leaves the fixed-point design about 0.06 dB.

``penalty.py float --mod 0 --esn0 7.0,7.6`` measures a float curve, and ``penalty.py compare``
compares an RTL curve with a float curve. A curve file holds one ``esn0,ber`` line per point.

Requirement targets
-------------------

.. list-table::
   :header-rows: 1

   * - Target
     - Measurement
     - State
   * - 1: AWGN within 0.2 dB of theory and 0.1 dB of the float model at BER 1e-2
     - ``top_awgn_qpsk``, ``top_awgn_16qam`` (theory); RTL and float curves through
       ``penalty.py compare`` (float model)
     - Theory part in the test suite; the float comparison is run by hand
   * - 2: combined impairments within 0.5 dB of the float AWGN result
     - Channel with dispersion at the range edge, 200 kHz, 2 GHz, 200 ppm, 50 krad/s
     - Not yet a test
   * - 3: no lost, duplicated or slipped symbols under reconfiguration
     - BER meter frame sequence and per-frame error counts under scheduled commits
     - Not yet a test
   * - 4: acquisition within 2^18 symbols (2^21 with the scan)
     - Symbol count from ACQ_START to the first LLR frame, ``top_awgn_*`` at 2^18
     - Known dispersion only

Cover points
------------

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where
     - State
   * - Every sequencer state from IDLE to TRACK reached, for each modulation
     - STATUS polling in ``top_awgn_*``
     - Logged
   * - Elastic buffer beats of P - 1, P and P + 1 symbols per cycle
     - ``top_model_tr`` at +-200 ppm
     - Not yet
   * - A 65-symbol cycle at a bank swap
     - Dispersion change under traffic at ``P`` = 64
     - Not yet
   * - Frame start in every lane of a beat
     - BER meter
     - Not yet
   * - Commit early, on time, late, and a second commit refused
     - Reconfiguration test
     - Not yet
   * - Cycle slip on a pilot, polarization singularity, offset at +-2.5 GHz
     - Impairment tests
     - Not yet
   * - Differential group delay that puts the equalizer outputs a symbol or more apart (40 ps):
       skew reported, taps shifted, frame lock reached
     - Impairment test with DGD
     - Not yet (the tap shift is not built)
   * - Campus at 1,000 ps/nm with roll-off 0.2: timing locks through the lag-matched detector
     - Campus top-level test
     - Not yet (the detector is not built)
   * - 16QAM frames over many frames: zero cycle slips with training and pilots on the corners
     - ``top_awgn_16qam`` slip counter
     - Not yet counted
   * - A commit held over an outage longer than half the frame-number range is applied late on
       relock, with the late interrupt
     - Reconfiguration test
     - Not yet at the top level (covered in ``ctl_p64``)
   * - An immediate commit without a grid changes the settings and restarts acquisition
     - Reconfiguration test
     - Not yet at the top level (covered in ``ctl_p8``)
   * - AXI4-Lite: AW before W, W before AW, both together, response back-pressure
     - Random handshake timing in every test
     - Exercised, not counted

Run time
--------

The generated C++ of the design at ``P`` = 8 is about 30 MB, so the build is compiled without
optimization (``OPT_FAST=-O0``), which takes about 2.5 minutes with two jobs on a quiet machine,
against about 7 minutes at ``-O1``. The AWGN tests then run at a few hundred cycles per second and
take 3 to 4 minutes each, in parallel with the other tests. ``top_model_chain`` runs as two
processes, one per modulation, which reach their fourth frame near cycle 24,500 (DP-QPSK) and
20,000 (DP-16QAM), so each takes about as long as ``top_model``. ``OPT_FAST`` can be set in the
environment for long runs.

Not yet done
------------

The following are missing: the model of the control unit and a comparison of the blind scan
of the coefficient generator with the design; the impairment
test of target 2; a dispersion change under traffic (no register action starts it in TRACK) and a
channel whose dispersion follows it over the full range; random ``adc_valid`` drops; the
interrupts DIVERGE, SING, SLIP and POL_SKEW raised by real events at the top level; and the
``P`` = 64 runs of targets 2, 3 and 4. The top-level run takes longer than its budget of four
minutes at ``P`` = 8 (see Run time).
