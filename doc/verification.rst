Verification
============

The block is verified at the top level by a C++ Verilator testbench that drives the ADC ports from
a channel model, programs the receiver through the AXI4-Lite port and checks the LLR port. Three
references stand behind it. A bit-accurate C++ model of every unit, written from the unit
documents, is run on the design's own unit-boundary buses, so that a mismatch names the unit, and
as a whole receiver on the design's ADC samples. A float64 NumPy receiver of the same chain sets
the accuracy that the fixed-point design is measured against. The theoretical BER of Gray-mapped
QPSK and 16QAM is the third. Timing recovery, the adaptation, carrier phase, the dispersion
compensator and control also have testbenches of their own, whose cases are described with their
units and whose common structure is given under Unit testbenches below. The other six units are
tested at the top level only (see Unit cases at the top level).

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

The run lists of the top-level tests are kept in ``tests/cases/``, one file per group. Every line
holds one test, its name followed by the harness options, and lines that begin with ``#`` are
comments. A test is added by adding its line to the list of its group.

.. list-table::
   :header-rows: 1

   * - List
     - Group
     - Run by
   * - ``top.txt``
     - Smoke, registers, model, AWGN, latency and DGD tests
     - ``run_top.sh``, up to ``BASIC_JOBS`` (9) at a time
   * - ``accuracy.txt``
     - Impairment and corner tests, at 12 dB unless the line sets ``+esn0``
     - ``run_top.sh``, after ``top.txt``
   * - ``control.txt``, ``target3.txt``, ``target4.txt``, ``sweep.txt``
     - Control groups of the same names
     - ``run_control.sh GROUP``
   * - ``campus_quick.txt``
     - Campus tests of both campus groups
     - ``run_campus.sh``
   * - ``campus_short.txt``, ``campus_full.txt``
     - Campus tests of the short group only and of the full group only
     - ``run_campus.sh short``, ``run_campus.sh``
   * - ``p64.txt``, ``p64_metro.txt``
     - Tests of the P = 64 builds under ``top_p64_`` names, and those of the metro build only
     - ``run_p64.sh``, which renames them ``top_campus_p64_`` for campus
   * - ``target4_p64.txt``, ``target4_campus_p64.txt``
     - Acquisition tests of the metro and campus builds at P = 64, eight seeds per point
     - ``run_control.sh target4_p64`` and ``run_control.sh target4_campus_p64``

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
   * - Shared source and phase steps
     - last shared symbol, steps (first symbol, length, quarter turns, polarizations)
     - On the transmitted symbols ahead of pulse shaping: Y sends the X symbols up to the given
       symbol, then each step turns its symbols by quarter turns
     - ``channel_phase_step``: ADC lanes against a record without them, turned exactly where the
       pulses of the turned symbols reach
   * - Link ambiguity
     - swap, conjugation, quadrant q
     - At the transmitter output: polarization swap, then conjugation, then rotation by ``j^q``
     - ``channel_link``: each of the 16 transforms against a rotation by q quarter turns, ADC lanes
       a signed permutation of the lanes without the transform
   * - Chromatic dispersion
     - ps/nm
     - ``exp(-j pi lambda^2 D f^2 / c)`` over the whole record, lambda 1,550 nm
     - ``channel_cd``: +D then -D restores the signal, group delay over 20 GHz, energy
   * - Differential group delay
     - ps
     - Delay of +-DGD/2 on the axes of a fixed random unitary
     - ``channel_dgd``: delay from the cross-spectrum slope, power
   * - Sampling offset and timing phase
     - ppm, samples
     - Kaiser-windowed sinc interpolation (64 taps), ADC sample n at transmitter sample
       n (1 + ppm) + timing phase
     - ``channel_sampling``: error against sums of tones below -60 dB, position of a symbol, a
       timing phase of two samples against the record without it
   * - SOP rotation
     - rad/s
     - Fixed random unitary (or the fixed matrix [[cos t e^(j a), -sin t e^(-j b)],
       [sin t e^(j b), cos t e^(-j a)]]), then a rotation at the given rate. With t = 0 the
       matrix is diag(e^(j a), e^(-j a)), which sets the Y carrier phase 2a behind X
     - ``channel_sop``: unitarity, angle after 2^20 samples, power, the fixed matrix unitary with
       determinant 1 and the phase of Y for t = 0
   * - Frequency offset and carrier phase
     - Hz, rad
     - Common carrier rotation of both polarizations from the given phase
     - ``channel_freq``: measured frequency and phase, the carrier phase on both polarizations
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
     - No traffic. Reset value of every RW register and of CTRL, CMT_STATUS, CMT_APPLIED, ACTIVE,
       IRQ_STATUS, SEQ_INFO and MON_SNR; random write and read back with reserved bits reading zero; writes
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
   * - ``top_awgn_16qam_rde``
     - As above at 20 dB with SEQ_TO4.RDE_DWELL = 2, two frames (``tests/cases/accuracy.txt``)
     - First frame within 2^18 symbols, frames in sequence with the right modulation
   * - ``top_imp_cd_0``, ``top_imp_cd_p2500``, ``top_imp_cd_m2500``, ``top_imp_cd_p5000``,
       ``top_imp_cd_m5000``
     - DP-QPSK at 12 dB, dispersion of 0, +-2,500 and +-5,000 ps/nm loaded as known (CD_TARGET,
       CD_STEP.STEP_MAX = 0), ACQ_START, 32 frames
     - First frame within 2^18 symbols, frames in sequence, penalty against theory at most 0.7 dB,
       MON_CD.CURRENT equal to the load
   * - ``top_imp_linewidth``
     - As above without dispersion, 200 kHz combined linewidth
     - As above
   * - ``top_imp_freq_p2g``, ``top_imp_freq_m2g``
     - As above, +-2 GHz offset
     - As above, and MON_FOE within 10 MHz of the offset at the first STATUS.FOE_DONE (coarse) and
       within 2 MHz after the last frame (tracked)
   * - ``top_imp_ppm_p200``, ``top_imp_ppm_m200``
     - As above, +-200 ppm sampling offset
     - As above, and MON_TR within 25 ppm of the offset
   * - ``top_imp_sop``
     - As above, a random unitary followed by a rotation of 50 krad/s
     - As above
   * - ``top_foe_edge_p``, ``top_foe_edge_m``
     - As above, +-2.5 GHz, the edge of the offset range
     - As for the +-2 GHz tests
   * - ``top_foe_beyond_p``, ``top_foe_beyond_m``
     - As above, +-2.75 GHz
     - As for the +-2 GHz tests
   * - ``top_foe_alias_p``, ``top_foe_alias_m``
     - DP-QPSK at 12 dB, +-4.2 GHz, SEQ_TO3.FS_TO = 16, 45,000 cycles
     - Coarse MON_FOE within 10 MHz of the aliased offset (-3.48 GHz for +4.2 GHz), no LLR frame
       and no grid, IRQ_STATUS.ACQ_TIMEOUT set, SEQ_INFO with cause 4 from FS to CMA
   * - ``top_ambiguity_s<swap>c<conj>q<quadrant>``
     - DP-QPSK at 12 dB with each of the 16 link transforms (swap 0 or 1, conjugation 0 or 1,
       quadrant 0 to 3), 3 frames
     - First frame within 2^18 symbols, frames in sequence, ``grid_swap``, ``grid_conj``,
       ``grid_quad_x`` and ``grid_quad_y`` in the cycle of ``grid_load`` equal to the transform,
       STATUS.GRID set and FS_STATUS.POL_SKEW zero after the last frame. FS_STATUS.SWAP, CONJ,
       QUAD_X and QUAD_Y zero before ACQ_START and equal to the transform after the last frame
   * - ``top_dgd_0p5``, ``top_dgd_3``
     - DP-QPSK at 12 dB with 0.5 and 3 symbols of differential group delay (16.3 and 97.7 ps) on
       random axes, ACQ_START, 12 frames. Three symbols is the largest skew that the 15-tap
       equalizer removes by advancing the lagging output alone, (NTAPS - 1) / 4
     - First frame within 2^18 symbols, frames in sequence, BER at most 1e-3, every LLR beat
       equal to the closed-loop model (``+chain=1``), and IRQ_STATUS.POL_SKEW set when
       ``fs_sts_pol_skew`` was non-zero and clear otherwise (as in ``top_dgd`` and
       ``top_dgd_2p5``)
   * - ``top_sing_shared``
     - DP-QPSK at 14 dB. Both inputs carry the X source from symbol 24,000 to symbol 60,000 and
       their own sources before and after. IRQ_ENABLE.SING and CTRL.IRQ_EN are set with ACQ_START
     - At least one singularity, each with ``seq_eqa_mode`` at CMA. In the cycle after every
       ``eqa_evt_sing`` a tap load whose X filters equal those of the pulse cycle and whose Y
       filters are the orthogonal set of the adaptation document. CNT_EQA.SING,
       ``eqa_sts_sing_count`` and the model equal to the number of pulses. ``irq`` high two cycles
       after the first pulse, IRQ_STATUS.SING set in TRACK, and both cleared by writing one to
       SING. Every tap load and LLR beat equal to the closed-loop model until 4 frames have left
       the port
   * - ``top_p64_sing_shared_s<n>``, ``top_campus_p64_sing_shared_s<n>``
     - As ``top_sing_shared`` on the metro and campus builds at P = 64 (group p64), seeds 1 and 2,
       but the ADC samples carry the X source on both inputs from the cycle after
       ``seq_eqa_mode`` first shows CMA for 1,500 cycles (``+shared_cma``). The shared samples
       come from a second record of the same seed and noise whose Y symbols are the X symbols, and
       the shared stretch starts after timing lock
     - As ``top_sing_shared``, and the first ``eqa_evt_sing`` within 2,000 cycles of the entry to
       CMA (``+sing_within``)
   * - ``top_slip``
     - DP-QPSK at 16 dB. The X symbols are turned by a quarter from pilot 40 of frame 56 of the
       record on, the Y symbols are turned back by a quarter from the symbol before pilot 70 of
       frame 57 on, pilot 30 of frame 58 alone is turned by a quarter on both polarizations, and
       pilots 30 and 31 of frame 59 are turned the same way
     - Frame 55 leaves the port (lock ahead of the first step). One ``cpr_evt_slip`` by the end of
       frame 56, the second by the end of frame 57 and none after, with CNT_CPR_FS.SLIP and the model
       at 2 and IRQ_STATUS.SLIP set. The only wrong data symbols are, ahead of each step, one
       unbroken run inside the window of the deciding pilot, or the step symbol alone when that
       pilot opens its window. Every carrier-phase output and LLR beat equal to the closed-loop
       model
   * - ``top_diverge``
     - DP-QPSK at 16 dB, EQA_CFG.DIV_THRESH = 4,096 (a quarter of the symbol energy) and
       IRQ_ENABLE.DIVERGE set with ACQ_START. At position 2,000 of frame 46 of the record the
       polarization turns by 45 degrees in one sample and stays there
     - Frame 45 leaves the port (lock ahead of the transient) with no rollback before it. At least
       one ``eqa_evt_diverge``, with CNT_EQA.ROLLBACK and the model equal to the number of pulses,
       IRQ_STATUS.DIVERGE and ``irq`` set, SEQ_INFO to CMA if its cause is 6, three frames after
       the transient. Every unit equal to its model on its own input bus, and every tap load and
       LLR beat equal to the closed-loop model. Frames that match no transmitted frame only
       between the transient and the relock

Each AWGN test measures 16 frames (2^16 symbols per polarization, about 2.6 x 10^5 bits for QPSK),
which puts the statistical error of the penalty near 0.02 dB. The requirement measures 2^20 symbols,
which is the same test with ``+frames=256``.

Until TRACK the AWGN tests read STATUS back to back, which takes a few cycles per read, so that
CPR is seen even when it lasts only its minimum of 17 cycles. ``top_awgn_16qam_rde`` repeats the
DP-16QAM test at 20 dB with SEQ_TO4.RDE_DWELL = 2 over two frames, because RDE is left out with the
reset dwell and runs away at 13.90 dB (see Decision-directed start in the control unit document).
The coverage report reads the states from its log, and its penalty limit of 3 dB is not a BER
target.

The AWGN tests also log the lane of the frame-sync output beat (``fs_*``, ``P + 1`` lanes) that
holds the first symbol of each frame that leaves the port. The bench takes it from ``fs_index`` and
``grid_start`` and hands the last frame start seen to the next frame on the port, which is safe
because frames start 4,096 symbols apart. At ``P`` = 8 a frame of 4,096 = 455 x 9 + 1 symbols
starts one lane after the previous one, so any nine frames in a row cover the nine lanes.

The impairment tests (``top_imp_*``, ``top_foe_*`` and ``top_ambiguity_*``) are listed in
``tests/cases/accuracy.txt`` and run by ``run_top.sh`` after the other tests, ``TOP_JOBS`` (4) at a
time. Each is one run of ``+test=link`` (or ``+test=foe_alias``) with the impairment on the command
line (``+cd``, ``+linewidth``, ``+freq``, ``+ppm``, ``+sop``, ``+swap``, ``+conj``, ``+quadrant``).
They run at 12 dB to stay short, so their penalty limit is derived from the requirement rather than
taken from it. Target 1 allows 0.2 dB for the AWGN implementation and target 2 allows 0.5 dB for all
impairments together, and one impairment alone must stay inside that sum of 0.7 dB. Over 32 frames
(5.0 x 10^5 bits) theory gives about 17 errors and the limit about 60, so the statistical error of a
run (about 0.1 dB) does not decide the result. The dispersion is loaded in a single step because no
traffic is carried while the sequencer is in CD. The coarse offset limit of 10 MHz is that of the
offset cases of the test plan (50 MHz for 16QAM), the tracked limit of 2 MHz is the jitter that the offset unit
document gives for a 200 kHz linewidth at the fastest stable tracking gain, and the 25 ppm timing
limit is that of the timing unit test.

``+test=link`` and ``+test=acquisition`` also take the static state of the channel and the ADC
level:

.. list-table::
   :header-rows: 1

   * - Option
     - Channel
   * - ``+jones_t``, ``+jones_a``, ``+jones_b``
     - The fixed matrix of the SOP row with t, a and b in radians, each zero unless given
   * - ``+pol_phase_deg``
     - The fixed matrix with t = 0 and a = half the value, so the Y carrier phase lies that many
       degrees behind X (``+jones_a`` takes precedence)
   * - ``+timing_phase``, ``+carrier_phase``
     - Timing phase in samples and carrier phase in radians
   * - ``+random_static=1``
     - A random unitary, a timing phase uniform over two samples and a carrier phase uniform over
       a turn, drawn from the seed (the two phases can still be given)
   * - ``+rms_codes``
     - ADC level per lane, 32 unless given

The link test counts errors from frame ``+skip_frames`` (1 unless given) after the first LLR
frame, and ``+max_ber`` fails a run whose BER lies above it. The acquisition test leaves CD_TARGET
and CD_STEP at their reset values with ``+reset_registers=1``. With ``+foe_limit_mhz`` it reads
STATUS back to back in FOE, reads MON_FOE when STATUS first shows CPR and fails when that estimate
lies further from the channel offset than the limit. Every entry to CPR is logged with its
estimate.

``top_pol_phase45_16qam`` (``accuracy.txt``) runs DP-16QAM at 14.10 dB, 0.2 dB above the
theoretical 1e-2 of target 1, with the Y carrier phase 45 degrees behind X (``+pol_phase_deg=45``),
a timing phase of 2.262 samples and a carrier phase of 0.736 rad, after an immediate commit from
IDLE. It counts errors over 66 frames (2,062,368 bits) from the fifth frame after the first LLR
frame and passes at a BER of 1e-2 or less, whatever the phase difference. Acquisition is given
2^20 symbols, so that the run measures the error rate only.

An offset beyond one eighth of the symbol rate (3.84 GHz) aliases in the fourth-power estimate to
the offset minus a quarter of the symbol rate. The residual of a quarter turn per symbol does not
disturb the fourth-power carrier recovery, which locks, but the training no longer correlates, so
the FS step times out and the sequencer restarts from CMA as the control unit specifies. Offsets
from 2.5 GHz to 3.84 GHz are inside the estimator's unambiguous range and must lock
(``top_foe_beyond_*``).

Every run of ``+test=link`` also logs the decision-directed SNR and the gain of the carrier-phase
output (``cpr_*``) over the first 2^15 symbols in TRACK, to tell a loss ahead of the demapper from
one in it. In DP-16QAM at 13.90 dB (seed 4, 32 frames) that output was at 13.3 to 13.4 dB with a
gain of 492 where the demapper's fixed 16QAM threshold of 324 assumes 512, while the BER penalty
over the same frames was 0.89 dB. With the target 2 impairments added it was at 13.2 to 13.4 dB
with a gain of 487 to 490 and a penalty of 1.13 dB.

``top_ambiguity_*`` reads the ambiguity state both from the frame-sync outputs and from FS_STATUS.
The link transform is applied ahead of every other impairment, and
with the centre-spike start of the equalizer and no carrier offset the receiver adds no swap or
rotation of its own, so the published state must equal the transform. Conjugation cannot be
produced by the receiver under any impairment.

A polarization singularity was not produced by a unitary channel. With a fixed rotation of 45
degrees between the channel axes and the receiver (phase 0 with seeds 1 to 3, 90 degrees with
seed 4, and rotations of 1 and 5 Mrad/s from it with seeds 1 and 2) the equalizer outputs start
orthogonal from the matched-filter set, and CMA took each of them to its own source in every run.
These runs are ``+test=sing`` with ``+angle``, ``+phase`` and ``+sop``. ``top_sing_shared`` therefore sends the X source on both
inputs from symbol 24,000 to symbol 60,000 (``+shared_from`` and ``+shared``), so that both
equalizer outputs carry one source during CMA (entered near symbol 17,000), and then releases the
Y source. The shared stretch begins after timing recovery has locked, so
the test does not depend on how the clock tone behaves while both inputs carry one source. While the inputs carry one source the orthogonal Y set still passes it, so
the singularity recurs in every correlation window until the release. CMA then converges and
acquisition completes as usual.

The steps of ``top_slip`` are applied to the transmitted symbols, so a step starts at one symbol
exactly. A quarter turn does not change the blind phase search or its unwrap, so only the pilots
find it, and the retroactive correction turns back the whole window of the first disagreeing
pilot. The data symbols of that window ahead of the step are therefore turned wrongly, which is
the specified behaviour and not a defect. A single turned pilot starts a run of one that the next
pilot clears, so it is neither corrected nor counted, and two turned pilots in a row stay one
short of the three that the reset SLIP_N asks for.

``top_diverge`` makes the rollback a real event. The transient mixes the two sources on both
equalizer outputs, the error power of the next period passes DIV_THRESH and the taps return to the
snapshot. The snapshot no longer fits the channel, the frame-sync trackers lose the training and the
sequencer restarts from FOE, which clears the record of the first divergence, so the second
rollback in FOE is not a divergence that was not cured. In the frame in which both trackers have
fallen to HUNT the grid is still published and the position is unchanged, and that frame is read
and counted like every other. Every unit then equals its model and every LLR beat equals the
closed-loop model. Frames 47 to 50 of the record are sent after the transient while the grid is
still published and match no transmitted frame (BER 0.35 to 0.42), which the frame-sync document
allows until loss of lock withdraws the grid. The test accepts unmatched frames only between the
transient and the next publication of the grid, and every frame after the relock must match.

Results at ``P`` = 8 with the seeds of ``tests/cases/accuracy.txt``, two runs at once on a loaded machine:

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Figures
     - Wall time
   * - ``top_dgd_0p5``
     - PASS
     - timing locks through the determinant detector 1,829 cycles after TR is entered, no
       shift, first frame after 161,632 symbols, BER 6.9e-5, 13 frames equal to the model
     - 95 s
   * - ``top_dgd_3``
     - PASS
     - skew 3, one shift, first frame after 150,720 symbols, BER 7.5e-5, 13 frames equal to the
       model
     - 55 s
   * - ``top_sing_shared``
     - PASS
     - four singularities in CMA, the first at cycle 4,315, TRACK at cycle 21,899, no bit error
       in 46,872 bits
     - 14 s
   * - ``top_diverge``
     - PASS
     - two rollbacks (1,163 cycles apart, with a restart for loss of frame lock between them), then
       relock, 19 frames equal to the closed-loop model, 4 unmatched frames between the transient
       and the relock
     - 103 s
   * - ``top_slip``
     - PASS
     - 28 and 27 data symbols turned back ahead of the two steps (21 and 20 with seed 2), no
       other error, no slip for the turned pilots
     - 52 s
   * - ``top_pol_phase45_16qam``
     - FAIL
     - BER 0.01104 (22,765 errors in 2,062,368 bits, 0.35 dB from theory) against 1e-2, first
       frame after 143,248 symbols. The same line at 0 and 90 degrees gives 0.00980 and 0.00986
     - 41 s

Unit cases at the top level
---------------------------

The front end, the offset estimator, the coefficient generator, the demapper, the equalizer and
frame sync have no testbench of their own. Their directed cases run on the top-level harness from
``tests/cases/units.txt``, after ``accuracy.txt`` and ``TOP_JOBS`` at a time, and two campus cases
of the equalizer are in ``tests/cases/campus_short.txt``. Each case runs the reference model of
the units named in ``+units`` on the design's own input bus of that unit and compares every output
beat and status field in every cycle, as ``top_model`` does. A case fails on the first mismatch,
or when a named unit produced no beat to compare. Most cases also check a result that the
specification states, listed in the last column below.

``+test=unit_model`` takes the options below besides those of the channel (``+seed``, ``+mod``,
``+esn0``, ``+cd``, ``+freq``, ``+ppm``, ``+dgd_ps``, ``+swap``, ``+conj`` and ``+quadrant``).

.. list-table::
   :header-rows: 1

   * - Option
     - Effect
   * - ``+units=a,b``
     - Units compared with their models
   * - ``+lane_delay``, ``+dc``, ``+iq_gain``, ``+iq_phase``
     - Integer delay in samples and DC offset in codes of each ADC lane (XI, XQ, YI, YQ), and gain
       and phase of Q against I for each polarization, applied to the quantized codes
   * - ``+y_quarters=q``
     - Y turned by ``j^q`` on every transmitted symbol
   * - ``+pilot_flip=f:k``
     - Pilot ``k`` of transmitted frame ``f`` turned by half a turn on both polarizations
   * - ``+first_frame``, ``+switch_at=f``
     - Number of the first transmitted frame, and a modulation change of the transmitter from
       frame ``f`` of the record on
   * - ``+write=addr:value,...``, ``+later=cycle:addr:value,...``
     - Register writes after reset, and writes at a cycle counted from ACQ_START
   * - ``+cd_target``, ``+ntaps``, ``+scan``, ``+acquire=0``
     - CD_TARGET apart from the channel, a tap count by immediate commit, SCAN_EN with ACQ_START,
       no ACQ_START
   * - ``+commit_at=f``, ``+commit_ntaps``
     - A frame commit of SHADOW for frame ``f`` of the record, sent when the first LLR frame has
       left the port (also sent for ``+switch_at``)
   * - ``+restart_state=s``, ``+restart_after=n``
     - ACQ_START again ``n`` cycles after STATUS first shows state ``s``
   * - ``+drop_percent``
     - Random ``adc_valid`` drops
   * - ``+cycles``, ``+frames``
     - Length of the run, and frames that must be received in sequence with the right modulation

The checks of stated results are switched on by ``+dc_limit``, ``+iq_limit`` and
``+ratio_limit`` (front-end output statistics over the last ``+measure`` cycles), ``+cdg_float``
(distance of every written coefficient from the float law, with the setting read at the start of
its fill), ``+llr`` (``top``, ``floor``), ``+grid`` (swap, conjugation and both quadrants at the
first ``grid_load``), ``+check_fail`` (failed frame-number checks), ``+skew_beyond`` (skew
reported in FS_STATUS.POL_SKEW and no grid), ``+foe_limit_mhz`` (coarse estimate read from MON_FOE
at the first STATUS.FOE_DONE) and ``+mon_cd`` (MON_CD.CURRENT at the end).
``+test=fe_impulse`` and ``+test=fe_overrange`` feed ADC records built in the test.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Stated result checked besides the model
   * - ``top_fe_impulse_a``, ``top_fe_impulse_b``
     - One 100-code impulse on every lane, FE_CFG = 0, integer delays 0, 17, 40, 63 and fractional
       codes 0, 5, 16, 31 (and 9, 0, 33, 2 with 20, 0, 1, 17)
     - The peak of each lane lies ``d + (f > 16)`` samples after that of the lane without delay
   * - ``top_fe_lane_skew``
     - DP-QPSK with ADC lanes delayed by 5, 0, 12 and 3 samples, FE_SKEW_INT set to 7, 12, 0 and 9
     - Three frames received in sequence
   * - ``top_fe_iq_dc``
     - DP-QPSK with Q gains 0.75 and 1.25, phase errors 0.21 and -0.14 rad and DC offsets of 15,
       -10, 5.5 and -20 codes, reset FE_CFG
     - Three frames in sequence, and over the last 4,000 cycles a lane mean within 2 output
       LSBs, an I/Q correlation within 0.03 and a Q/I power ratio within 5 % of 1
   * - ``top_fe_settings``
     - DP-QPSK without ACQ_START, 10 % ``adc_valid`` drops, FE_SKEW_INT, FE_SKEW_FRAC and FE_CFG
       changed seven times under traffic, SOFT_RST at cycle 3,500
     - Model only
   * - ``top_fe_overrange``
     - Noise of 20 codes rms with 1 % of the codes at -128 or 127 and 5 % ``adc_valid`` drops, then
       5,200 cycles of codes at -128 and 127, then CTRL.CNT_CLEAR
     - CNT_OVR_X and CNT_OVR_Y equal the overrange codes that entered with ``adc_valid``, then
       65,535 on every lane, then 0
   * - ``top_foe_offset_0``, ``_p1g``, ``_m1g``, ``_p2p5g``, ``_m2p5g``
     - DP-QPSK at 12 dB, offsets 0, +-1 and +-2.5 GHz, reset FOE_CFG
     - Coarse estimate within 10 MHz
   * - ``top_foe_offset_16qam``, ``top_foe_offset_16qam_m2p5g``
     - DP-16QAM at 18 dB, +1.3 and -2.5 GHz
     - Coarse estimate within 50 MHz
   * - ``top_foe_log2n10``
     - DP-QPSK at 30 dB, +2.5 GHz, FOE_CFG.LOG2N = 10
     - Coarse estimate within 10 MHz
   * - ``top_foe_fine_shift3``, ``top_foe_fine_shift1``
     - +0.9 and -0.95 GHz, FOE_CFG.FINE_SHIFT 3 and 1 (LOG2N 12 and 13)
     - Model only
   * - ``top_foe_restart``
     - -1.7 GHz, ACQ_START again 300 cycles after FOE is first seen
     - Model only
   * - ``top_cdg_sets``
     - Dispersion loads in one step (CD_STEP.STEP_MAX = 0) of 1,000, -1,000, +-5,000, +-1, 777,
       -3,333, 4,999, 32,767, -32,768, 12,345 and 0 ps/nm, 2,500 cycles apart
     - Every written coefficient within 7.5 of the float law, MON_CD 0 at the end
   * - ``top_cdg_steps``
     - Stepped loads to 2,000, -2,150 and 3,001 ps/nm with STEP_MAX and STEP_GAP of 300 and 1,500
       and of 1,000 and 600, then a load of 2,500 in steps of 500 replaced by -400 during stepping
     - MON_CD -400 at the end
   * - ``top_cdg_scan``, ``top_cdg_scan_down``, ``top_cdg_scan_short``
     - Blind scans from -4,000 to 4,000 by 500 (dwell 300), from 3,000 to -3,100 by -1,000 (dwell
       90) and from 700 to 0 by 100 (dwell 20), with 1,500, -2,100 and 500 ps/nm on the channel
     - Model only
   * - ``top_cdg_soft_reset``, ``top_cdg_scan_reset``
     - SOFT_RST during a fill and during a scan, then ACQ_START without the scan
     - MON_CD equal to CD_TARGET at the end
   * - ``top_dmap_llr_qpsk_top``, ``top_dmap_llr_16qam_top``
     - DP-QPSK at 25 dB and DP-16QAM at 26 dB, two frames (frame sync compared too)
     - Used LLR fields never 0 or beyond +-31, and some at +-31
   * - ``top_dmap_llr_qpsk_floor``, ``top_dmap_llr_16qam_floor``
     - DP-QPSK at 8 dB and DP-16QAM at 14 dB, two frames
     - As above, and some at +-1
   * - ``top_dmap_mod_commit``
     - Transmitter numbering from 0xFFC0 and a change to DP-16QAM at frame 72 of the record
       (0x0008), committed by frame number after the first frame
     - Frames in sequence with the modulation of the transmitter, DP-16QAM frames after the change
   * - ``top_eq_taps_0``, ``_3``, ``_4``, ``_9``, ``_40``
     - Tap counts by immediate commit (adaptation compared too)
     - Model only
   * - ``top_eq_taps_11_link``
     - 11 taps
     - Three frames in sequence
   * - ``top_eq_taps_scheduled``
     - A frame commit of 7 taps for frame 72 of the record
     - CMT_APPLIED names that frame
   * - ``top_campus_eq_taps_31``, ``top_campus_eq_taps_21``
     - Campus build, 31 and 21 taps
     - Model only
   * - ``top_fs_quad_x0_y1``, ``top_fs_quad_x2_y1``, ``top_fs_quad_x1_y3``
     - Link quadrant 0, 2 and 1 with Y turned by a further 1, 3 and 2 quarter turns
     - ``grid_quad_x`` and ``grid_quad_y`` at ``grid_load`` equal to the two turns, two frames in
       sequence
   * - ``top_fs_pilot_flip``
     - Pilot 5 (a frame-number pilot) of frame 72 of the record turned by half a turn
     - Exactly one failed frame-number check
   * - ``top_fs_skew_large``
     - 8 symbols (260.4 ps) of differential group delay, more than the tap shift can take
     - Skew beyond +-7 in FS_STATUS.POL_SKEW and no grid
   * - ``top_fs_disable``
     - ACQ_STOP at cycle 40,000 and ACQ_START 500 cycles later (demapper compared too)
     - Model only

The cases below, which a unit testbench could drive, are not run, because the ports of
``sbr_top`` cannot produce them. The front end, the equalizer and frame sync are not run at
P = 16, because no P = 16 build of the harness exists. At P = 64 ``top_p64_model`` compares every
unit (``make test-p64``, outside CI).

.. list-table::
   :header-rows: 1

   * - Unit
     - Case
     - Reason
   * - Offset
     - A coarse estimate on a noiseless input within 0.5 MHz
     - The unit input comes through timing recovery and the equalizer, which leave residual noise
       and ISI, so ``top_foe_log2n10`` keeps the 10 MHz limit
   * - Generator
     - A load in the first cycle after reset
     - ``seq_cd_load`` comes from the sequencer, which reaches state CD several cycles after a
       reset
   * - Demapper
     - A late commit, a grid withdrawn at a chosen symbol, a grid that names an earlier frame
     - Commits go through the control unit's lead rules, and the grid comes from the received
       pilots. The late commit is tested with the control unit (``top_commit_corners``), and grid
       loss in ``top_diverge`` and the ``adc_valid`` drop tests without a chosen position
   * - Equalizer
     - Back-to-back random tap loads, full-scale taps and samples, an index wrap, a beat in the
       first cycle after reset
     - Taps come from the adaptation at its own period and samples from timing recovery, and the
       symbol index starts at 0 after reset and wraps only after 2^32 symbols
   * - Frame sync
     - A wrong frame number, garbled trainings around a loss of lock, the timing of the alignment
       request against a stand-in adaptation
     - The transmitter numbers frames in sequence and its trainings are fixed. Loss of lock and
       relock run in ``top_diverge`` and the ``adc_valid`` drop tests, and alignment with the real
       adaptation in ``top_dgd*``

Every case of ``units.txt`` passed on the ``COVERAGE=1`` harness of ``make test`` at ``P`` = 8,
all but ``top_fe_iq_dc`` in a single run, with the stated results below. The two campus cases of
``campus_short.txt`` have not been run.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``top_fe_impulse_a``, ``top_fe_impulse_b``
     - Peaks at +0, +17, +40 and +64 samples, and at +10, +0, +33 and +3
   * - ``top_fe_overrange``
     - 220, 249, 243 and 263 overrange codes counted as they entered, then 65,535 and 0
   * - ``top_fe_lane_skew``, ``top_eq_taps_11_link``
     - Three frames each, 4 bit errors each in 46,872 bits
   * - ``top_fe_iq_dc``
     - Lane means 0.38, -0.63, -0.34 and -0.22 output LSBs, correlations 0.0013 and -0.0011, power
       ratios 1.000 and 1.008
   * - ``top_cdg_sets``
     - 13 fills (3,328 coefficients), largest distance to the float law 6.63
   * - ``top_dmap_llr_*``
     - Fields at +-31 and at +-1: 48,533 and 0 (DP-QPSK, 25 dB), 26,605 and 248 (DP-QPSK, 8 dB),
       46,806 and 0 (DP-16QAM, 26 dB), 20,100 and 2,084 (DP-16QAM, 14 dB)
   * - ``top_dmap_mod_commit``
     - Commit for frame 0x0008 across the wrap of the numbering, 14 DP-16QAM frames after it
   * - ``top_eq_taps_scheduled``
     - CMT_APPLIED 0x129D9 (frame 0x29D9)
   * - ``top_fs_quad_*``
     - Quadrants 0 and 1, 2 and 1, 1 and 3, as applied
   * - ``top_fs_pilot_flip``, ``top_fs_skew_large``
     - One failed check, and POL_SKEW -8 with no grid

The coarse offsets measured by ``top_foe_offset_*`` are listed in the offset unit document.

Control and reconfiguration tests
---------------------------------

These tests run from ``dv/top/run_control.sh`` in nine groups under seven make targets
(``make control`` for the resets, commits, monitors and interrupts, ``make target1`` for the
link tests of ``tests/cases/target1.txt`` after the target 1 curves, ``make target3``,
``make target4`` for acquisition and relock at P = 8 in group ``target4`` and for acquisition on
the metro and campus builds at P = 64 in ``target4_p64`` and ``target4_campus_p64``, ``make sweep``
for the full-range dispersion sweeps, ``make slips`` for the false-slip count and ``make outage``
for the commit held over 32,800 frames). They share the symbol accounting of
``dv/top/accounting.cpp``. It matches each received frame to the transmitted frame that follows the
previous one, so a lost or repeated frame fails at once. Within a frame it compares the hard
decision (LLR sign) of every data symbol with the transmitted bits and checks the modulation bit of
TUSER. A frame whose errors a shift of one to three symbols explains fails at once, and the failure
names the first wrong symbol and the shift. Most of these tests run DP-QPSK at 16 dB or more, and no
other bit error is allowed there. Two tests differ. The 16QAM frames of ``top_mod_switch`` show rare
isolated errors even at 24 dB, so there the errors of each modulation under switching are compared
with a reference stretch of the same record without changes. ``top_reset_pulse_dmap`` runs at 12 dB,
where the squared distances of one beat move the noise-variance estimate by several steps, and
allows 40 bit errors in a frame. Its pulse spans no rising edge, so ``dp_rst_n`` rises after the
third edge after it, while the group sums of the noise-variance estimate (registers without reset)
still hold the distances of the beat that was in the demapper's lane pipeline. Read from the RTL, a
pulse that is low across one edge or more leaves zero distances at release, which is why the longer
resets of ``top_reset_traffic`` do not reach mutant ``m10``. The first frame after a reset or an
outage may be any later frame. The reconfiguration tests also read the slip counter
(CNT_CPR_FS.SLIP) in TRACK before the first change and after the last one.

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
       complete at the fourth edge after ``rst_n`` rises (edge 1 of the control unit) and not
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
   * - ``top_reset_pulse_dmap``
     - DP-QPSK at 12 dB in TRACK. ``rst_n`` falls and rises again between two clock edges at a
       random point of a frame, once four data beats in a row have entered the demapper, and
       acquisition is started again
     - ``dp_rst_n`` low in exactly the three cycles up to the third edge after the pulse, with no
       ready and no LLR beat in them. Every LLR beat and both noise-variance outputs of the
       demapper equal to the unit model in every cycle over the first four frames after
       reacquisition, frames in sequence
   * - ``top_commit_corners``
     - Commits written at positions spread over the frame for the frame two ahead (on time) and
       one ahead (late), a second commit while one is pending, an immediate commit under a grid,
       and a commit whose frame passes during a 12-frame ADC outage
     - On time or late as the frame at the send decides, LATE and CMT_LATE with ``irq`` and W1C,
       SLVERR with COMMIT and CMT_STATUS unchanged, OVERDUE, FRAME.ESTIMATED and CMT_OVERDUE in
       the outage, the overdue commit applied late after relock, no slip
   * - ``top_commit_long_outage``
     - DP-QPSK at 16 dB. A commit for the frame four ahead, then no ADC data for 32,800 frames
       (2^15 + 32), after which a second record of the transmitter resumes at the frame number
       that its symbol count has reached
     - PENDING and OVERDUE without LATE, FRAME.ESTIMATED more than 2^15 frames past the commit,
       CMT_OVERDUE and LOS at the end of the outage. After relock the commit sent late more than
       2^15 frames past its frame, with LATE, CMT_LATE and ACTIVE updated, then three frames in
       sequence
   * - ``top_commit_outage_jump``
     - As ``top_commit_long_outage`` with a 16-frame outage, after which the transmitter numbering
       resumes 32,800 frames further on
     - As ``top_commit_long_outage`` from the end of the outage on. The first known frame after
       relock is more than 2^15 frames past the commit, so the serial comparison alone would hold
       it, and only OVERDUE sends it late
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
     - First frame start within 2^18 symbols of the starting write, and STATUS in TRACK within the
       same limit, MON_CD.CURRENT = D. Every acquisition line below checks TRACK against its
       limit in the same way, because the receiver has acquired only when it enters TRACK
   * - ``top_acq_scan_cd<D>``, ``top_acq_scan_qpsk_7p3_cd2900``, ``top_acq_scan_16qam_13p9_cd-1900``
     - Blind scan (CTRL.SCAN_EN) over the reset range at D = -3,700, 1,200 and 4,900 ps/nm
       (DP-QPSK at 12 dB), and at the operating points, DP-QPSK at 7.3 dB with 2,900 ps/nm and
       DP-16QAM at 13.9 dB with -1,900 ps/nm
     - First frame start within 2^21 symbols, MON_CD.SCAN_BEST within one SCAN_STEP.STEP of D
       (the control unit's monitor tolerance), IRQ_STATUS.SCAN_DONE set, and every tone update
       counted in a scan window computed from compensator blocks of that candidate's bank (see
       Scan window)
   * - ``top_p64_acq_m<mod>_cd<D>_s<n>``, ``top_p64_acq_scan_cd<D>_s<n>``
     - As ``top_acq_*`` on the metro build at P = 64, seeds 1 to 8 of each point
     - As ``top_acq_*``
   * - ``top_campus_p64_acq_m0_cd<D>_s<n>``
     - DP-QPSK at 12 dB on the campus build at P = 64, CD_TARGET = D (0, +-1,000 ps/nm) as the
       lag of the timing tone and the same dispersion in the channel, seeds 1 to 8 of each point
     - First frame start within 2^18 symbols, MON_CD reads 0
   * - ``top_acq_foe_entry_t45``, ``top_p64_acq_foe_entry_t<t>_s<n>``,
       ``top_campus_p64_acq_foe_entry_t<t>_s<n>``
     - DP-16QAM at 27 dB from an immediate commit of SHADOW.MOD = 1 in IDLE with reset registers,
       0 ps/nm, the fixed matrix with t = pi/4 (``t45``) or 2.333 (``t2333``), a = 3.075 and
       b = 3.057, timing phase 1.807 samples, carrier phase 0.882 rad, no offset. Metro at P = 8
       (group ``target4``), seeds 1 to 8 of each rotation on the metro and campus builds at P = 64
     - MON_FOE within 50 MHz of zero when STATUS first shows CPR (the 16QAM limit of the offset
       unit document), first frame start within 2^18 symbols
   * - ``top_acq_level<L>_<mod>_s<n>``
     - DP-QPSK at 25 dB (ACQ_START) and DP-16QAM at 27 dB (immediate commit) at L = 28, 38 and
       45 codes rms per lane, reset registers, 0 ps/nm, random static rotation, timing and
       carrier phase, seeds 1 to 4 of each point and a fifth at 38 codes for DP-16QAM
     - First frame start within 2^18 symbols
   * - ``top_acq_level48_skew_s51``
     - As ``top_acq_level<L>_<mod>_s<n>`` for DP-QPSK at 48 codes rms per lane, seed 51, metro at
       P = 8 (group ``control``). The equalizer outputs settle 5 symbols apart, beyond the
       ``(NTAPS - 1) / 4`` = 3 symbols that a shift of the lagging output alone removes
     - First frame start within 2^18 symbols
   * - ``top_acq_level48_first_s139``, ``top_acq_level48_first_s239``
     - As ``top_acq_level<L>_<mod>_s<n>`` for DP-QPSK at 48 codes rms per lane, seeds 139 and 239,
       metro at P = 8 (group ``control``). CMA starts before the first level window has ended
     - First frame start within 2^18 symbols
   * - ``top_conv_kept_fs``
     - DP-QPSK at 24 dB, reset registers, random static rotation, timing and carrier phase, seed 2,
       ACQ_START, metro at P = 8 (group ``control``). STATUS is read back to back from FOE on
     - STATUS.EQA_CONV stays set from the first read that shows it set in FOE through CPR and FS
       into TRACK, with no restart, and TRACK within 2^18 symbols
   * - ``top_campus_p64_acq_track4_p959``, ``_track4_level48``, ``_track4_cd0``
     - DP-QPSK on the campus build at P = 64 from reset registers with a fixed matrix and phases:
       24 dB at 959 ps/nm, 25 dB at 0 ps/nm and 48 codes rms, and 25 dB at 0 ps/nm (group
       ``target4_campus_p64``)
     - First frame start and TRACK within 2^18 symbols
   * - ``top_p64_acq_level<L>_m<mod>_s<n>``, ``top_campus_p64_acq_level<L>_m<mod>_s<n>``
     - As ``top_acq_level<L>_<mod>_s<n>`` at L = 24 and 48 codes rms per lane, the ends of the
       input range of the interface document, on the metro and campus builds at P = 64, seeds 1
       and 2 of each point
     - First frame start within 2^18 symbols
   * - ``top_p64_acq_qpsk7p3_t<t>_s<n>``
     - DP-QPSK at 7.3 dB from ACQ_START with reset registers, 0 ps/nm and the fixed matrix,
       timing and carrier phase of ``top_p64_acq_foe_entry_t<t>_s<n>``, metro build at P = 64,
       seeds 1 to 4 of each rotation
     - MON_FOE within 50 MHz of zero when STATUS first shows CPR, first frame start within 2^18
       symbols
   * - ``top_monitors``
     - DP-QPSK at 16 dB with 1 GHz offset, 100 ppm and 1,000 ps/nm
     - ACQ_LOCKED and CMT_DONE with W1C, MON_SNR within 0.5 dB of the value computed from
       MON_NVAR and equal to its conversion in the control unit specification, MON_CD equal to
       CD_TARGET, MON_TR within 25 ppm, MON_FOE with its sign within 1 % plus 1 MHz. The SNR
       against the channel is logged, because no tolerance is specified for it
   * - ``top_monitors_neg``
     - As ``top_monitors`` with -1.5 GHz, -150 ppm and -2,000 ps/nm
     - As ``top_monitors``
   * - ``top_interrupts``
     - CMA_TO = 1 during acquisition, then an ADC outage in TRACK with LOS_CFG = 0
     - ACQ_TIMEOUT with SEQ_INFO cause 4 from CMA to TR, FRAME_LOST without LOS and a restart
       toward FOE (cause 5, or cause 6 toward CMA when a divergence is not cured first), ``irq``
       and W1C for each, relock and frames in sequence
   * - ``top_irq_sources``
     - One run that raises SCAN_DONE (a scan of the single candidate 0), ACQ_LOCKED, CMT_DONE,
       CMT_LATE (a commit for the next frame), DP_RST_DONE and ACQ_RESTART (a soft reset),
       ACQ_TIMEOUT (CMA_TO = 1 after the soft reset), LOS and CMT_OVERDUE (an outage with a
       commit pending) and FRAME_LOST (an outage with LOS_CFG = 0)
     - For each source: ``irq`` high with only its bit enabled, low with IRQ_ENABLE clear and low
       with CTRL.IRQ_EN clear, the bit cleared by a write of one and ``irq`` low after it
   * - ``top_irq_pol_skew``
     - 40 ps of differential group delay at 12 dB (the channel of ``top_dgd``)
     - ``fs_sts_pol_skew`` non-zero during acquisition, then POL_SKEW as in ``top_irq_sources``
   * - ``top_irq_slip``
     - DP-QPSK at 16 dB in TRACK, the ADC samples of both polarizations turned by a quarter turn
       from a random cycle on
     - ``cpr_evt_slip`` pulses with CNT_CPR_FS.SLIP between one and two per pulse (it counts each
       polarization), SLIP as in ``top_irq_sources``, TRACK
       kept and frames in sequence
   * - ``top_divergence``, ``top_divergence_window1``
     - DP-QPSK at 16 dB in TRACK after the gear shift, MU_TRACK = 0 committed for a frame (far
       outside the stability bound of the adaptation unit), then the reset MU_TRACK restored by a
       commit, or by an immediate commit when no grid is left. The second run sets DIV_WINDOW to 1,
       so that the rollbacks are never close enough to restart
     - DIVERGE with MON_EQA above EQA_CFG.DIV_THRESH and CNT_EQA.ROLLBACK counting the
       ``eqa_evt_diverge`` pulses, ``irq`` and W1C as in ``top_irq_sources``, the adaptation unit
       equal to its model in every cycle through the rollbacks (each ``eqa_evt_diverge`` pulse in
       the cycle the model gives and every restored tap set equal to the model's snapshot), two rollbacks within DIV_WINDOW restarting from CMA with cause 6, TRACK again.
       Frames are compared from the second frame after MON_EQA is back under the threshold, in
       sequence, without error and without a slip
   * - ``top_long_cycle_swap``, ``top_long_cycle_swap_cd``
     - DP-QPSK at 20 dB with +200 ppm, CD_TARGET alternated between 0 and +20 ps/nm in TRACK
       (between 2,000 and 2,050 ps/nm over a channel at 2,000 ps/nm in the second run). The
       generator's request is held with CD_STEP.STEP_GAP = 65535 and released by a write of gap 0
       at an edge chosen from the state of the timing model, so that a block of P + 1 symbols is the
       last block of the old bank or the first block of the new bank at the timing-recovery input.
       The loop gains are set to 15 during each attempt, because with the recommended gains the
       proportional path moves that block by several cycles over the 110 cycles from the release
       to the new bank
     - Four coincidences (six in the second run), at least one of each kind, seen on
       ``pre_valid`` and ``cdc_bank`` with the symbol count of the timing model. Bank tags
       changing only at block boundaries, the front end, compensator, generator and timing
       recovery equal to their models in every cycle, one swap counted per step, frames in
       sequence without error, no slip
   * - ``top_adc_drops``
     - DP-QPSK at 14 dB, ``adc_valid`` low in 1 % of the cycles at random from TRACK on
       (``top_adc_drops_acq`` covers drops during acquisition)
     - CNT_NODATA equal to the dropped cycles, every LLR beat of eight frames equal to the
       closed-loop model, frames in sequence
   * - ``top_adc_drops_acq``
     - DP-QPSK at 14 dB, ``adc_valid`` low in 1 % of the cycles at random from ``rst_n`` on, and
       acquisition started by software with CD_TARGET loaded and ACQ_START. After four frames in
       TRACK a second ACQ_START, with ``adc_valid`` held low for LOS_CFG + 64 cycles halfway
       through SETTLE
     - SETTLE left within 16 cycles of the settle time after its timer started, with no loss of
       signal, first frame start within 2^18 symbols of the starting write, SEQ_INFO holding the
       ACQ_START restart alone, and every LLR beat equal to the closed-loop model with frames in
       sequence. After the outage STATUS.LOS and IRQ_STATUS.LOS set, SETTLE left within 16 cycles
       of the settle time after the first cycle with ``fe_nodata`` low, and no restart recorded
       for the loss of signal. CNT_NODATA equal to the dropped cycles
   * - ``top_settle_outage_relock``
     - ``top_adc_drops_acq`` without the random drops, continued through relock and four frames
     - The checks of ``top_adc_drops_acq``, and after relock every LLR beat equal to the
       closed-loop model with frames in sequence. Only the first frame after relock may skip
       ahead, past the frames sent during the restart
   * - ``top_acq_stall``
     - DP-QPSK at 12 dB, acquisition from ``rst_n`` with the reset sequencer times except
       CPR_TO = 8 (16,384 symbols) and with FOE_CFG.FINE_SHIFT = 15, so that fine tracking does
       not move the frequency word. The channel frequency steps by 100 MHz at the ADC 8,192
       symbols ahead of the end of the first coarse estimate window, so the word is off by most of
       the step when CPR is entered
     - ``seq_cpr_en`` high for exactly CPR_TO x 2048 / P + 1 cycles (CPR_TO x 2,048 symbols to
       within the one cycle of the step timer), SEQ_INFO with two restarts, the last a time-out
       (cause 4) from CPR to FOE, ACQ_TIMEOUT, ``seq_foe_go`` at the end of the restart gap, the
       first frame start within 2^18 symbols of the starting write, frames in sequence with a BER
       below 1e-4
   * - ``top_p64_acq_stall``
     - As ``top_acq_stall`` on the metro build at P = 64 (group ``target4_p64``), with
       SETTLE = 1 and CPR_TO = 4 so that the stall and the second estimate fit 2^18 symbols
     - As ``top_acq_stall``
   * - ``top_health_snr``
     - DP-QPSK at 12 dB. In TRACK, HEALTH is set with SNR_MIN 3 dB under the lower MON_SNR reading
       and FRAMES = 3, and only LOW_SNR is enabled. The channel Es/N0 drops to 3 dB for 12 frames
       with RESTART_EN clear, returns to 12 dB for 10 frames, and drops to 3 dB for 12 frames again
       with RESTART_EN set
     - First drop: ``irq`` with LOW_SNR, cleared by a write of one each time, again every FRAMES
       frames (to within 64 cycles), frame lock held while frame sync is enabled, no restart and
       TRACK throughout, no LOW_SNR after the SNR returns. Second drop: a restart with cause 8 from
       TRACK to CMA, LOW_SNR and ACQ_RESTART with ``irq``, a ``seq_eqa_init`` pulse, frame lock held
       up to the restart. Once the SNR is back: TRACK within 2^19 symbols, six frames in sequence
       with a BER below 1e-4 and both MON_SNR fields above SNR_MIN
   * - ``top_health_cd``, ``top_health_sop``
     - As the second drop of ``top_health_snr``, with RESTART_EN set from the start and the channel
       kept at 12 dB. In TRACK the channel's dispersion steps from 0 to 400 ps/nm (CD_TARGET stays
       0), or its polarization turns by 30 degrees, which DD at the tracking step follows only
       over many frames
     - MON_SNR under SNR_MIN while frame lock holds, then the checks of the second drop of
       ``top_health_snr``, with relock on the stepped channel
   * - ``top_health_enable``, ``top_health_enable_restart``
     - DP-QPSK at 25 dB, acquired to TRACK with the reset registers. HEALTH is written as
       0x00007000 (SNR_MIN above every reading, FRAMES = 0) for 10 frames, IRQ_STATUS is cleared,
       and HEALTH is written as 0x00087000 (FRAMES = 8 below the running count), or as 0x01087000
       with RESTART_EN, for 12 frames. Only LOW_SNR is enabled on ``irq``. The frame ticks are
       found from ``tr_valid``, ``tr_index`` and the grid as the current-frame logic computes them.
       ``top_campus_p64_health_enable`` runs the first on the campus build at P = 64 (group p64)
     - No LOW_SNR with FRAMES = 0. ``irq`` rises exactly 3 cycles after the first frame tick
       that reads the new HEALTH, so the event is in that tick. With RESTART_EN clear it rises again
       3 cycles after the ninth tick, and TRACK, ``grid_valid``, frames in sequence and
       SEQ_INFO hold. With RESTART_EN: SEQ_INFO with one restart, cause 8 from TRACK to CMA,
       ACQ_RESTART, ``seq_eqa_init`` in the 5th cycle after the event. HEALTH is then written back
       to its reset value, and TRACK follows within 2^19 symbols, with six frames in sequence with
       a BER below 1e-4 and no further restart
   * - ``top_cd_sweep``, ``top_cd_sweep_down``
     - DP-QPSK at 16 dB, the channel's dispersion stepped by 50 ps/nm every 800 cycles from -5,000
       to +5,000 ps/nm (and from +5,000 to -5,000 with -120 ppm). CD_TARGET is written for every
       step so that its swap meets the change of the channel
     - MON_CD.CURRENT taking every step in turn before the next one, ``grid_valid`` high in every
       cycle, TRACK throughout, one swap counted per step, frames in sequence without error, no
       slip

Results at ``P`` = 8 (metro) with the seeds of the control lists in ``tests/cases/``:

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
     - pass
     - 113 frames, no bit error in 1,749,888 bits, no slip
   * - ``top_acq_m*_cd*``
     - pass
     - worst 144,808 symbols (DP-16QAM at 0 ps/nm)
   * - ``top_acq_scan_cd*``
     - pass
     - worst 1,204,288 symbols (-3,700 ps/nm), 1,200 ps/nm in 1,201,528 and 4,900 ps/nm in
       1,202,896, with the estimates -3,810, 1,290 and 4,860 ps/nm (110, 90 and 40 ps/nm off),
       state CD for 1,061,712 to 1,062,264 symbols and every scan window clean (see Scan window).
       At the operating points DP-QPSK at 2,900 ps/nm chose 2,990 (first frame after 1,201,504
       symbols) and DP-16QAM at -1,900 ps/nm chose -1,940 (1,202,856 symbols). These runs are on
       RTL with the settle time of the scan window, on which all 16 runs of ``make target4`` at
       P = 8 passed in 142 s. On RTL with the window from the acknowledge the first three runs took
       1,137,360 to 1,140,096 symbols and chose -3,640, 1,120 and 4,860 ps/nm
   * - ``top_relock``
     - pass
     - relock in 151,160 symbols from SETTLE
   * - ``top_acq_foe_entry_t45``
     - pass
     - MON_FOE +2.81 MHz four cycles after STATUS showed CPR, first frame after 151,616 symbols
   * - ``top_acq_level28_*``, ``top_acq_level38_*``, ``top_acq_level45_*``
     - 22 pass, 3 fail
     - At 28 codes 8 of 8 pass (worst 151,576 symbols), at 38 codes 8 of 9 (worst 185,552) and at
       45 codes 6 of 8 (worst 163,608). ``top_acq_level45_qpsk_s1`` and ``_s4`` and
       ``top_acq_level38_16qam_s5`` give no frame within 2^18 symbols and are still in FS at the
       limit with FS_STATUS.POL_SKEW at -6, -6 and +4 and one singularity in CNT_EQA.SING. Seed
       116 of ``_s5`` is the one of 16 seeds tried at 38 codes for DP-16QAM that missed, and at
       45 codes DP-QPSK 2 of 8 seeds tried missed. At most 2,195 lane samples of about 2.4
       million clip at 45 codes
   * - ``top_reset_traffic``, ``top_soft_reset``, ``top_commit_corners``, ``top_monitors``,
       ``top_interrupts``
     - pass
     - relock after ``rst_n`` in 154,288 symbols and after the soft resets in 139,240, MON_TR
       101.8 ppm for 100 ppm, MON_FOE 999.9 MHz for 1 GHz, the SNR monitor 0.94 dB below the
       channel at 16 dB
   * - ``top_reset_pulse_dmap``
     - pass
     - pulse at cycle 19,663, relock in 140,432 symbols, then 2,065 demapper beats and 4
       noise-variance estimates of each polarization equal to the model (NVAR near 2,100). Seeds
       34 and 35, run once outside the list, pass the same way. On a harness with mutant ``m10``
       the first estimate after the pulse reads 2,177 against 2,171 (seed 33) and 2,174 against
       2,169 (seed 35)
   * - ``top_monitors_neg``
     - pass
     - MON_FOE -1,500.2 MHz for -1.5 GHz, MON_TR -149.8 ppm for -150 ppm, MON_CD -2,000, the SNR
       monitor at 15.81 dB (MON_NVAR 911 and 915) for a channel at 16 dB
   * - ``top_long_cycle_swap``, ``top_long_cycle_swap_cd``
     - pass
     - four coincidences in four attempts (two of each kind), 47 of 29,559 blocks with 9 symbols,
       6 swaps, 25 frames without error. At 2,000 ps/nm six in six attempts, 8 swaps, 49 frames
       without error
   * - ``top_divergence``, ``top_divergence_window1``
     - pass
     - first rollback 804 cycles after MU_TRACK = 0 took effect, with MON_EQA 65,535 against the
       threshold of 32,768. A second rollback within the window restarted from TRACK to CMA (cause
       6), the restoring commit was sent late after relock, and the adaptation unit matched its
       model over 39,068 beats. With DIV_WINDOW = 1 two rollbacks and no restart, the restoring
       commit on time, and the model matched over 34,169 beats
   * - ``top_irq_sources``, ``top_irq_pol_skew``, ``top_irq_slip``
     - pass
     - 13 sources. The skew was 1 symbol, and the quarter turn gave one slip pulse that
       CNT_CPR_FS.SLIP counted twice
   * - ``top_adc_drops``
     - pass
     - 64 cycles without data, 4,159 beats and 8 frames equal to the model, 627 bit errors in
       109,368 bits
   * - ``top_adc_drops_acq``
     - pass
     - SETTLE left 1,020 to 1,026 cycles after its timer started and after the 323-cycle outage,
       551 no-data cycles in all, 2,445 beats and 5 frames equal to the model
   * - ``top_settle_outage_relock``
     - pass
     - SETTLE left 1,023 to 1,026 cycles after the outage ended, TRACK at cycle 39,405, 4,567
       beats and 9 frames equal to the model, 8 frames in sequence without a bit error
   * - ``top_acq_stall``
     - pass
     - CPR entered 1,064 cycles after the step and held for 2,049 cycles (16,392 symbols against
       CPR_TO x 2,048 = 16,384), FOE again from 144,528 symbols, TRACK at 221,272 and the first
       frame after 223,824 symbols, 4 bit errors over the first four frames, SEQ_INFO 0x00020564
   * - ``top_p64_acq_stall``
     - pass
     - run alone on the P = 64 metro harness, seed 101: CPR held for 129 cycles (8,256 symbols
       against CPR_TO x 2,048 = 8,192), FOE again from 165,184 symbols, TRACK at 246,784 and the
       first frame after 250,240 symbols, no bit error over the first four frames
   * - ``top_health_snr``
     - pass
     - MON_SNR 11.88 and 12.06 dB in TRACK, SNR_MIN 8.88 dB. At 3 dB MON_SNR reads 4.5 to 5.1 dB,
       LOW_SNR came three times 3 frames apart in the first drop without a restart or a loss of
       frame lock, and the second drop restarted 1,892 cycles after it began (SEQ_INFO
       0x00020498). Relock 150,504 symbols after the SNR returned, 3 bit errors in 78,120 bits
   * - ``top_health_cd``, ``top_health_sop``
     - pass
     - MON_SNR fell to 4.9 dB (dispersion) and 5.6 dB (polarization) and the restart came 2,018
       cycles after the step in both, with frame lock held. Relock on the stepped channel in
       156,448 symbols, 2 (dispersion) and 4 (polarization) bit errors in 78,120 bits. Run by hand with FRAMES = 0, MON_SNR stayed
       under SNR_MIN for about 23 frames after the dispersion step and 7 after the polarization
       step before DD brought it back to 11.9 and 12.1 dB, with frame lock held for 60 frames. A
       step of 600 or 800 ps/nm loses frame lock (a restart with cause 5) before FRAMES low
       frames
   * - ``top_health_enable``, ``top_health_enable_restart``
     - pass
     - MON_SNR 24.5 to 25.2 dB against SNR_MIN 0x7000. The write of FRAMES = 8 executed in cycle
       23,737 and the next frame tick came in cycle 24,192, with ``irq`` in cycle 24,195 in both
       runs and again in cycle 28,290 with RESTART_EN clear. With RESTART_EN, SEQ_INFO
       0x00020498 and relock in 156,192 symbols, no bit error in 78,120 bits.
       ``top_campus_p64_health_enable`` passes on the campus P = 64 harness, run alone with the
       options of its line: the write executed in cycle 3,202, the tick came in cycle 3,223 and
       ``irq`` in cycles 3,226 and 3,738. The same options with RESTART_EN, run by hand there,
       restarted with SEQ_INFO 0x00020498 and relocked in 170,304 symbols. The metro P = 64 build
       has not run the line
   * - ``top_commit_outage_jump``
     - pass
     - commit for frame 12,425 applied late at frame 45,272 (32,847 frames on), relock in 155,352
       symbols
   * - ``top_commit_long_outage``
     - not run
     - see below
   * - ``top_cd_sweep``, ``top_cd_sweep_down``
     - pass
     - 200 steps each, MON_CD at the new value within 351 cycles of the write, 360 frames and no
       bit error in 5,609,016 bits each, no slip

``top_commit_long_outage`` simulates about 16.8 million cycles at ``P`` = 8, because the control
unit counts the frames of an outage from the clock at 512 cycles per frame and no register
shortens the count. A run with a 2,000-frame outage and a numbering jump of 30,800 frames
(``+outage_frames=2000 +jump_frames=30800``, seed 33) passed in 432 s of processor time for about
1.07 million cycles, about 2,500 cycles per second. The full test therefore needs about two hours
of processor time, so it forms the group of ``make outage`` (with a time limit of 8 hours) and has
not been run on the documented RTL. ``top_commit_outage_jump`` in ``make test`` reaches the same
send decision in 21 s of processor time.

On the campus build at P = 64 (``OPT_FAST=-O0``, runs of ``target4_campus_p64`` by hand, two at
a time) every ``top_campus_p64_acq_foe_entry_t45_s<n>`` failed. The first entry to CPR read
-2,810.9, +3,797.2, +3,725.3, -3,607.2, +3,288.1, +3,788.6, +289.7 and -2,743.1 MHz, CPR timed out
and no frame came within 2^18 symbols. At t = 2.333 six runs passed at -9.8, +10.0, +0.3, -47.2,
-15.3 and -49.4 MHz with the first frame after 144,256 to 159,296 symbols, and ``_s5`` and
``_s6`` failed at -148.5 and +929.5 MHz without a frame within 2^18 symbols. The metro lines of
``target4_p64`` were not run. Group ``target4`` at P = 8, run with 42 lines (those of the table
without the lines at 24 and 48 codes), gave 39 passes and the three failures above in 345 s, and
its other lines gave the figures of the table.

A load made while the sequencer is in CD reaches its target in one step whatever STEP_MAX is, so
the acquisition tests do not depend on it. Run by hand with ``+step_max=100``, DP-QPSK at +5,000
and DP-16QAM at -5,000 ps/nm delivered their first frame after 140,792 and 144,808 symbols.

The harness is compiled with ``OPT_FAST=-O1``. The groups then take 313 s (``control``), 105 s
(``target3``) and 312 s (``target4``) of wall time, two tests at a time, after a build of about 15
minutes on a loaded machine. At ``-O0`` the model runs about ten times slower. ``make test`` runs
the ``control`` and ``target3`` groups. The two dispersion sweeps run about 200,000 cycles each and took
157 and 169 s on a quiet machine and 236 s on a loaded one, above the budget of a test in
``make test``, so they form their own group (``make sweep``).

False slips
~~~~~~~~~~~

``make slips`` runs the four ``top_slips_*`` tests of ``tests/cases/slips.txt``. Each acquires
DP-QPSK at Es/N0 7.3 dB on an AWGN channel without other impairments, leaves out the first three
frames after TRACK and then counts CNT_CPR_FS.SLIP over 1,200 frames. The channel has no phase
slip, so every count is a slip that the receiver made or declared on its own. The counter counts
each polarization, so one slip of both polarizations counts twice. The target sums the counts and
gives the one-sided 95% Poisson bound. The four runs took 195 to 226 s each and 428 s of wall
time at two jobs, too long for ``make test``.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Figures
   * - ``top_slips_1`` to ``top_slips_4``
     - PASS
     - 0, 0, 4 and 2 slips in 1,200 frames each, BER 1.147e-2 to 1.152e-2, every frame in
       sequence and TRACK held
   * - total
     -
     - 6 slips in 4,800 frames, 1.25e-3 per frame, below 2.47e-3 per frame at 95% confidence

The runs do not tell a slip of the phase estimate that was corrected from one that the pilots
declared falsely. The BER of the two runs with slips is within the spread of the two without.

Monitor accuracy
~~~~~~~~~~~~~~~~

The ``top_monitor_*`` tests in ``make control`` check the monitors against the tolerance table
of the control unit specification. Each acquires on a channel with dispersion, frequency and
sampling offset, leaves out the first three frames after TRACK and then reads the monitors once
per frame over four frames. The SNR reference is the decision-point SNR of the frame that the
reading belongs to. The harness reads the demapper input (``fs_*``) at every beat, places each
lane in its frame with the published grid and compares it with the transmitted symbol of the same
position and polarization. Frame sync applies the published swap and conjugation and the
carrier-phase unit the published quadrant ahead of that port, so input X is compared with
transmitted X, and a frame whose least-squares factor is below 0.5 fails the test. MON_NVAR must
equal the estimate that the demapper rule gives from the same symbols, which ties the reading to
its frame. The expected range is the reference plus the nearest-point bias at the reference SNR,
computed by numerical integration, with four standard deviations of the estimate. The channel
Es/N0 is printed beside it. The expected frequency word is the channel offset per received symbol.
A miss is reported on a ``MISS`` line with the stimulus, the expected range and the value seen,
and every reading is checked before the test fails. The five tests take about 8 s each.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Figures
   * - ``top_monitor_qpsk_7p3`` (1 GHz, 100 ppm, 1,000 ps/nm)
     - PASS
     - SNR from MON_NVAR 7.17 to 7.34 dB for a decision-point SNR of 7.01 to 7.14 dB (channel
       7.3 dB, bias +0.17 dB), MON_SNR 7.50 to 7.69 dB, MON_FOE 999.756 to 999.932 MHz for
       999.845 MHz, MON_TR 97.8 to 100.2 ppm
   * - ``top_monitor_qpsk_12`` (-2 GHz, -150 ppm, -1,500 ps/nm)
     - PASS
     - SNR from MON_NVAR 11.54 to 11.81 dB for 11.66 to 11.88 dB (channel 12 dB), MON_SNR 11.88
       to 12.06 dB, MON_FOE -2,000.405 to -2,000.288 MHz for -2,000.355 MHz, MON_TR -151.5 to
       -148.8 ppm
   * - ``top_monitor_qpsk_16`` (2.4 GHz, 200 ppm, 2,500 ps/nm)
     - PASS
     - SNR from MON_NVAR 15.63 to 15.77 dB for 15.57 to 15.74 dB (channel 16 dB), MON_SNR 15.81
       to 16.00 dB, MON_FOE 2,399.535 MHz for 2,399.465 MHz, MON_TR 197.5 to 201.8 ppm
   * - ``top_monitor_16qam_14`` (500 MHz, 50 ppm, -500 ps/nm)
     - PASS
     - SNR from MON_NVAR 13.93 to 14.18 dB for 13.72 to 13.89 dB (channel 14 dB, bias +0.30 dB),
       MON_SNR 14.31 to 14.50 dB, MON_FOE 499.948 to 500.006 MHz for 499.920 MHz, MON_TR 46.0 to
       51.1 ppm
   * - ``top_monitor_16qam_20`` (-1 GHz, -200 ppm, 1,500 ps/nm)
     - PASS
     - SNR from MON_NVAR 19.39 to 19.55 dB for 19.37 to 19.52 dB (channel 20 dB), MON_SNR 19.75
       to 19.94 dB, MON_FOE -1,000.232 to -1,000.173 MHz for -1,000.255 MHz, MON_TR -201.3 to
       -199.3 ppm

MON_CD.CURRENT equals the loaded dispersion in every reading, MON_NVAR equals the demapper rule
and MON_SNR the conversion of MON_NVAR in every reading. The SNR from MON_NVAR less the bias lies
within -0.16 to +0.10 dB of the decision-point SNR in all 40 readings. The least-squares factor of
the demapper input is 0.986 to 1.016, which moves a reading by up to 0.14 dB against the nominal
levels. The decision-point SNR lies 0.12 to 0.43 dB below the channel Es/N0 for DP-QPSK at 7.3 to
16 dB, 0.11 to 0.28 dB for DP-16QAM at 14 dB and 0.48 to 0.63 dB for DP-16QAM at 20 dB. That loss
is the receiver's own noise. Checked against the channel Es/N0 with an allowance of 0.2 dB for
that loss, ``top_monitor_16qam_20`` fails.

The bounds against the channel Es/N0 in the tolerance table rest on the port readings below. They
are taken with the monitor accuracy test of the harness by ``bash dv/top/run_control.sh
monitor_ports`` on the metro build at P = 8 and ``bash dv/top/run_control.sh
monitor_ports_campus_p64`` on the campus build at P = 64, which run the lines of
``tests/cases/monitor_ports.txt`` and ``tests/cases/monitor_ports_campus_p64.txt`` by hand and are
part of no make target or CI. Every run starts from reset registers with the channel dispersion in
CD_TARGET, on an AWGN channel at 32 codes RMS with a random static polarization rotation, timing
phase and carrier phase. The dispersion takes both signs across the range of the variant (500 to
4,900 ps/nm on the metro build, 100 to 980 ps/nm on the campus build), with frequency offsets of up
to 2.33 GHz and sampling offsets of up to 198 ppm of either sign. The harness reads MON_NVAR and
MON_SNR once per frame over six frames, from the fourth frame that reaches the demapper input whole
after STATUS shows TRACK, half a frame after the last data beat of the frame (``+read_after=0.5``).
DP-QPSK at 7.3 dB on the campus build was run eight times and every other point four times, which
gives 96 and 48 readings. A range runs from the lowest to the highest reading of either polarization
less the channel Es/N0, as the group prints it.

.. list-table::
   :header-rows: 1

   * - Build
     - Point
     - MON_NVAR against the channel
     - MON_SNR against the channel
   * - metro, P = 8
     - DP-QPSK, 7.3 dB
     - -0.25 to +0.29 dB
     - +0.01 to +0.57 dB
   * - metro, P = 8
     - DP-QPSK, 16 dB
     - -0.67 to 0.00 dB
     - -0.56 to +0.38 dB
   * - metro, P = 8
     - DP-16QAM, 13.9 dB
     - -0.18 to +0.23 dB
     - +0.23 to +0.60 dB
   * - metro, P = 8
     - DP-16QAM, 22 dB
     - -1.27 to -0.54 dB
     - -1.12 to -0.38 dB
   * - campus, P = 64
     - DP-QPSK, 7.3 dB
     - -0.08 to +0.70 dB
     - +0.20 to +1.01 dB
   * - campus, P = 64
     - DP-QPSK, 9.5 dB
     - -0.43 to +0.26 dB
     - -0.25 to +0.50 dB
   * - campus, P = 64
     - DP-QPSK, 16 dB
     - -0.60 to -0.08 dB
     - -0.38 to +0.19 dB
   * - campus, P = 64
     - DP-16QAM, 13.9 dB
     - -0.21 to +0.28 dB
     - +0.23 to +0.60 dB
   * - campus, P = 64
     - DP-16QAM, 22 dB
     - -2.04 to -0.65 dB
     - -1.69 to -0.56 dB

The readings follow the decision-point SNR, whose loss against the channel grows towards the top of
each range. The highest readings come from the first frames read on the campus build, where the
least-squares factor of the demapper input is down to 0.90 at DP-QPSK 7.3 dB and 0.93 at 9.5 dB in
the fourth frame after TRACK, against 0.97 or more on the metro build. At DP-QPSK 7.3 dB the campus
readings of MON_NVAR fall from +0.42 to +0.70 dB in that frame to -0.08 to +0.34 dB in the eighth
and ninth. Because the decision-point tolerance of the table does not allow for the factor, 60 of
the 96 MON_NVAR readings and 38 of the MON_SNR readings at that point lie above it, by up to 0.52 dB
(MON_NVAR) and 0.31 dB (MON_SNR), as do five MON_NVAR and two MON_SNR readings at DP-QPSK 9.5 dB on
the campus build. One reading of DP-16QAM at 13.9 dB lies 0.01 dB above it on the campus build, and
one 0.03 dB below it on the metro build. MON_TR reads 16.8 and 19.5 ppm from the channel in two
campus runs at DP-QPSK 7.3 dB, against its tolerance of 12 ppm. MON_NVAR equals the demapper rule
and MON_SNR the conversion of MON_NVAR in every reading.

The test that reads the monitors in CI is ``top_monitor_*`` in ``make control``, which ``make
test`` also runs, on the metro build at P = 8 alone. It covers DP-QPSK at 7.3, 12 and 16 dB and
DP-16QAM at 14 and 20 dB with one dispersion and offset each and four frames, and it checks the
readings against the decision-point SNR and not against the channel Es/N0. No CI test checks a
reading against the channel Es/N0, and the metro build at P = 64 and the campus build at P = 8
have no port readings.

Joint phase search under a moving Y phase
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Review item R2 of ``doc/design_review.rst`` is measured by ``top_phase_move_16qam`` and
``top_phase_ramp_16qam`` in ``make control`` (about 30 s each). Each runs DP-16QAM at 13.9 dB on
the metro P = 8 harness (seed 51, no other impairment) twice, with the same records up to the
start of the move, because the gain of the ADC model is taken over the first 2^17 symbols. The
phase of transmitted Y moves against X from the first of the 64 measured frames, two frames after
TRACK. The BER of the 64 frames with the move is compared with the BER of the same frames without
it, each turned into Es/N0 by theory, and more than 0.05 dB of penalty fails the test. The
harness counts slips in two ways. CNT_CPR_FS.SLIP is read from one frame before the measured
frames to their end, and the quadrant of every 32-symbol window of the demapper input against the
transmitted symbols must stay the same. The Y offset of the carrier-phase unit, modulo a quarter
turn, is read from the difference between the rotations applied to Y and to X in each window
(carrier-phase input against output). The step of the window phase reports at a move is the
difference of their means over 64 cycles on each side of the cycle 44 cycles before the move shows
at the output, with 16 cycles left out on each side. The other rows were run by hand with
``+rise_frames`` and ``+seed``. The rates are those of a frequency difference between the
polarizations.

.. list-table::
   :header-rows: 1

   * - Move of the Y phase
     - BER without and with the move
     - Penalty
     - Offset moves
     - Report step at a move
     - Phase error of 32-symbol windows at the demapper input (X, Y)
   * - none
     - 1.121e-2
     -
     - 0
     - 0.010 rad rms away from moves
     - 0.030, 0.030 rad rms
   * - 0 to a quarter turn and back, 4 frames each way (469 kHz, ``top_phase_move_16qam``)
     - 1.121e-2, 1.991e-2
     - 1.006 dB
     - 102
     - 0.092 rad against the move
     - 0.100, 0.100 rad rms, frame mean up to 0.136 rad
   * - the same with seed 52
     - 1.113e-2, 1.602e-2
     - 0.612 dB
     - 112
     - 0.077 rad
     - 0.084, 0.085 rad rms
   * - 0 to a quarter turn and back, 16 frames each way (117 kHz)
     - 1.121e-2, 1.274e-2
     - 0.207 dB
     - 28
     - 0.093 rad
     - 0.052, 0.051 rad rms
   * - 0 to a quarter turn over 64 frames (29 kHz)
     - 1.121e-2, 1.223e-2
     - 0.140 dB
     - 4
     - 0.091 rad
     - 0.043, 0.043 rad rms
   * - steady ramp of 1/64 turn per frame (117 kHz, ``top_phase_ramp_16qam``)
     - 1.121e-2, 1.209e-2
     - 0.121 dB
     - 31
     - 0.090 rad
     - 0.043, 0.043 rad rms

The table was measured on RTL without the sign product of the front-end correlation. With it
``top_phase_move_16qam`` gave 1.150 dB and ``top_phase_ramp_16qam`` 0.252 dB (``make control``),
and with the step gear of the DC removal as well 0.772 dB and 0.176 dB (``make test`` in the CI
run of the documented RTL), while the ramp gives 0.109 and 0.090 dB with seeds 52 and 53 against 0.186 and 0.142 dB without
it, so the penalty of a moving phase varies with the seed by more than the front end moves it.

No run has a slip, by CNT_CPR_FS or by the quadrant of the demapper input, and the sequencer stays
in TRACK with every frame in sequence. At an offset move both phase reports step by 0.077 to
0.093 rad on average against the move, close to half the coarse step of pi/16 (0.098 rad), as R2
states. The X output, whose phase does not move in the channel, takes about the same phase error
as Y, because the shared estimate lies between the two minima, and the decision-directed
equalizer does not turn Y fast enough to keep the offset still. Every moving run misses the
0.05 dB limit, so both tests are listed as known failures. R2 stays open in the reference model
and the RTL.

Scan window
~~~~~~~~~~~

The acquisition runs with the blind scan (``top_acq_scan_cd<D>`` and
``top_p64_acq_scan_cd<D>_s<n>``) check the metric window of every scan candidate. The generator
model runs beside the design on the design's generator inputs, and ``cdg_swap_req``,
``cdg_wr_en``, ``cdg_sts_cd_current``, the busy, scan busy and scan done flags and
``cdg_sts_scan_best`` must equal the model's in every cycle. A window that closes early or late
moves the judgement, the next request or the best candidate, so the model's windows stand for the
design's. For each tone update that the model adds to a candidate's metric, the check then reads
the compensator words that timing recovery computed it from. With the first-step offset ``Ttr``
and the sub-block of ``8*NB`` cycles of the timing recovery document, the update in cycle ``u``
reads the input words of cycles ``u - Ttr - 3 - 8*NB`` to ``u - Ttr - 2`` (84 words at P = 8,
28 at P = 64). Each of them must be valid and come from a block fed after the candidate's swap and
before the next one, which the check follows by counting the changes of ``cdc_bank`` on the valid
words and the swap acknowledges. The first valid word after reset belongs to the last
acknowledged swap of its bank, because no block is valid before the first swap. The run also
requires one window for each candidate of the scan range and at least one update in every window,
and it fails when a probed wire is missing.

The generator model opens each window the settle time ``SD`` after the acknowledge, as the
generator document gives it (138 cycles at P = 8, 74 at P = 64). The model check
``cdg_scan_budget`` holds the counted cycles, the request lead, the swap wait and the scan length
to the document's table, and ``scan_closed_loop_p64`` applies the same word check to the closed-loop
model. There all 256 updates of the eight windows at each of the three dispersions read the
candidate's own words. In a scratch copy of the model a settle time of 73 cycles let 4 of the 256
updates read words of the previous bank and a window from the acknowledge 80, so 74 cycles is the
shortest settle time that keeps them clean.

.. list-table::
   :header-rows: 1

   * - RTL and model
     - Runs
     - Result
   * - Window from the acknowledge, P = 8, generator model with the same window
     - ``top_acq_scan_cd<D>``, all three
     - fail, 126 of the 1,888 counted updates of each run read words of the previous bank (the
       last 133 cycles after an acknowledge). The first update from the candidate's own words
       came 141 to 197 cycles after the acknowledge
   * - Window from the acknowledge, P = 8, generator model with the settle time
     - ``top_acq_scan_cd1200``
     - fail, ``cdg_sts_scan_best`` differs from the model in datapath cycle 3,414 (model 0,
       design -5,000), when the design judges the first candidate before the settle time and the
       window have passed
   * - Settle time, P = 8
     - ``top_acq_scan_cd<D>``, all three
     - pass, 32 updates in each of the 59 windows, none from another bank, the first 189 to 197
       cycles after the acknowledge
   * - Window from the acknowledge, P = 64
     - ``top_p64_acq_scan_cd1200_s1``
     - fail, 531 of the 1,888 counted updates read words of the previous bank (the last 72 cycles
       after an acknowledge, the first clean one 80 cycles after it), first frame after 1,400,384
       symbols. The closed-loop model with that window counts 80 of 256 updates from the previous
       bank
   * - Settle time, P = 64
     - ``top_p64_acq_scan_cd<D>_s1`` and ``_s2`` of ``target4_p64``
     - pass, 32 updates in each of the 59 windows, none from another bank, the first 74 to 81
       cycles after the acknowledge. See Results with the settle time of the scan window

Results with the settle time of the scan window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The metro harness at ``P`` = 64 was built from the RTL with the settle time of the scan window
(verilated and compiled in 658 s). Seeds 1 and 2 of the three scan points of ``target4_p64`` ran
two at a time, each in 389 to 417 s. Seeds 3 to 8 of the scan points and the runs with known
dispersion have not run on this RTL.

.. list-table::
   :header-rows: 1

   * - Point (DP-QPSK at 12 dB)
     - Seed 1, first frame (symbols)
     - Seed 2, first frame (symbols)
     - Chosen (ps/nm)
   * - -3,700 ps/nm
     - 1,651,584
     - 1,653,056
     - -3,810 and -3,640
   * - +1,200 ps/nm
     - 1,658,432
     - 1,651,520
     - 1,290 in both
   * - +4,900 ps/nm
     - 1,644,672
     - 1,645,696
     - 4,860 in both

All six pass. The worst run (+1,200 ps/nm, seed 1) reaches its first frame after 1,658,432 symbols,
below the 1,661,184 derived in the generator document, and keeps 438,720 symbols of the 2^21-symbol
limit. State CD lasted 1,444,352 to 1,445,824 symbols, which agrees
with the 1,444,608 symbols of ``cdg_scan_budget`` to within the two polls of 1,024 symbols that
bound it. The
scan chose the second nearest candidate at -3,700 ps/nm with seed 1 (110 ps/nm off) and at
+1,200 ps/nm with both seeds (90 ps/nm off), inside the one step that MON_CD.SCAN_BEST allows.

Campus build
------------

The campus build has no dispersion compensator and no coefficient generator. Its 31-tap equalizer
absorbs the channel dispersion (up to +-1,000 ps/nm) and the sequencer goes from SETTLE straight to
TR. The dispersion and scan fields stay mapped and follow the campus rule of the register map
(Campus variant): they read zero and a write returns OKAY and changes nothing. CD_TARGET is the
exception. It reads back as written and sets the lag of the campus clock tone, which timing
recovery loads while ``seq_tr_en`` is low. The dispersion tests therefore write the channel
dispersion to CD_TARGET before ACQ_START or the commit that starts acquisition, as a driver shared
with metro would, and check that it reads back. The closed-loop model reads ``ctl_cd_target`` from
the design in both variants.

``dv/top/run_campus.sh`` (``make test-campus``) builds ``rtl/sbr_campus_p8.f`` through
``run_top.sh``, reports the standard tests with ``top_campus_`` in place of ``top_``
(``top_campus_awgn_qpsk``), runs the tests below, ``CAMPUS_JOBS`` (6) at a time, and tallies the
failures against ``dv/tests/known_failures.txt``. The impairment tests of ``accuracy.txt``
run as well, except the dispersion tests beyond +-1,000 ps/nm. ``run_campus.sh short`` builds the
harness and runs only ``top_campus_regmap``, ``top_campus_cd_p500``, ``top_campus_cd_p1000``,
``top_campus_mod_switch``, ``top_campus_taps_step`` and ``top_campus_latency``, which is the
campus group of ``make test``. ``top_campus_cd_p1000`` took 46 s alone on a loaded machine.
The campus harness builds in about 6 minutes with two jobs on a loaded machine (40 s when only the
testbench changed), and the short group then takes about 2 minutes at ``CAMPUS_JOBS=2``.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass criteria
   * - ``top_campus_cd_0``, ``top_campus_cd_p500``, ``top_campus_cd_m500``,
       ``top_campus_cd_p1000``, ``top_campus_cd_m1000``
     - DP-QPSK at Es/N0 12 dB with 0, +500, -500, +1,000 and -1,000 ps/nm. After ``rst_n``,
       CD_TARGET is written with the channel dispersion and then CTRL.ACQ_START.
     - First frame within 2^18 symbols of the start, 4 frames measured in sequence, every LLR beat
       equal to the closed-loop model (``+chain=1``), FS_LOCK still set at the end, BER at most
       1e-3
   * - ``top_campus_cd_16qam_m500``, ``top_campus_cd_16qam_p1000``
     - DP-16QAM at 18 dB with -500 and +1,000 ps/nm. CD_TARGET is written, then SHADOW with
       MOD = 1 and an immediate commit.
     - As above
   * - ``top_campus_mod_switch``, ``top_campus_taps_step``
     - The target 3 runs of ``top_mod_switch`` and ``top_taps_step`` on the campus build. The tap
       count steps from 30 down to 0 and back to 31, one commit per step. ``+track_steps=1`` adds
       five commits of MU_TRACK, because MU_ACQ does not act once DD uses the tracking step.
     - As for metro: no frame missing or repeated, zero slips, no bit error in
       ``top_campus_taps_step``, and the switching error rate within the reference run
   * - ``top_campus_regmap``
     - Reads after ``rst_n``, then all-ones and random writes to CD_TARGET, CD_STEP, SCAN_RANGE,
       SCAN_STEP, SEQ_TO0, SEQ_TO1, IRQ_ENABLE, MON_CD and CNT_SWAP and to CTRL.SCAN_EN. Then
       CD_TARGET at -32 ps/nm (lag 0), CD_TO and SCAN_TO of one unit and CTRL.SCAN_EN with
       ACQ_START on DP-QPSK at 12 dB until TRACK, a write of 500 ps/nm (lag 8) in TRACK, 2,000
       cycles, and a second ACQ_START followed by 3,000 cycles. The closed-loop model runs
       throughout.
     - Every write to a read-write field returns OKAY and MON_CD and CNT_SWAP return SLVERR. The
       campus fields read zero at every step, CD_TARGET reads back bits [15:0] and drives
       ``ctl_cd_target`` with them after every write, and the other fields of SEQ_TO0, SEQ_TO1,
       IRQ_ENABLE and CTRL read back as written. STATUS never shows CD_BUSY, SCAN_BUSY or
       SCAN_DONE, the states run SETTLE, TR, CMA without CD, IRQ_STATUS shows neither SCAN_DONE
       nor ACQ_TIMEOUT, and the write in TRACK restarts nothing. Every LLR beat up to the second
       ACQ_START and the timing recovery output to the end equal the model, so the lag holds in
       TRACK and loads at the new acquisition.
   * - ``top_campus_registers``
     - The ``top_registers`` sequence on the campus build
     - As in metro, with the campus fields at zero in the reset values and the write masks
   * - ``top_latency`` (both variants, run by ``run_top.sh``)
     - DP-QPSK at 12 dB without dispersion, ACQ_START, 3 frames
     - Latency of the first data symbol of every frame within the documented range below

Theory gives a BER of 3.4e-5 for DP-QPSK at 12 dB and 1.4e-4 for DP-16QAM at 18 dB. The limit of
1e-3 is a sanity bound, met by DP-QPSK theory at about 9.8 dB, and it is no accuracy target. The dispersion tests accept ``+model=1``, which runs the unit
models on the design's buses as in ``top_model_<unit>`` and prints how far each unit matched,
``+acq_symbols`` for a longer acquisition window and ``+frame_trace=1``, which prints the bit
errors and MON_NVAR of every frame. When ``+acq_symbols`` or ``+frames`` lengthens the run, the
channel record of the four-frame run at 2^18 symbols is repeated sample for sample and then
continued at the same gain. A channel generated at the longer length would differ from it by one
code in a few dozen samples, because the dispersion filter and the gain depend on the record
length, and such a difference is enough to change the course of an acquisition.

Latency
~~~~~~~

Latency is counted from the cycle in which the on-time sample of a symbol is at the ADC ports
(transmitted symbol i is in block floor(i / P)) to the cycle in which the LLR beat carrying it is
on the LLR port. The test follows the first data symbol of every frame (frame position 65), which
is slot 0 of the first beat of the frame. The figure of the interface specification (Latency) is the
sum of the unit latencies below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Path
     - Metro (cycles)
     - Campus (cycles)
   * - ``sbr_fe``
     - ADC block to output
     - 11
     - 11
   * - ``sbr_cdc``
     - input word to output word (LAT)
     - 108
     - none
   * - ``sbr_tr``
     - input block to the earliest beat that holds it
     - 9
     - 9
   * - ``sbr_eq``
     - ``tr_valid`` to ``eq_valid``
     - 15
     - 16
   * - ``sbr_foe``
     - ``eq_*`` to ``foe_*``
     - 7
     - 7
   * - ``sbr_cpr``
     - ``foe_*`` to ``cpr_*`` (20 + 256 / P + 4)
     - 56
     - 56
   * - ``sbr_fs``
     - ``cpr_*`` to ``fs_*``
     - 2
     - 2
   * - ``sbr_dmap``
     - input beat to the output beat it completes
     - 9
     - 9
   * - Sum at P = 8
     -
     - 217
     - 110

The position of the symbol in its beats adds up to 5 cycles, so the test accepts the sum plus 0 to
5 cycles. The elastic buffer can hold the symbol for one more beat, the equalizer delay D can move
it into the next beat, the demapper sends the beat only when data index P - 1 has arrived, and a
cycle without a beat (one in W at the nominal rate) can fall into any of these.

Campus results
~~~~~~~~~~~~~~

Measured at P = 8 with the seeds of ``tests/cases/top.txt`` and the campus lists, one process per test.
The rows of ``top_campus_model_<unit>``, ``top_campus_regmap``, ``top_campus_dgd``,
``top_campus_dgd_2p5``, ``top_campus_cd_p500``, ``top_campus_cd_p1000``, ``top_campus_cd_m1000``
and ``top_campus_cd_16qam_p1000`` come from RTL in which the campus determinant takes its power
parts from the campus detector. The rows of ``top_campus_registers``, the other dispersion tests,
``top_campus_latency``, ``top_campus_mod_switch`` and ``top_campus_taps_step`` come from RTL with
the lagged clock tone and the determinant detector, whose determinant does not take its power
parts from the detector. The other rows come from RTL without the lagged clock tone and the
determinant detector, unless the row or the text below names its RTL.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Figures
   * - Channel self-checks
     - 11 PASS
     -
   * - ``top_campus_smoke``
     - PASS
     - two initial states give identical outputs, first LLR beat at cycle 17,375
   * - ``top_campus_registers``
     - PASS
     - reset values, write masks and read-back with the campus rule, CD_TARGET live
   * - ``top_campus_model_<unit>``
     - PASS for fe, tr, eq, eqa, foe, cpr, fs and dmap
     - 2,188 dmap beats by cycle 20,020
   * - ``top_campus_model_chain``
     - PASS
     - 4 frames equal, DP-QPSK by cycle 19,519 and DP-16QAM by cycle 22,023
   * - ``top_campus_awgn_qpsk``
     - FAIL
     - BER 1.167e-2, 0.222 dB from theory over 16 frames, first frame after 140,416 symbols
       (finer campus tap grid), and with the DC step gear 1.158e-2, 0.210 dB
   * - ``top_campus_awgn_16qam``
     - FAIL
     - BER 1.196e-2, 0.282 dB from theory over 16 frames, first frame after 139,152 symbols
       (finer campus tap grid), and the same with the DC step gear
   * - ``top_campus_latency``
     - PASS
     - 114 cycles (912 symbols) in every frame, range 110 to 115
   * - ``top_campus_dgd``
     - PASS
     - first frame after 182,576 symbols, no tap shift needed, 13 frames equal to the model
   * - ``top_campus_dgd_2p5``
     - PASS
     - first frame after 212,632 symbols, two tap shifts, BER 5.3e-5 (10 errors in 187,488 bits),
       13 frames equal to the model
   * - ``top_campus_imp_*``, ``top_campus_foe_*``, ``top_campus_ambiguity_*``
     - 29 PASS
     - the list of ``accuracy.txt`` without the four dispersion tests beyond +-1,000 ps/nm
   * - ``top_campus_regmap``
     - PASS
     - TRACK at cycle 17,700, 1,956 LLR beats and the timing output equal to the model through
       the write in TRACK and the second acquisition
   * - ``top_campus_cd_0``
     - PASS
     - first frame after 138,648 symbols, BER 8.0e-5 (5 errors in 62,496 bits), 5 frames equal to
       the model
   * - ``top_campus_cd_p500``
     - PASS
     - first frame after 149,704 symbols, BER 9.6e-5 (6 errors), 5 frames equal to the model
   * - ``top_campus_cd_m500``
     - PASS
     - first frame after 156,664 symbols, BER 8.0e-5 (5 errors), 5 frames equal to the model
   * - ``top_campus_cd_p1000``
     - PASS
     - first frame after 151,304 symbols, BER 8.0e-5 (5 errors), 5 frames equal to the model
   * - ``top_campus_cd_m1000``
     - PASS
     - first frame after 182,872 symbols, BER 6.4e-5 (4 errors), 5 frames equal to the model
   * - ``top_campus_cd_16qam_m500``
     - PASS
     - first frame after 159,856 symbols, BER 4.4e-4 (55 errors in 124,992 bits, theory 1.4e-4),
       5 frames equal to the model
   * - ``top_campus_cd_16qam_p1000``
     - PASS
     - first frame after 173,432 symbols, BER 3.0e-4 (38 errors in 124,992 bits), 5 frames equal
       to the model
   * - ``top_campus_mod_switch``
     - PASS
     - 21 switches, 140 frames in sequence (73 QPSK, 67 16QAM), 0 bit errors, 0 slips
   * - ``top_campus_taps_step``
     - PASS
     - 62 tap-count, 8 MU_ACQ and 5 MU_TRACK commits, 230 frames in sequence, 0 bit errors, 0 slips
   * - ``top_campus_cd_dgd_p1000``
     - PASS
     - +1,000 ps/nm, seed 28, first frame after 175,048 symbols, 2,714 loop steps on the determinant
       in the model, 2,537 beats and 5 frames equal to the model, BER 1.3e-4, 0 slips
   * - ``top_campus_cd_dgd_p1000_s29``
     - PASS
     - +1,000 ps/nm, seed 29, a singularity in CMA, first frame after 198,408 symbols, 3,245 loop
       steps, 2,591 beats equal, BER 1.3e-4
   * - ``top_campus_cd_dgd_p1000_s30``
     - PASS
     - +1,000 ps/nm, seed 30, first frame after 164,400 symbols, 2,745 loop steps, 2,582 beats
       equal, BER 8.0e-5
   * - ``top_campus_cd_dgd_m1000``
     - PASS
     - -1,000 ps/nm, seed 29, a singularity in CMA, first frame after 186,120 symbols, 2,979 loop
       steps, 2,514 beats equal, BER 8.0e-5
   * - ``top_campus_cd_dgd_m1000_s30``
     - PASS
     - -1,000 ps/nm, seed 30, first frame after 164,400 symbols, 2,708 loop steps, 2,542 beats
       equal, BER 6.4e-5
   * - ``top_campus_cd_dgd_m1000_s31``
     - PASS
     - -1,000 ps/nm, seed 31, a singularity in CMA, first frame after 195,912 symbols, 3,144 loop
       steps, 2,601 beats equal, BER 4.8e-5
   * - ``top_campus_cd_dgd_m1000_s32``
     - PASS
     - -1,000 ps/nm, seed 32, first frame after 174,208 symbols, 2,589 loop steps, 2,666 beats
       equal, BER 8.0e-5
   * - ``top_campus_cd_dgd_m1000_recovery``
     - PASS
     - the channel of ``top_campus_cd_dgd_m1000`` over 2^21 symbols and 40 frames, no restart,
       first frame after 186,120 symbols, 20,267 beats and 41 frames equal to the model, BER 4.8e-5
       (30 errors in 624,960 bits), 0 slips
   * - ``top_campus_cd_dgd_m1000_s32_recovery``
     - PASS
     - the channel of ``top_campus_cd_dgd_m1000_s32``, no restart, first frame after 174,208
       symbols, 20,196 beats and 41 frames equal, BER 4.6e-5
   * - ``top_campus_cd_dgd_p1000_s29_recovery``
     - PASS
     - the channel of ``top_campus_cd_dgd_p1000_s29``, no restart, first frame after 198,408
       symbols, 20,125 beats and 41 frames equal, BER 5.0e-5
   * - ``top_campus_cd_dgd_m1000_s27_long``
     - PASS
     - -1,000 ps/nm, seed 27, 200 frames, no singularity, TRACK at cycle 19,204, first frame after
       155,808 symbols, BER 4.6e-5 (145 errors in 3,124,800 bits), 98,411 beats and 201 frames
       equal to the model
   * - ``top_campus_cd_dgd_m1000_s28_long``
     - PASS
     - -1,000 ps/nm, seed 28, 200 frames, a singularity in FS, TRACK at cycle 29,886, first frame
       after 240,584 symbols, BER 4.2e-5 (132 errors in 3,124,800 bits), 98,289 beats and 201
       frames equal to the model
   * - ``top_campus_fs_skew_large``
     - PASS
     - 8 symbols (260.4 ps) of differential group delay, beyond the campus reach of 7.
       FS_STATUS.POL_SKEW -8 and no grid, 44,408 frame-sync beats equal to the model

The seven runs with 81.4 ps (2.5 symbols) of differential group delay at 12 dB and a lag of 15
take the seeds of ``tests/cases/campus_full.txt``. They require the closed-loop model to report a
lag above 0 and at least one loop step steered by the determinant, and the dispersion test prints
the unit boundaries that departed from the model, which stayed equal in every run. The rows of the
dispersion tests with differential group delay and of ``top_campus_fs_skew_large`` come from the
RTL with the campus dispersion start and rebuild (see Campus dispersion start and rebuild below),
in one run of ``make test-campus`` with ``BASIC_JOBS=2 TOP_JOBS=2 CAMPUS_JOBS=2``, which took
5.4 minutes. That run gave 118 passed, 0 failed and the two known failures
``top_campus_awgn_qpsk`` and ``top_campus_awgn_16qam`` with the BER of their rows above. On RTL
without the dispersion start and rebuild ``top_campus_cd_dgd_p1000_s29``,
``top_campus_cd_dgd_m1000``, ``top_campus_cd_dgd_m1000_s32`` and
``top_campus_cd_dgd_m1000_s27_long`` failed after a singularity in FS (see Campus acquisition
after a singularity below). With them none of the seven listed channels meets a singularity in FS,
and three meet one in CMA. The test reads STATUS,
SEQ_INFO and CNT_EQA every 256 cycles plus the time of the reads and prints a line at every change
of the state or of SEQ_INFO.RESTARTS, so a cycle given for a state is that of the first read that
showed it. The ``_recovery`` runs repeat three channels over 2^21 symbols and 40 frames, and the
two ``_long`` runs go on for 200 frames. Their window of 2^21 symbols (``_recovery`` and seed 27)
is an observation window and no requirement. ``top_fs_skew_large`` of ``units.txt`` is left out
of the campus build, where ``top_campus_fs_skew_large`` runs the same channel.

The RTL of each row of the table is given above it. On this revision, with the sign product of
the front-end correlation, the step gear of the DC removal and the separation verdict, kick and
level shift of the adaptation, ``make test-campus`` with ``BASIC_JOBS=2 TOP_JOBS=2
CAMPUS_JOBS=2`` took 9.2 minutes and gave 122 passed, 0 failed and the two known failures
``top_campus_awgn_qpsk`` (BER 1.158e-2, 0.210 dB) and ``top_campus_awgn_16qam`` (BER 1.196e-2,
0.282 dB). The seven runs with differential group delay give their first frame after 156,208 to
198,776 symbols, and ``top_campus_cd_dgd_m1000_s28_long`` after 228,304 symbols with one
singularity in FS and BER 4.4e-5 over 200 frames. ``top_campus_pol_phase45_16qam`` gives
9.845e-3 (limit 1e-2).

Two rules keep a singularity from ending a campus acquisition with differential group delay. CMA
can converge both outputs to one transmitted polarization at two delays, and the zero-lag
correlation of the singularity detector does not see such a pair. Frame sync therefore requests a
tap shift only when the inputs carry the two trainings, and asks for a rebuild of the Y filters
(skew code -8) when both inputs carry the same one, because a shift would align the two copies into
a singularity. The rebuild applies the dispersion a second time in campus (see the adaptation
unit), so the sequencer adapts blind after a singularity in FS until the error power converges
again. On RTL without these rules three of the seven runs failed after timing lock, and in the
closed loop of the models (``dv/model/run_closed_loop.sh``) the failing runs showed both causes: a
requested shift that aligned two copies of one polarization, and DD on the rebuilt output that did
not converge within the FS time-out. ``dv/model/run_closed_loop.sh sweep 21 44`` runs the same
channel at +-1,000 ps/nm for seeds 21 to 44. With the two rules 39 of the 48 runs reach TRACK by
cycle 32,000 (about 2^18 symbols), against 29 without them. Of the nine that miss, two end in FS
with a skew of 8 symbols, beyond the campus reach of 7, and seven spend the FS time-out or most of
it pulling in the rebuilt Y output. In one of these (-1,000 ps/nm, seed 28) the error power of the
blind phase stayed near 3,000, twice its converged value, yet varied little enough for the
convergence flag to rise, after which DD did not pull the output in. The RTL runs with the two
rules that fail are traced in Campus acquisition after a singularity below. On that RTL the metro
runs passed, each alone: ``top_dgd`` (one shift, first frame after 154,752 symbols),
``top_dgd_0p5`` (no shift), ``top_dgd_2p5`` (two shifts), ``top_dgd_3`` (one shift),
``top_sing_shared`` (four singularities, all in CMA) and both ``top_model_chain`` runs, as did the
campus group of ``make test`` (``campus_quick.txt`` and ``campus_short.txt``), the metro runs
``top_model`` (all ten units), ``top_fs_skew_large``, ``top_fs_pilot_flip``, ``top_fs_disable``,
``top_ambiguity_s1c1q3`` and ``top_divergence``, ``top_campus_dgd``, ``top_campus_dgd_2p5`` and
``top_campus_sing_shared`` on the campus build, and the unit tests ``eqa_p8``, ``eqa_p16``,
``eqa_shift_p8``, ``ctl_p8``, ``ctl_campus_p8``, ``ctl_grid_drop_p8``, ``ctl_reset_send_p8`` and
``ctl_p64``. ``make lint BUILDS="campus_p8 metro_p8"`` and ``make elab`` were clean on it. The
rest of ``make test``, coverage, the mutants, the proofs and the P = 64 builds were not run on
that RTL.

Target 1 on the campus build is run by ``VARIANT=campus make target1``. The float receiver then
takes the campus configuration (``rx_float.py --variant campus``), a 31-tap equalizer without
dispersion compensation. The run below is on this revision, with the finer campus tap grid, the
campus 16QAM tracking step of 9 (the equalizer and adaptation documents), the sign product of the
front-end correlation and the step gear of the DC removal, and took 445 s at two jobs on a machine
at a load average near 8.

.. list-table::
   :header-rows: 1

   * - Es/N0
     - RTL BER
     - Float BER
     - RTL against theory
     - RTL against float
   * - 6.833 dB (QPSK)
     - 1.516e-2
     - 1.471e-2
     - 0.120 dB
     - 0.047 dB
   * - 7.083 dB
     - 1.285e-2
     - 1.248e-2
     - 0.114 dB
     - 0.043 dB
   * - 7.333 dB
     - 1.084e-2
     - 1.050e-2
     - 0.114 dB
     - 0.046 dB
   * - 7.583 dB
     - 9.010e-3
     - 8.775e-3
     - 0.106 dB
     - 0.036 dB
   * - 7.833 dB
     - 7.408e-3
     - 7.225e-3
     - 0.096 dB
     - 0.032 dB
   * - 13.403 dB (16QAM)
     - 1.511e-2
     - 1.437e-2
     - 0.175 dB
     - 0.087 dB
   * - 13.653 dB
     - 1.305e-2
     - 1.234e-2
     - 0.175 dB
     - 0.092 dB
   * - 13.903 dB
     - 1.112e-2
     - 1.053e-2
     - 0.166 dB
     - 0.086 dB
   * - 14.153 dB
     - 9.450e-3
     - 8.891e-3
     - 0.165 dB
     - 0.091 dB
   * - 14.403 dB
     - 7.971e-3
     - 7.490e-3
     - 0.166 dB
     - 0.088 dB

.. list-table::
   :header-rows: 1

   * - Modulation
     - RTL at BER 1e-2
     - Float at BER 1e-2
     - Against theory (0.2 dB)
     - Against float (0.1 dB)
     - Result
   * - DP-QPSK
     - 7.442 dB
     - 7.401 dB
     - 0.109 dB
     - 0.041 dB
     - Pass
   * - DP-16QAM
     - 14.066 dB
     - 13.979 dB
     - 0.164 dB
     - 0.087 dB
     - Pass

The campus float receiver is 0.068 dB (DP-QPSK) and 0.076 dB (DP-16QAM) from theory. The
DP-16QAM result keeps 0.013 dB of margin against the float receiver. Before the sign product and
the step gear the same records gave DP-QPSK 0.107 dB and 0.040 dB and DP-16QAM 0.172 dB and
0.095 dB. On RTL with the metro tap grid and 16QAM tracking step they gave DP-QPSK 0.116 dB and
0.049 dB and DP-16QAM 0.231 dB and 0.154 dB, which missed both DP-16QAM limits (the float results
are equal). With the earlier Gram-Schmidt step of the front end as well, DP-16QAM gave 0.258 dB
and 0.182 dB.

On the channel of ``top_campus_awgn_16qam`` (``+test=model_chain +mod=1 +seed=4 +esn0=13.90
+frames=6``) the first 6 frames on the LLR port equal the closed-loop model, so the loss follows
from the unit documents and not from a departure of the design. In the closed loop of the models
over seeds 1 to 20 (``bash dv/model/run_closed_loop.sh awgn 1 20 1 13.90 16 8 1``) the campus
runs pool to 0.285 dB. Frames 1 to 3 lose 0.528, 0.457 and 0.419 dB and frames 13 to 16 between
0.180 and 0.207 dB, so the taps that still relax after acquisition carry the miss. With DC
removal off (``0x210`` as the eighth argument) the same runs pool to 0.282 dB.

Campus acquisition after a singularity
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

This section describes RTL with the two rules above but without the campus dispersion start and
rebuild, and the results with them follow in the next section. The channel of the campus DGD runs
(DP-QPSK at 12 dB, 81.4 ps of differential group delay, a lag of 15) was run at -1,000 and
+1,000 ps/nm with the channel seeds 21 to 44, 48 runs on that RTL, each as its own process on the
campus P = 8 harness, four at a time. The seven listed runs gave the results of their lines. Seeds
33 to 40 ran with the same options and four frames. The other
runs, and those of seeds 33 to 40 that missed 2^18 symbols, ran over 2^21 symbols and 40 frames,
for example

``build/dv/top_campus_p8/obj/sbr_tb +verilator+rand+reset+2 +test=dispersion +cd=-1000
+dgd_ps=81.4 +chain=1 +determinant=1 +seed=36 +acq_symbols=2097152 +frames=40``

Every run reached TRACK and delivered frames in sequence with zero slips, and every LLR beat and
every unit boundary equaled the closed-loop model (625,861 beats in the 31 runs over 40 frames).
No run restarted more than once.

.. list-table::
   :header-rows: 1
   :widths: 46 8 26

   * - Course of the acquisition
     - Runs
     - First frame (symbols)
   * - No restart, first frame within 2^18 symbols
     - 33
     - 144,384 to 249,152
   * - A singularity in FS and late frame lock, no restart
     - 5
     - 267,664 to 314,608
   * - Time-out in TR (TR_TO, 8,192 cycles), restart from SETTLE
     - 2
     - 261,752 and 339,728
   * - A singularity in FS, time-out in FS, restart from CMA
     - 8
     - 398,736 to 558,392

Fourteen of the 48 runs miss the 2^18-symbol limit. The eight runs of the last row show the
course of the failing listed runs. A singularity in FS rebuilds the Y filters, the blind
adaptation that follows does not bring frame lock, and FS times out after FS_TO (64 units,
16,384 cycles). The sequencer then restarts from CMA on its own (SEQ_INFO 0x00020474, cause 4,
from FS to CMA), the equalizer takes the matched-filter start again, and the second pass reaches
TRACK 15,711 to 29,822 cycles after the restart. Four of the eight met a second singularity on the
way and still reached TRACK. A singularity in FS that does not end in frame lock costs the whole
FS time-out (131,072 symbols), so with the reset time-outs such a run cannot meet the limit. The
two restarts from SETTLE have another cause: timing lock took longer than TR_TO (32 units, 8,192
cycles) in the first pass. The latest first frame came
after 558,392 symbols (-1,000 ps/nm, seed 36), 2.13 times the limit. This bound is what the 48
runs show and no proof, because a second pass that ends in the same way waits for another
time-out.

One run left FS for a state that it then kept. At -1,000 ps/nm with seed 27
(``top_campus_cd_dgd_m1000_s27_long``, ``+frame_trace=1``) a singularity came in FS, blind
adaptation converged, frame lock followed and TRACK was entered at cycle 33,598, with the first
frame after 270,488 symbols. The run then went on for 200 frames, up to cycle 136,978.

.. list-table::
   :header-rows: 1
   :widths: 20 22 22 22

   * - Frames
     - Mean bit errors per frame
     - Mean MON_NVAR X
     - Mean MON_NVAR Y
   * - 1 to 20
     - 137.2
     - 4,879
     - 6,022
   * - 21 to 40
     - 113.7
     - 4,526
     - 5,674
   * - 41 to 60
     - 106.3
     - 4,547
     - 5,667
   * - 61 to 100
     - 105.5
     - 4,497
     - 5,616
   * - 101 to 150
     - 101.6
     - 4,480
     - 5,631
   * - 151 to 200
     - 103.6
     - 4,485
     - 5,647

A frame carries 15,624 data bits, so the BER of 6.9e-3 over the 200 frames (21,624 errors) lies
about 200 times above the 3.4e-5 of theory, and MON_NVAR reads 8.6 dB for X and 7.6 dB for Y
where 12 dB is sent. The error count changed little after frame 40. Frame lock held, no
divergence was declared and the sequencer did not restart, since in TRACK only a loss of frame
lock or a divergence that is not cured restarts acquisition. The same channel over 400 frames
(``+frames=400``, up to cycle 239,229) went on in the same way, with 100.4 bit errors per frame
and MON_NVAR means of 4,468 (X) and 5,606 (Y) in frames 301 to 400, BER 6.7e-3 over the 400
frames and 196,191 beats equal to the model. Every LLR beat of the 200-frame run equaled the model
(98,535 beats, 201 frames), so the loss lies in the specified behaviour and not in a departure of
the RTL. The test fails on
its BER (limit 1e-3) and is listed.

Two more runs with a singularity in FS kept a smaller loss in TRACK, which also did not shrink
after frame 40. They pass, because their BER stays below the limit of 1e-3. The means below are
taken from frame 41 on, and from frame 21 on in the runs of 40 frames.

.. list-table::
   :header-rows: 1
   :widths: 30 12 16 16 16

   * - Run (``+frame_trace=1``, 2^21 symbols)
     - Frames
     - BER
     - Mean MON_NVAR X
     - Mean MON_NVAR Y
   * - -1,000 ps/nm, seed 27 (``top_campus_cd_dgd_m1000_s27_long``)
     - 200
     - 6.9e-3
     - 4,490
     - 5,640
   * - -1,000 ps/nm, seed 41
     - 200
     - 5.0e-4
     - 3,040
     - 2,910
   * - -1,000 ps/nm, seed 40
     - 100
     - 2.3e-4
     - 2,270
     - 2,870
   * - -1,000 ps/nm, seed 30, no singularity
     - 40
     - 4.3e-5
     - 2,190
     - 2,160
   * - +1,000 ps/nm, seed 23, no singularity
     - 40
     - 4.5e-5
     - 2,110
     - 2,120

Not run: DP-16QAM, other delays or dispersions, seeds outside 21 to 44, more than 200 frames in
TRACK, and the campus build at P = 64.

Campus dispersion start and rebuild
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The campus adaptation unit starts from the matched filter with the inverse dispersion of
CD_TARGET and rebuilds the Y filters after a singularity through a kernel of twice the inverse
dispersion over a window of 128 cycles (the adaptation unit, Dispersion start and Rebuild in
campus). The results in this section come from RTL with them. The sections above that give a
campus singularity in FS as a cause of a late or degraded acquisition describe RTL without them.

The model computes both tables from their definition in double precision. A second implementation
in NumPy gave the same 1,024 start entries and the same 1,984 entries of a kernel over fewer than
the 31 distances of the documented kernel. Three self-checks of ``run_model_tests.sh`` cover the
tables and the rebuild window.

.. list-table::
   :header-rows: 1

   * - Self-check
     - What it requires
     - Result
   * - ``eqa_cd_start``
     - Row 0 of the start table equals the 31-tap matched filter, a negative setting conjugates
       both tables, the row index of -32768, 0, +-16, 975, 976 and +-1,000, and for every row and
       sign a response over the signal band (``|k| <= 76`` of 256 bins) within the rounding of
       31 taps (``31 / sqrt(2)``) of the unrounded 31 taps
     - PASS
   * - ``eqa_cd_rebuild``
     - An X row made from the start set of 0, +-256, +-512, +-768 and +-992 ps/nm and a rotation
       (three angles) is rebuilt. The cross term of the two rows over the signal band must be
       -30 dB or less, and the setting whose ideal Y row fits the rebuilt one best must lie
       within 32 ps/nm of the X row's
     - PASS. Cross term -45 dB or less, best fit at the X row's setting within 4 ps/nm, fit
       residual -30.5 dB at +-992 ps/nm and -43 dB at 0
   * - ``eqa_campus_window``
     - Event, acknowledge and load cycles of a code -8 rebuild, of a detected singularity and of a
       request held through the window, ``seq_eqa_init`` in the first, a middle and the last
       window cycle, a later rebuild from the setting held by that initialization, and a tap
       count that becomes active in the window
     - PASS

``eqa_campus_p8`` drives the 31-tap adaptation unit alone and compares every output with ``Eqa``
in every cycle. A code -8 request and a detected singularity are each followed by one action at
0, 1, 2, 60, 127, 128, 129, 130 and 136 cycles from the event: ``seq_eqa_init`` with a new
CD_TARGET, a code -8 request, a shift request, a tap-count commit, HOLD, a CD_TARGET write
without an initialization and a reset. A divergent period is made to end from 5 cycles before to
3 cycles after the event by output beats with a wrong tag, and 40,000 cycles mix all of it at
random. The ports are also checked on their own for the load exactly 129 cycles after each event
and none before it. On the documented RTL the test passes with seeds 1 to 3, each over about
247,000 cycles and 198,000 compared tap loads, with 192 to 198 events, 158 to 164 rebuilds
written, 18 ended by ``seq_eqa_init``, one rebuild from taps restored in the cycle before, one
period not judged in the window and 12 requests taken as ``d = 0`` after a window. The write of a
tap count that becomes active in the write cycle applies the count to all four filters, as the
adaptation document states. On RTL that kept the X taps outside such a count in the loaded set,
the test and the bound checker both failed. ``eqa_p8`` and ``eqa_shift_p8`` pass on the metro
build.

In the closed loop of the models (``dv/model/run_closed_loop.sh sweep 21 44``) 47 of the 48
runs at +-1,000 ps/nm reach TRACK by cycle 32,000, against 40 of 48 with the model without the
dispersion start and rebuild. The run that misses (-1,000 ps/nm, seed 24) enters TRACK at cycle
32,850 (262,800 symbols). Its timing loop timed out in TR and restarted from SETTLE at cycle
9,229, and a singularity in CMA then cost about 5,900 cycles. The model without them took the same
restart and reached TRACK at cycle 26,707. The latest of the other 47 runs enters TRACK at cycle
29,757. At ``P`` = 64 the closed loop ran the seeds of ``target4_campus_p64`` (309 to 324) at
+-1,000 ps/nm on the channel of the dispersion test without differential group delay
(``dv/model/run_closed_loop.sh sweep 309 324 64 0``). All 32 runs reach TRACK within 4,096 cycles
(2^18 symbols), the latest at cycle 3,239 (207,296 symbols).

On the campus harness the dispersion test was run at -1,000 and +1,000 ps/nm with 81.4 ps of
differential group delay for the seeds 21 to 48 (56 runs, 2^21 symbols, four frames), each as
its own process. Every run delivered its frames with every LLR beat and every unit boundary equal
to the closed-loop model. 55 runs gave their first frame within 2^18 symbols, the latest after
261,904 symbols, and the BER of the four frames was at most 1.6e-4. 19 runs met one
singularity, 12 of them in CMA and seven in FS, and the seven in FS gave their first frame after
177,360 to 240,584 symbols, except the run that misses. That run (-1,000 ps/nm, seed 44) timed out
in TR, restarted from SETTLE, met a singularity in FS and gave its first frame after 314,992
symbols. The seven
listed DGD runs and the 200-frame runs of seeds 27 and 28 are in the campus results above.
``top_campus_cd_dgd_m1000_s28_long`` keeps the singularity in FS and holds 200 frames at a BER of
4.2e-5 (theory 3.4e-5) with mean MON_NVAR readings of 2,122 (X) and 2,116 (Y) from frame 41 on,
the readings of runs without a singularity.

The campus harness at ``P`` = 64 was built from the same RTL (``VARIANT=campus P=64 bash
dv/top/run_top.sh --build-only``, 9 minutes) and group ``target4_campus_p64`` ran in full
(``HARNESS_STATUS=0 CONTROL_JOBS=2 bash dv/top/run_control.sh target4_campus_p64``) in 78 s. All
24 runs passed.

.. list-table::
   :header-rows: 1

   * - Point
     - Runs
     - Passed
     - Worst first frame (symbols)
     - Limit (symbols)
   * - DP-QPSK, 0 ps/nm
     - 8
     - 8
     - 203,264
     - 262,144
   * - DP-QPSK, +1,000 ps/nm
     - 8
     - 8
     - 210,048
     - 262,144
   * - DP-QPSK, -1,000 ps/nm
     - 8
     - 8
     - 208,832
     - 262,144

On the same harness ``top_campus_cd_p1000`` and ``top_campus_cd_m1000``, which stalled in CPR on
RTL without the dispersion start, gave their first frame after 199,552 and 210,816 symbols with every LLR
beat (415 and 500) and every unit boundary equal to the closed-loop model. The rest of
``make test-p64`` was not run on this RTL.

Separation verdict and kick
~~~~~~~~~~~~~~~~~~~~~~~~~~~

One deep flag with the limit ``K + (T >> 2) < 0`` serves both modulations (the adaptation unit,
Separation of the outputs). The closed loop of the models ran the metro build at ``P`` = 64 from
reset registers on the static channels of ``tests/cases/closed_loop_rotation.txt``, seeds 1 to 8
(``bash dv/model/run_closed_loop.sh rotation 1 8``, about 6 s per run). The same channels and
seeds were run with the model of the former limits (three eighths of ``T`` for DP-QPSK), which
differs only for DP-QPSK. First frames are counted from reset, and the limit is 2^18 symbols.

.. list-table::
   :header-rows: 1

   * - Channel
     - Runs with one kick
     - First frame within the limit
     - Latest first frame (symbols)
     - Largest estimate at CPR entry (MHz)
   * - DP-QPSK, 7.3 dB, ``t = pi/4``
     - 8 (former limit 8)
     - 8 (8)
     - 226,112 (257,600)
     - 22.8 (27.6)
   * - DP-QPSK, 7.3 dB, ``t`` = 2.333 rad
     - 8 (3)
     - 8 (3)
     - 226,112 (308,416)
     - 9.5 (23.7)
   * - DP-QPSK, 7.3 dB, ``t = 0``
     - 0 (0)
     - 8 (8)
     - 182,592 (182,592)
     - 16.8 (16.8)
   * - DP-QPSK, 25 dB, ``t = 0``
     - 0 (0)
     - 8 (8)
     - 175,680 (175,680)
     - 0.2 (0.2)
   * - DP-16QAM, 13.9 dB, ``t = pi/4``
     - 8 (8)
     - 8 (8)
     - 217,536 (217,536)
     - 32.0 (32.0)
   * - DP-16QAM, 27 dB, ``t = pi/4``
     - 8 (8)
     - 8 (8)
     - 217,536 (217,536)
     - 13.4 (13.4)

With the quarter limit 15 of the 16 rotated DP-QPSK runs kick at the first plateau, 662 or 663
cycles after CMA starts, and the last one (2.333 rad, seed 2) three periods later. With the former
limit 5 runs at 2.333 rad gave no kick and entered TRACK only after 4,461 to 4,762 cycles, and at
``pi/4`` 6 of 8 kicks came one to seven periods after the first plateau. The runs without a rotation
and the DP-16QAM runs give the same cycles of TRACK and of the first frame with both limits. No
harness run at ``P`` = 64 was made for this change.

``eqa_p8`` (and ``eqa_p16``, which runs the same testbench) ends with a directed kick case. After a
reset of its exact instance, output beats that each carry a noise-free even mixture of two QPSK
sources are fed in CMA for nine error-power periods. The unit kicks at the end of the fourth and
the eighth period, and each kicked set is checked against the half sum and difference of the taps
of the kick cycle (an even kick, because the mixture has no phase difference between the outputs
and its verdict reads not odd), besides the comparison with the model in every cycle. Separated
outputs then raise the convergence flag within six periods without a kick.

The singularity sums are built from the four separation sums of their window. ``test_eqa_sing``
of the gate checks passes on the RTL (``bash syn/pnr/gate.sh eqa_sing rtl``), and the
singularities of ``eqa_p8`` and ``top_sing_shared`` equal the model.

On this RTL ``eqa_p8``, ``eqa_p16``, ``eqa_shift_p8``, ``eqa_campus_p8`` and the 78 model
self-checks pass, and the lint and elaboration of the two ``P`` = 8 builds are clean. The metro
harness at ``P`` = 8 was built (``bash dv/top/run_top.sh --build-only``), and group ``target4``
(``HARNESS_STATUS=0 bash dv/top/run_control.sh target4``, 363 s) passed all 54 runs. A harness
built from the RTL before the change gave the same first frame in each of its 53 acquisition
runs (worst 184,352 symbols with known dispersion and 1,204,288 with the scan) and the same logs
of ``top_relock`` and ``top_sing_shared``. The rest of ``make test``, the campus harness and the
harnesses at ``P`` = 64 were not run for this change.

Reference model
---------------

The reference model in ``dv/model/`` is written from the unit documents and is the one model
behind every comparison. Each unit is a class of its own (``Fe``, ``Cdc``, ``Cdg``, ``Tr``, ``Eq``,
``Eqa``, ``Foe``, ``Cpr``, ``Fs``, ``Dmap``), so a change of a unit document is followed in that
class alone. ``Ctl`` holds the register map and the SNR conversion of the control unit, and
``CtlUnit`` is its cycle model (see Control unit model below). A
unit class has two calls per clock cycle. ``present()`` sets the outputs that the unit drives
during the cycle from its state, and ``clock(in)`` takes the input bus of the same cycle and
advances the state to the next edge. Cycle 0 is the first cycle after the datapath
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
   * - Unit testbenches (``dv/unit/``)
     - The input ports of the unit as the testbench drives them, every cycle
     - Against every output port of the unit

``dv/model/run_model_tests.sh`` builds the model with its 80 self-checks and runs them. They check
single rules of the documents (tables, the register map and SNR conversion, the deskew taps, the
coefficient phase law, the timing loop gains, the search tables, the correlator, the adaptation
gain, input level shift, separation verdict, start set, tap shift and X peak, the campus dispersion tables and rebuild window, bus packing,
commit timing) and closed-loop links at ``P`` = 8 to 64 in both variants, in which the
frames leaving the demapper must carry the transmitted bits. The timing detectors are checked
against sums formed again from the emitted interpolant stream: the campus lag against a
floating-point rounding of every 16-bit setting, the lagged sums of every block with the lag
changed while the loop is held and while it runs, and the determinant of every loop block with the
mode bit against the votes of its windows. Two checks run the timing unit alone on a raised-cosine
signal (roll-off 0.2) built in the frequency domain. The lagged tone must lock at +-1,000 and
+500 ps/nm with at least half the size of the plain tone without dispersion, where the plain tone
falls below 0.3 of it. The loop must lock on the determinant at 0.5 and 2.5 symbols of
differential group delay and stay on the summed tone at 0 and 1.23 symbols. ``MODEL_ONLY=name`` runs the checks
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
     - every tap load (cycle and all fields), ``eqa_align_ack`` with ``eqa_align_index``
   * - ``sbr_foe``
     - ``foe_valid``, ``foe_index``, every symbol and lane phase, ``foe_sts_freq``,
       ``foe_sts_coarse_done``
   * - ``sbr_cpr``
     - ``cpr_*`` and ``cpr_fb_*`` beats, phase reports, ``cpr_sts_lock``, slip count and event
   * - ``sbr_fs``
     - ``fs_*`` beats, the grid fields, ``fs_sts_lock``, ``fs_sts_frnum_ok``,
       ``fs_sts_check_fail``, ``fs_sts_pol_skew``, ``fs_evt_lost``, ``fs_align_req`` and
       ``fs_align_skew``
   * - ``sbr_dmap``
     - every LLR beat with TUSER and TLAST, both noise variances
   * - ``sbr_ctl``
     - not compared at the top level (``CtlUnit`` runs in the unit tests only)

A tone-magnitude mismatch of timing recovery is reported and the beats are still compared. Any
other mismatch ends the comparison of that unit and is reported with the cycle, the field, the
expected and the seen value. ``+mod=1`` runs the comparison on DP-16QAM, and
``+eqa_mode_delay=n`` delays ``seq_eqa_mode`` into the adaptation model by ``n`` cycles to tell a
timing offset from an arithmetic mismatch. ``+dgd_ps=x`` adds a differential group delay of ``x``
ps to the channel of this test and of ``top_model_chain``, so that the equalizer outputs settle on
different symbol delays and the alignment tap shift is compared. The frame sync line then lists
each shift. ``+cd_ps_nm=d`` adds a dispersion of ``d`` ps/nm to the channel and writes it to
CD_TARGET before acquisition, so that the generator writes coefficients of a nonzero setting.
``+ntaps=n`` commits an active tap count of ``n`` at once before a QPSK acquisition.

``top_model_chain`` runs the closed-loop receiver on the ADC samples of the design. The closed
loop does not run the control unit model, so its configuration and sequencer outputs (``dp_rst_n``, ``ctl_*``,
``seq_*`` and the commit bus) are read from the design in every cycle into ``Controls``. Every
cycle with a beat on either side is compared. The unit-boundary buses of the model are compared
with the design's in every cycle as well, but only to name the unit, so a difference that never
reaches the LLR port does not fail the test. On the first LLR mismatch the test reports the
datapath cycle, the beat count, the slot and the boundary (in stream order, with the grid and the
tap loads) that differed first. ``+frames``, ``+cycles``, ``+mod`` and ``+seed`` set the run.

Unit testbenches
~~~~~~~~~~~~~~~~

Unit testbenches are kept for the units with the hardest mechanisms. Each folder of ``dv/unit/``
holds a ``tb.f`` file list, and the first build of a unit also holds its ``tb.sv``, which the other
builds list with other parameters. A testbench contains the stimulus, the reset and gap cases,
the figures it measures (lock time, symbol errors, SNR against a float filter), its protocol and
latency checks and the bound checker of ``dv/checkers/``. It contains no model of its unit.
Expected values come from the unit class of ``dv/model/`` through DPI-C. In every cycle the
testbench calls ``present()``, compares every output port with the class and then calls
``clock()`` with the input ports of the same cycle, and a cycle that finds the unit in reset resets
the class. The C wrappers in ``dv/unit/dpi/`` only copy port values into the input records of the
class and read its outputs back, so a change of a class reaches the testbenches unchanged.

.. list-table::
   :header-rows: 1

   * - Tests
     - Class
     - Wrapper and comparison
   * - ``tr_p8``, ``tr_p16``, ``tr_p64``
     - ``Tr``
     - ``tr_dpi.cpp``, compared in ``tb.sv``
   * - ``tr_campus_p8``, ``tr_campus_p16``
     - ``Tr`` (campus)
     - ``tr_dpi.cpp``, compared in ``tb.sv``, with the detector sums ``R_c`` and ``Q_c`` of every
       block against the tree output of the design
   * - ``cdc_p8``, ``cdc_p16``
     - ``Cdc``, and ``Cdg::phase_of`` for the generator coefficients
     - ``cdc_dpi.cpp``, compared in ``tb.sv``
   * - ``eqa_p8``, ``eqa_p16``, ``eqa_shift_p8``, ``eqa_campus_p8``
     - ``Eqa``
     - ``eqa_dpi.cpp``, one ``eqa_model_check`` module per adaptation instance
   * - ``cpr_p8``, ``cpr_p64``, ``cpr_loop_p8``
     - ``Cpr``
     - ``cpr_dpi.cpp``, one ``cpr_model_check`` module
   * - ``ctl_p8``, ``ctl_p64``, ``ctl_campus_p8``
     - ``CtlUnit``, and ``Ctl`` for the register table that the stimulus walks
     - ``ctl_dpi.cpp``, compared in ``tb.sv``

Sources that are not models of a unit stay with their testbench: the timing signal source
(``tr_source.cpp``), the framed channel of the campus timing test (``campus_source.cpp``) and the
dispersed test signal with its float filter (``cdc_signal.cpp``).

The model objects are compiled at ``-O2`` (``dv/unit/dpi/model.mk``) while the generated C++ of
the design stays at ``-O0``. The table gives the simulation processor time that Verilator reports
for one run of ``dv/scripts/run_unit.sh``, with a model written inside the testbench (former
testbench) and with the reference model. The runs were made on a machine at a load average of 35
to 60 on 8 cores, where two runs of ``tr_p8`` with its own model gave 28.1 s and 26.0 s, so
differences of that size are noise.

.. list-table::
   :header-rows: 1

   * - Test
     - Former testbench (s)
     - Reference model (s)
   * - ``tr_p8``
     - 26.0
     - 22.9
   * - ``tr_p16``
     - 27.5
     - 23.2
   * - ``tr_campus_p8``
     - 11.9
     - 16.8
   * - ``cpr_p8``
     - 102.0
     - 74.0
   * - ``cpr_loop_p8``
     - 73.9
     - 53.0
   * - ``eqa_p8``
     - 142.1
     - 112.1
   * - ``eqa_shift_p8``
     - 6.6
     - 7.7
   * - ``ctl_p8``
     - 2.3
     - 2.9

``tr_campus_p8`` compares every beat with the class, which the testbench with its own model did
not, and ``cpr_loop_p8`` had no model of its own. The other tests were timed with the reference
model only
(``cdc_p8`` 12.7 s and ``cdc_p16`` 18.7 s with the model at ``-O0``, ``eqa_p16`` 132.0 s,
``cpr_p64`` 40.0 s). The ``ctl`` figures are those with ``CtlUnit``, measured at a load average
of 36 (``ctl_p8`` 2.9 s, ``ctl_campus_p8`` 2.5 s, ``ctl_p64`` 57.8 s for 2,615,737 compared
cycles, against 36.8 s for ``ctl_p64`` with its own model). The build and run of
``ctl_p64`` peaked at 364 MB.

Timing pull-in sweep
~~~~~~~~~~~~~~~~~~~~

``make tr-pullin-sweep`` drives the ``Tr`` class alone with the source of the timing unit tests
at 7.3 dB, over the 120 seed indices of ``tests/cases/tr_pullin_seeds.txt`` and the twelve offsets
and start phases of ``tr_p64`` (1,440 runs per P), and holds every run for 2^16 symbols after the
rise of the lock bit. It fails on a loss of lock after the rise or on a run without lock in 2^15
symbols, and it counts the runs over the 2^14 symbols of the acquisition plan. The timing unit
document gives the method and the lock rule. With the frequency condition of the lock indicator:

.. list-table::
   :header-rows: 1

   * - Command
     - Median lock (symbols)
     - Slowest
     - Over 2^14
     - Lost lock
     - Result
   * - ``make tr-pullin-sweep`` (P = 64)
     - 9,280
     - 26,496
     - 10
     - 0
     - passes
   * - ``TR_PULLIN_P=8 make tr-pullin-sweep``
     - 4,024
     - 13,688
     - 0
     - 0
     - passes

Without that condition the sweep gave three losses of lock at P = 64 and two at P = 8. The
10 slow runs at P = 64 miss the acquisition plan and are listed in the README. The design and the
model agree on the rule in ``tr_p8``, ``tr_p64`` and ``tr_campus_p8``, which compare the lock bit
in every cycle, and all three pass. ``tr_p16`` and ``tr_campus_p16`` were not run with the
condition.

On the P = 8 metro harness with the condition (``bash dv/top/run_top.sh --one <name>``), the ten
unit comparisons of ``top_model`` pass (the folded test prints one line per unit and no line of
its own, so ``--one`` reports no result for it), and so do ``top_model_chain_qpsk``,
``top_model_chain_16qam`` and ``top_dgd_2p5``. Five lines of ``tests/cases/target4.txt`` pass with
these first frames (limit 2^18 symbols):

.. list-table::
   :header-rows: 1

   * - Test
     - First frame (symbols)
   * - ``top_acq_m0_cd-2500``
     - 140,792
   * - ``top_acq_m0_cd5000``
     - 142,120
   * - ``top_acq_m1_cd0``
     - 144,808
   * - ``top_acq_m1_cd-5000``
     - 142,040
   * - ``top_relock``
     - relock in 151,160

Every figure equals that of RTL without the condition, with the same states and cycles of the
sequencer, so the rule does not move the acquisition time in these runs. ``top_acq_m1_cd0`` and
``top_relock`` give the figures of the table of Control and reconfiguration tests, and the other
three were also run on a harness built without the condition.
On the campus P = 8 harness (``VARIANT=campus``), ``top_campus_cd_p500`` passes with its first
frame after 149,704 symbols, BER 9.6e-5 and 5 frames equal to the model, the figures of its row
in Campus results. The rest of ``make test``, ``make target4`` and ``make test-campus`` was not
run with the condition.

Control unit model
~~~~~~~~~~~~~~~~~~

``CtlUnit`` (``dv/model/ctl_unit.cpp``) models ``sbr_ctl`` cycle by cycle from the control unit
document and the register map: the AXI4-Lite slave with its holding registers, the register file
with its access types and byte lanes, the write-one pulses, the datapath soft reset, the pending
and active settings with the send, late, overdue and acknowledgement rules, the current frame
from the beat tags and its count without a grid, the sequencer with its gap, step timer,
time-outs, fault table, settle timer, loss of signal, divergence window and step-size gear, the
counters, the monitor delays with the SNR conversion, and the interrupt sources. ``reset()`` is
``rst_n`` low and ``clock()`` is one rising edge with ``rst_n`` high. Its outputs are functions of
its state, except that the read data of a read executing in a cycle is taken from the inputs of
that cycle.

In every cycle the three control tests compare every output port of the unit with the model:
the readies, responses and read data of the register port, ``irq``, ``dp_rst_n``, every
configuration output, the sequencer levels and pulses, and the commit bus (``cmt_frame`` with
``cmt_valid``, the settings with ``cmt_valid`` or ``cmt_now``). Register reads are compared
through their read data, so every read of the stimulus checks the register, and the state of
the sequencer is checked through STATUS, which the waits of the stimulus read while they run.
The testbench keeps the AXI4-Lite master with random handshake timing, the beat tags and frame
grid of a transmitter, the four acknowledging units, the unit status that answers the sequencer
outputs, and the bound checker. It computes no expected value. Its waits use the state of the
model (sequencer state, restart count, pending commit), and a wait that runs past its limit fails
the test as a stimulus fault. The model self-checks (``dv/model/run_model_tests.sh``) run the
worked examples of the control unit document on ``CtlUnit``: the settle times with runs one short
of and equal to LOS_CFG, outages and LOS_CFG = 0, a step of 17 cycles with its condition on entry,
an RDE dwell of 2 lasting 513 cycles, the write and soft-reset timing of the port and the two
cycles from a non-zero skew to IRQ_STATUS.POL_SKEW.

The control unit document leaves some timing open. The model takes the readings below. The three
tests pass with them, and the last column says how far their stimulus reaches each case. ``irq``
is compared in every cycle and every interrupt is enabled from the soft reset case on, so the
first event after each clearing write is timed to the cycle.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Question
     - Reading of the model
     - Reached
   * - When do the write-one actions and an accepted immediate commit act on the sequencer?
     - In the cycle after the write cycle, the cycle of the W1P pulse. The pending, active and
       applied settings of an immediate commit change at the end of the write cycle.
     - Every start, stop, soft reset and immediate commit
   * - In which cycle do unit events act as faults?
     - ``fs_evt_lost`` and ``eqa_evt_diverge`` act in the cycle of the pulse, so the state
       changes at its end. Loss of signal acts in the cycle after it is declared, as the document
       gives.
     - Loss of frame lock, the divergence window and loss of signal cases
   * - In which cycle is an interrupt bit set?
     - A unit event (``eqa_evt_diverge``, ``eqa_evt_sing``, ``cpr_evt_slip``, ``fs_evt_lost``) at
       the end of its pulse cycle. SCAN_DONE one cycle after the cycle in which
       ``cdg_sts_scan_done`` rises, as POL_SKEW. CMT_DONE, CMT_LATE and CMT_OVERDUE one cycle after
       the cycle of their cause (the last acknowledgement, the late send, the overdue compare, the
       immediate write). ACQ_RESTART, ACQ_TIMEOUT and ACQ_LOCKED one cycle after the cycle in
       which the sequencer takes the restart or the step into TRACK. LOS in the cycle in which
       the sequencer takes it, as the document gives, so it reads set one cycle ahead of the
       ACQ_RESTART of the same loss. DP_RST_DONE at the end of the
       first cycle with ``dp_rst_n`` high after a soft reset.
     - Each source is the first event after a clear at least once
   * - What ends the restart gap during a soft reset?
     - The gap counts its 4 cycles and then holds its last cycle until a cycle in which
       ``dp_rst_n`` is high, which is the last cycle of the gap.
     - One soft reset in TRACK
   * - When does the scan condition of CD hold?
     - ``cdg_sts_scan_done`` at a timer value of 2 or more sets a flag at the end of that cycle,
       and the step completes in a later cycle in which the flag is set and the timer is at least
       16.
     - Both scan acquisitions
   * - In which cycle is a commit sent?
     - The conditions (pending, not sent, frame known, ``grid_valid``, ``dp_rst_n``, no
       ``cmt_now`` in the next cycle) and the late rule against the current frame C are evaluated
       in the cycle before ``cmt_valid``. Because ``cmt_valid`` is never high while ``grid_valid``
       is low and comes only with ``dp_rst_n`` high, the model holds it low in a cycle in which
       either is low, and SENT clears at the end of that cycle, so the commit is sent again.
     - Every commit. ``ctl_grid_drop_p8`` drops the grid in the cycle of ``cmt_valid`` and
       ``ctl_reset_send_p8`` starts a soft reset in it, and the design fails both (see below)
   * - What does CMT_STATUS read after a commit completes?
     - PENDING, SENT, ACKS and OVERDUE read 0, FRAME keeps E and LATE keeps its value.
     - Every commit
   * - What is FRAME.KNOWN?
     - The register map calls it "a grid has been seen since reset", and the control unit document
       uses "known" for a frame computed under the present grid. FRAME.KNOWN is the first and is
       set by the first computed frame. The commit send uses the second.
     - A grid without beats before the first beat, with FRAME read after it
   * - How does the count without a grid start and stop?
     - It advances in every cycle in which ``grid_valid`` is low once a frame has been computed,
       from the first such cycle. A frame increment still due when the grid returns is dropped.
     - Every outage; the grid always returns mid-frame, so the dropped increment is not reached
   * - Which inputs does a read take in its own cycle?
     - The unit-status fields of STATUS and the unit counters (CNT_OVR_X, CNT_OVR_Y, CNT_EQA,
       CNT_CPR_FS), besides FS_STATUS, which the document gives.
     - STATUS during acquisition, where the lock inputs change under the reads; the counters
       with their inputs held
   * - Does the divergence window record pulses outside FOE to TRACK?
     - Every ``eqa_evt_diverge`` pulse is recorded in every state, and a restart in the cycle of a
       pulse leaves no record.
     - Pulses in IDLE and TRACK only
   * - Campus
     - ``cdg_sts_busy`` does not take the gear back, a CD_TARGET write issues no load and
       SCAN_DONE is never set.
     - Busy and scan inputs driven in IDLE only
   * - Step timer
     - The timer saturates at 2^24 - 1 cycles, above the longest time-out (65,535 x 256).
     - Not reached
   * - A write to CD_TARGET with WSTRB zero
     - It is an accepted write, so it issues a load in TR or later.
     - Not reached

``ctl_grid_drop_p8`` runs the testbench of ``ctl_p8`` with ``GRID_DROP`` set, which raises the
grid, writes a commit and drops ``grid_valid`` at the falling edge inside the cycle in which
``cmt_valid`` is high, then raises the grid again and waits for the commit to complete.
``ctl_reset_send_p8`` (``SEND_RESET``) holds a commit pending without a grid, raises the grid and
writes SOFT_RST 0 to 7 cycles later, so that in one of the eight rounds the soft reset starts in
the cycle of ``cmt_valid``, and drops the grid one cycle after ``dp_rst_n``. In both the design
drives ``cmt_valid`` high in that cycle, against the Commit section of the control unit document
and the rule of its checker, and the bound checker stops the test (``a_cmt_grid``). Run without
the checker, the comparison with the model reports ``cmt_valid`` expected 0 and seen 1 (edge 155
and edge 4237 of the two runs). Both tests are listed in ``dv/tests/known_failures.txt``.

Float receiver
--------------

``rx_float.py`` reads a channel record and runs the chain in float64: DC removal and Gram-Schmidt
over the record, frequency-domain dispersion compensation, feedforward timing from the same
two-sample clock tone (per 512 symbols, smoothed over nine blocks and unwrapped) with a windowed
sinc interpolator, a 15-tap T/2 butterfly adapted by block CMA (2^16 symbols plus the 2^16 of the
frequency estimate and the 2^14 of carrier acquisition), then RDE for 16QAM (2^15 symbols) and
decision-directed LMS on the output scaled by one minus the error power of the
last 8,192 symbols (the decision-directed gain of the adaptation unit), the differential
fourth-power frequency estimate over 2^16 symbols with fine tracking from the phase steps, the
two-stage blind phase search (8 coarse and 8 fine test phases over 32-symbol windows) on the
summed metrics of both polarizations, with the coarse offset of Y tracked as in the carrier-phase
unit but held without a modulo, so that a step of it past a multiple of 8 carries a quadrant into
Y, and one quadrant unwrap, training correlation for swap, conjugation and quadrant, the
frame-number read, pilot-aided slip correction from the first pilot of a run of three, and a
scale correction ahead of the decisions. Each window is derotated
with its own estimate, and slips are corrected retroactively. BER is counted from 2^16 symbols
after the start of decision-directed adaptation.

The carrier loops start 2^14 symbols ahead of decision-directed adaptation, while the equalizer
still adapts by CMA, as the sequencer of the control unit starts carrier phase in its CPR state.
Without that stage the receiver fails on one DP-16QAM record (``chgen`` with 2^19 symbols, seed 4,
13.4 dB, BER 0.143 without the decision-directed gain). There the coarse estimate was
1.6e-3 rad per symbol off. Decision-directed LMS began on windows whose phase estimates were
random, the fine loop wandered to 5.6e-3 rad per symbol, and the Y offset, fed with the same
random coarse winners, walked the long way round from 7 to 0 before the carrier locked after about
30,000 symbols. The X output stayed at BER 0.27. With the acquisition stage the fine loop settles
within 2,048 symbols, the offset holds at 0 and the record gives 1.466e-2 without the gain and
1.456e-2 with it (66 frames). Without the stage and with the gain the record gives 1.458e-2, with
the same walk of the offset, so the gain keeps the error rate low on that record without removing
the fault.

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
     - ``make target1`` over 2^20 symbols; ``top_awgn_qpsk`` and ``top_awgn_16qam`` over 16 frames
       against theory in the test suite
     - Measured, see below
   * - 2: combined impairments within 0.5 dB of the float AWGN result
     - ``make target2``, channel with 5,000 ps/nm loaded as known, 200 kHz, 2 GHz, 200 ppm and
       50 krad/s, at 32 and at 24 codes RMS; each impairment alone in ``top_imp_*``
     - Measured, see below
   * - 3: no lost, duplicated or slipped symbols under reconfiguration
     - ``make target3`` (``top_mod_switch``, ``top_taps_step``, ``top_cd_change``) with the symbol
       accounting of ``dv/top/accounting.cpp``
     - Measured, see Control and reconfiguration tests
   * - 4: acquisition within 2^18 symbols (2^21 with the scan)
     - ``make target4``, symbol count from the starting write to the first LLR frame
     - Measured, see Control and reconfiguration tests

Target results
--------------

``make target1`` runs five points of each modulation, at the Es/N0 of theoretical BER 1e-2 and at
+-0.25 and +-0.5 dB around it, over 256 frames (2^20 symbols per polarization) each. Each point is
one run of ``+test=link`` that writes its channel record, on which ``rx_float.py`` then runs. The float receiver
counts the frames from 2^16 symbols after the start of its decision-directed stage to the end of
the same record (about 280 frames). The Es/N0 at BER 1e-2 is interpolated in log BER between the
two points around it, and where a curve does not cross 1e-2 inside the points the mean point
penalty is used instead. ``JOBS`` (2) points run at once. ``make target2`` runs DP-16QAM at the
same five points with all target 2 impairments on the RTL and compares with the float receiver
on the AWGN-only records of the same seeds. It then runs the three points from the theoretical
Es/N0 to 0.5 dB above it again at 24 codes RMS, the low end of the input range, with the records
at that level (``--level 24 --offsets 0,0.25,0.5``).

Target 1 (``make target1``, seeds 3 and 4) on this revision, with the joint phase search, the
sign product of the front-end correlation, the step gear of the DC removal and the separation
verdict, kick and level shift of the adaptation, and the float receiver with carrier acquisition
ahead of DD:

.. list-table::
   :header-rows: 1

   * - Es/N0
     - RTL BER
     - Float BER
     - RTL against theory
     - RTL against float
   * - 6.833 dB (QPSK)
     - 1.513e-2
     - 1.481e-2
     - 0.117 dB
     - 0.034 dB
   * - 7.083 dB
     - 1.286e-2
     - 1.259e-2
     - 0.116 dB
     - 0.032 dB
   * - 7.333 dB
     - 1.079e-2
     - 1.062e-2
     - 0.107 dB
     - 0.022 dB
   * - 7.583 dB
     - 9.036e-3
     - 8.846e-3
     - 0.110 dB
     - 0.029 dB
   * - 7.833 dB
     - 7.412e-3
     - 7.335e-3
     - 0.097 dB
     - 0.013 dB
   * - 13.403 dB (16QAM)
     - 1.497e-2
     - 1.511e-2
     - 0.158 dB
     - -0.017 dB
   * - 13.653 dB
     - 1.295e-2
     - 1.244e-2
     - 0.162 dB
     - 0.067 dB
   * - 13.903 dB
     - 1.104e-2
     - 1.065e-2
     - 0.154 dB
     - 0.057 dB
   * - 14.153 dB
     - 9.433e-3
     - 8.996e-3
     - 0.162 dB
     - 0.071 dB
   * - 14.403 dB
     - 7.955e-3
     - 7.697e-3
     - 0.163 dB
     - 0.047 dB

.. list-table::
   :header-rows: 1

   * - Modulation
     - RTL at BER 1e-2
     - Float at BER 1e-2
     - Against theory (0.2 dB)
     - Against float (0.1 dB)
     - Result
   * - DP-QPSK
     - 7.440 dB
     - 7.415 dB
     - 0.107 dB
     - 0.025 dB
     - Pass
   * - DP-16QAM
     - 14.060 dB
     - 13.996 dB
     - 0.158 dB
     - 0.064 dB
     - Pass

The ten points and the point with Y 45 degrees behind X (Carrier phase of each polarization)
took 549 s at two jobs on a machine at a load average near 8. The float receiver is 0.082 dB
(DP-QPSK) and 0.093 dB (DP-16QAM) from theory. Its DP-16QAM point at 13.403 dB lies 0.08 dB above
its other points. Both crossings are interpolated between the point at the theoretical Es/N0 and
the point 0.25 dB above it, so the 13.403 dB point does not enter them. The campus results over
2^20 symbols are given under Campus build.

The same seeds gave the results below on earlier RTL, each against theory and against the float
receiver. The last row ran the DP-16QAM half only (``targets.py target1 --mods 1``).

.. list-table::
   :header-rows: 1

   * - Front end
     - DP-QPSK
     - DP-16QAM
   * - Earlier Gram-Schmidt step
     - 0.111 dB, 0.030 dB
     - 0.199 dB, 0.106 dB (missed the float limit)
   * - Fixed Gram-Schmidt step, earlier correlation
     - 0.106 dB, 0.024 dB
     - 0.170 dB, 0.077 dB
   * - Sign product of the correlation, before the step gear of the DC removal
     - not run
     - 0.167 dB, 0.073 dB

The 16-frame ``top_awgn_16qam`` measured BER 1.137e-2 (0.200 dB) with the fixed step and
1.145e-2 (0.211 dB) with the sign product and a DC removal of one step size. With the step gear of
the DC removal (the front-end document, DC removal) it measures BER 1.136e-2, 0.198 dB, and
passes, and ``top_awgn_qpsk`` measures 0.125 dB.

The 16 frames of these tests start with the second frame out, while the equalizer still relaxes
from its acquisition step, and at most seeds their penalty lies close to the limit. In the
reference model on the channel of ``top_awgn_16qam`` over seeds 1 to 60 (``bash
dv/model/run_closed_loop.sh awgn 1 60 1 13.90``) the runs pool to 0.198 dB and spread by
0.022 dB rms, and 25 of the 60 lie above 0.2 dB. Frames 1 to 3 lose 0.305, 0.246 and 0.234 dB
and frames 4 to 16 between 0.157 and 0.202 dB. The front end takes a small share. The same seeds
pool to 0.197 dB with DC removal off (eighth argument ``0x210``) and to 0.198 dB with the
Gram-Schmidt adaptation off (``0x20a``), and paired seed by seed each lies within 0.002 dB of
the run with the reset settings.

Without the joint phase search the same target gave DP-QPSK 0.164 dB and 0.025 dB and DP-16QAM
0.245 dB and 0.068 dB against a float receiver 0.18 dB from theory on DP-16QAM.

The 16QAM loss was traced stage by stage on the unit-boundary buses of a ``+test=awgn_16qam`` run
(13.90 dB, seed 4, 16 frames). The SNR of each stage is fitted against the transmitted data
symbols, and the decision error rate counts symbols on the wrong side of the fixed 16QAM
thresholds after carrier phase. Before is RTL without the decision-directed gain correction, with
the spike start and with one step size, and After is RTL with the adaptation of the adaptation
unit document.

.. list-table::
   :header-rows: 1

   * - Stage
     - Before
     - After
   * - Best 15-tap least-squares equalizer of the equalizer input (``tr_*``)
     - 13.99 dB
     - 13.99 dB
   * - Equalizer output, X / Y, and gain
     - 13.15 / 13.24 dB, 0.951
     - 13.66 / 13.70 dB, 0.997
   * - Carrier-phase output, X / Y
     - 12.95 / 13.08 dB
     - 13.56 / 13.56 dB
   * - Decision error rate, X / Y
     - 7.5 % / 7.0 %
     - 4.96 % / 4.95 %
   * - BER and penalty against theory (16 frames)
     - 1.86e-2, 1.05 dB
     - 1.25e-2, 0.35 dB

These SNR figures fit one gain over the whole run. That fit also counts the slow common phase
of the equalizer output, which drifts by 0.1 to 0.13 rad over 2^19 symbols and which carrier
phase removes, so it overstates the equalizer loss. The stage breakdown below fits one gain per
512 symbols.

Stage breakdown
~~~~~~~~~~~~~~~

``stages.py`` (in ``dv/float``) scores every stage of a receiver against the transmitted symbols
on the same channel record. The reference is an ideal receiver: the ideally timed ADC samples
after the float front end and dispersion compensation, the best 2x2 T/2 equalizer of the
variant's tap count fitted by least squares with the transmitted symbols known, and known carrier
phase. The stages then replace it one at a time and cumulatively:

* timing: the same least-squares equalizer on the float timing output, or on the RTL equalizer
  input (``tr_*``, which also carries the fixed-point front end and dispersion compensator),
* equalizer: the adaptive equalizer output, with the phase and gain of each 512-symbol chunk
  fitted from the transmitted symbols,
* carrier phase: the carrier-phase output, with the gain of each chunk fitted and its phase only
  rounded to a quadrant, so that the phase error of the search stays in,
* decisions: the receiver's own BER (the float ``measure`` step, the RTL LLR signs).

Each stage's BER over the data symbols gives a point penalty against theory at that Es/N0, and
the share of a stage is the change in penalty that it adds. ``stages.py run`` simulates the five
target 1 points with ``+dump_streams`` (equalizer input and output, carrier-phase output and
decisions in TRACK) and ``+record``, and ``stages.py PREFIX ...`` scores records written before.

``stages.py`` on the target 1 records of the metro build at ``P`` = 8 (256 frames, seeds 3 and 4,
written by ``stages.py run``) gives the shares below. The DP-16QAM shares are read at BER 1e-2
from the five points. DP-QPSK was scored at its middle point (7.333 dB) only, as point penalties.

.. list-table::
   :header-rows: 1

   * - Stage
     - DP-16QAM float
     - DP-16QAM RTL
     - DP-QPSK float
     - DP-QPSK RTL
   * - Ideal receiver (15-tap least squares, known phase)
     - 0.022 dB
     - 0.022 dB
     - 0.010 dB
     - 0.010 dB
   * - Timing
     - 0.003 dB
     - 0.037 dB
     - 0.000 dB
     - 0.020 dB
   * - Equalizer
     - 0.009 dB
     - 0.054 dB
     - 0.007 dB
     - 0.019 dB
   * - Carrier phase
     - 0.116 dB
     - 0.122 dB
     - 0.121 dB
     - 0.130 dB
   * - Decisions
     - -0.001 dB
     - 0.011 dB
     - 0.001 dB
     - -0.001 dB
   * - Total against theory
     - 0.149 dB
     - 0.245 dB
     - 0.139 dB
     - 0.178 dB

The first four rows are scored over the same data symbols on both sides. The last row is the
receiver's own BER, counted by the float receiver over its own frames of the record and by the
RTL over the 256 frames of the LLR port, so the RTL total equals the ``make target1`` result.
Carrier phase has the largest share in both receivers. The RTL adds about 0.035 dB in the front
end, dispersion compensator and timing, and 0.045 dB in the equalizer.

The float receiver in this table includes the decision-directed gain (see Equalizer floor). With
it the DP-16QAM half of ``make target1`` (``targets.py target1 --mods 1``, 31 minutes at three
jobs) measures the float receiver at 14.051 dB and the RTL of the table at 14.148 dB at BER 1e-2,
which is 0.245 dB from theory and 0.097 dB from the float receiver (limits 0.2 dB and 0.1 dB).
Target 2 uses the same AWGN records for its float curve, so against it the RTL result of
14.388 dB stands at 0.337 dB (limit 0.5 dB). That figure is computed, because ``make target2``
was not run with this float receiver. The DP-QPSK half of ``make target1`` and the campus curves
were not measured with this float receiver.

With the joint phase search, ``stages.py run --mods 1`` gives the DP-16QAM shares below on the
metro and the campus build at ``P`` = 8 (``VARIANT=campus`` for campus), both with the earlier
Gram-Schmidt step of the front end. The metro float receiver has carrier acquisition ahead of DD,
and the campus float receiver does not. Three of the five
campus runs ended in a crash of the harness at exit (``munmap_chunk(): invalid pointer``) after
their stream dumps were complete, so their RTL decisions are the BER of the ``VARIANT=campus make
target1`` run of the same seed and point, which gave the same BER as the stage run at the two
points where both finished.

.. list-table::
   :header-rows: 1

   * - Stage
     - Metro float
     - Metro RTL
     - Campus float
     - Campus RTL
   * - Ideal receiver (least squares of the variant's tap count, known phase)
     - 0.022 dB
     - 0.022 dB
     - 0.007 dB
     - 0.007 dB
   * - Timing
     - 0.003 dB
     - 0.037 dB
     - 0.001 dB
     - 0.032 dB
   * - Equalizer
     - 0.008 dB
     - 0.053 dB
     - 0.013 dB
     - 0.129 dB
   * - Carrier phase
     - 0.061 dB
     - 0.078 dB
     - 0.059 dB
     - 0.076 dB
   * - Decisions
     - -0.001 dB
     - 0.009 dB
     - -0.002 dB
     - 0.015 dB
   * - Total against theory
     - 0.093 dB
     - 0.199 dB
     - 0.077 dB
     - 0.258 dB

With the joint search the carrier-phase share is about 0.06 dB in the float receiver and 0.08 dB
in the RTL, against 0.12 dB in the table before, which has no joint search. The RTL timing share
is the same on both builds, so it does not come from the dispersion compensator, which campus does
not have. It comes from the Gram-Schmidt loop of the front end with its earlier step, whose step
noise moved the Q gain by 1.4 % rms at ``P`` = 8 (the front-end document gives the replay). On the
campus build the RTL equalizer output has a mean squared error
3.1 to 3.2 % above that of the 31-tap least-squares equalizer of its own input (13.903 dB, every
512-symbol chunk fitted with its own gain), against 1.3 % for the 15-tap metro equalizer on the record of the same seed.
The excess grows with the tap count, as the misadjustment of the adaptation does at a fixed step
(the adaptation document, Stability and misadjustment), while the float receiver divides its step
by the tap count. A static least-squares fit of the same input with taps rounded to the 10-bit
grid costs 0.012 dB of that share, and to a grid four times finer 0.002 dB.

With the fixed Gram-Schmidt step, ``stages.py`` on one metro run at 13.903 dB (seed 4, written
with the same options as ``stages.py run``) gives RTL point penalties of 0.039 dB after timing,
0.092 dB after the equalizer, 0.157 dB after carrier phase and 0.166 dB for the decisions,
against 0.060, 0.112, 0.197 and 0.207 dB with the earlier step. The timing stage is then
0.013 dB above the float receiver (0.026 dB) instead of 0.034 dB. The other four metro points
were not scored with the fixed step.

The campus excess was taken apart on the streams of ``+test=link`` runs of the campus build with
the fixed Gram-Schmidt step and the metro tap grid (DP-16QAM, 13.903 dB, seed 4, 128 frames,
``+dump_streams``), with ``+mu_track`` 10, 11 and 12, which give 16QAM tracking steps of
8, 9 and 10. Against the least-squares equalizer of the same input samples and window, the
output error was 3.8 %, 3.3 % and 3.4 % higher over the run. In every run it fell from 6 to 7 %
in the first eighth of the run (65,536 symbols) to 2.3 to 3.0 % in the last, and the three runs
gave BER 1.168e-2, 1.155e-2 and 1.160e-2. A float64 replay of the DD adaptation on the dumped input and decisions
(one error in eight symbols, the 51-cycle loop delay, the gain and the rounding of errors and
outputs), started from the least-squares taps, gave the steady-state excess below.

.. list-table::
   :header-rows: 1

   * - Tap grid
     - Step 8
     - Step 9
     - Step 10
   * - 10-bit taps on the metro grid
     - 3.0 %
     - 1.9 %
     - 1.1 %
   * - Grid twice as fine
     - 2.3 %
     - 1.3 %
     - not run
   * - Unrounded taps
     - 1.9 %
     - 1.0 %
     - not run

In steady state the campus excess is misadjustment and tap rounding in about equal parts. The
rest of the RTL excess at steps 9 and 10 is the excess that the acquisition steps leave along the
noise-only directions of the input, which relaxes over the whole run. The least-squares taps of
that input have a centre tap of 97, so the rounding step is large against the taps. The campus
build therefore takes the finer grid and the tracking step of 9 (the equalizer and adaptation
documents). ``python3 dv/float/eq_replay.py PREFIX`` gives the comparison and the replay on a
run written with ``+record`` and ``+dump_streams``.

With the finer grid and the step of 9, ``VARIANT=campus stages.py run --mods 1`` gives the campus
shares below (the same records as ``VARIANT=campus make target1``, whose BER every stage run
reproduced). None of the five runs crashed at exit. The crash of the earlier runs came from the
stream dump being written after its file was closed.

.. list-table::
   :header-rows: 1

   * - Stage
     - Campus float
     - Campus RTL
   * - Ideal receiver (31-tap least squares, known phase)
     - 0.007 dB
     - 0.007 dB
   * - Timing
     - 0.001 dB
     - 0.014 dB
   * - Equalizer
     - 0.013 dB
     - 0.068 dB
   * - Carrier phase
     - 0.057 dB
     - 0.070 dB
   * - Decisions
     - -0.001 dB
     - 0.013 dB
   * - Total against theory
     - 0.077 dB
     - 0.172 dB

Against the campus shares of the table with the earlier Gram-Schmidt step, the equalizer share is
0.068 dB instead of 0.129 dB (tap grid and step) and the timing share 0.014 dB instead of
0.032 dB (front end). The RTL
equalizer stays 0.055 dB above the float receiver through misadjustment, tap rounding and the
acquisition excess that relaxes at the start of each record.

Carrier phase of each polarization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The channel of ``+test=link`` can give each polarization a static carrier phase through the
Jones matrix diag(e^(j (c + f)), e^(j (c - f))), where ``+pol_phase`` sets 2f (Y that many
degrees behind X) and ``+carrier_phase`` sets c. ``make target1`` runs DP-16QAM with
``+pol_phase_deg=45`` at 14.10 dB (theory plus 0.2 dB) over 256 frames beside its curves, on the
seed of the 16QAM curve, and requires a BER of 1e-2 or less. It then runs the group
``target1`` (``tests/cases/target1.txt``), whose two tests count 66 frames from the fifth frame
after the first LLR frame at 14.10 dB with ``+pol_phase_deg=45``, once with c = 0 and once with c =
42.17 degrees (0.736 rad), and pass at a BER of 1e-2 or less (``+skip_frames=5``,
``+max_ber=1e-2``). In the first both polarizations
lie 22.5 degrees off the axes.

The loss of DP-16QAM with a static phase follows the phase of each polarization modulo an
eighth turn and not the difference of the two. With 66 frames at 14.10 dB (seed 4), the RTL
before the sign product of the front-end correlation (the front-end document, Gram-Schmidt
orthogonalization) gave the BER below. With the phases of both polarizations near the axes
(0 degrees) or near 45 degrees the loss was absent, with one or both near 22.5 degrees it was
0.14 to 0.16 dB.

.. list-table::
   :header-rows: 1

   * - X and Y phases
     - Former correlation
     - Sign product
   * - 0 and 0 degrees
     - 9.791e-3
     - 9.790e-3
   * - 22.5 and -22.5 degrees (``+pol_phase_deg=45``)
     - 1.074e-2
     - 9.829e-3
   * - 22.5 and 22.5 degrees
     - 1.085e-2
     - 9.793e-3
   * - 42.17 and 42.17 degrees
     - 9.877e-3
     - not run
   * - 64.67 and 19.67 degrees
     - 1.086e-2
     - 9.837e-3
   * - 87.17 and -2.83 degrees
     - 9.950e-3
     - not run
   * - 22.5 and -22.5 degrees, FE_CFG.GS_EN low
     - 9.850e-3
     - not run

``stages.py`` on the records of the first two rows placed the loss ahead of the equalizer. The
best 15-tap least-squares equalizer of the ``tr_*`` stream lost 0.155 dB against theory at
45 degrees and 0.031 dB at 0 degrees, while the float receiver on the same records lost 0.010
and 0.019 dB at that stage, and the RTL equalizer output stayed 1.8 % above its own
least-squares fit in both runs (``eq_replay.py``). The joint phase search and the offset K were
not the cause. Solved on the ADC lanes of the 45-degree record, the earlier correlation settles at
c = -0.081 on X and +0.078 on Y, and the sign product at 0.000 on both.

Over 256 frames at 14.10 dB with ``+pol_phase_deg=45`` (seed 4) this revision gives BER 9.735e-3
(0.157 dB from theory) and the float receiver 9.301e-3 on the same record, and the two
``target1`` group tests give 9.707e-3 and 9.796e-3 (``make target1``). The earlier correlation
gave 1.074e-2 (0.307 dB) over 256 frames and 1.074e-2 and 1.084e-2 in the group, and the sign
product before the step gear of the DC removal gave 9.785e-3, 9.829e-3 and 9.769e-3. With the
step gear ``top_pol_phase45_16qam`` (``tests/cases/accuracy.txt``) gave 9.770e-3.
With the sign product ``make target2`` gives 0.320 dB against the float receiver's AWGN result
(limit 0.5 dB) on the metro build at P = 8.

On the campus build at P = 8 (``VARIANT=campus make target1``) the 256-frame point gives BER
9.701e-3 (0.151 dB from theory) and the float receiver 9.214e-3, and the two group tests give
9.833e-3 and 1.008e-2, so the second misses its limit and is listed as a known failure. Before the
step gear of the DC removal the two tests gave 9.953e-3 and 1.009e-2, and the campus run of the
channel of the second without the phases (seed 5, no ``+pol_phase_deg``) gave 1.003e-2, so the
campus miss does not come from the phase. P = 64 was not run with the sign product.

Equalizer floor
~~~~~~~~~~~~~~~

The equalizer loss was taken apart on the streams of one ``+test=link`` run (DP-16QAM, 13.903 dB,
seed 4, 96 frames, ``+dump_streams``), with ``+mu_track`` setting MU_TRACK in the commit that
starts the acquisition. SNRs are fitted per 512 symbols and given for X and Y.

.. list-table::
   :header-rows: 1

   * - Tracking step (MU_TRACK)
     - Least squares of ``tr_*``
     - Equalizer output
     - Carrier-phase output
     - Point penalty
   * - 6 (8)
     - 13.84 / 13.85 dB
     - 13.65 / 13.66 dB
     - not scored
     - not recorded (the run ended before its result line)
   * - 8 (10, the reset value)
     - 13.84 / 13.85 dB
     - 13.77 / 13.78 dB
     - 13.63 / 13.64 dB
     - 0.267 dB
   * - 10 (12)
     - 13.84 / 13.85 dB
     - 13.77 / 13.78 dB
     - not scored
     - 0.262 dB

The equalizer output stays 0.07 dB below the least-squares equalizer of its own input at steps 8
and 10, and carrier phase costs 0.13 dB more. The candidates named for a floor were checked as
follows.

* Alignment. The equalizer output equals the filter of ``tr_*`` at the window positions of the
  equalizer specification to within -34 dB (the rest is tap motion during the run), and the
  excess over least squares is the same on every lane (0.063 to 0.079 dB) and every index
  residue modulo 8. The decisions of ``cpr_fb_*`` fit the output of the same tag.
* Decision errors. A least-squares equalizer fitted to the RTL decisions of the error symbols
  (about 5 % of them wrong) is 0.005 dB below one fitted to the transmitted symbols. In float, the fixed
  point of decision-directed adaptation with gain-corrected decisions and the blind phase search
  is 0.0002 dB from least squares at 13.9 dB. A data-aided update on training and pilots would
  therefore gain nothing measurable, and it was not built.
* Fixed point. The adaptation was replayed in float64 on the dumped ``tr_*`` stream with integer
  errors, gradients, roundings, gain, 10-bit taps, the 51-cycle loop delay and one error in eight
  symbols. At step 8 it reaches 13.81 / 13.82 dB with the transmitted symbols and 13.79 /
  13.80 dB with the RTL decisions. Unquantized taps gain 0.02 dB, and one error in four symbols at
  step 9 (the same tracking time) gains 0.018 dB. The 0.025 dB between the replay and the RTL was
  not traced.
* Gain path. In the replay the error power settles at 622 (3.8 % against a least-squares error
  of 4.15 %, because wrong decisions shorten the error), which leaves the output gain 0.4 % low. The gain does not
  enter an SNR fitted with its own gain, and the carrier-phase output sits at 510 to 514 of 512.

Without the decision-directed gain the decisions and the phase search of the float receiver see a
constellation about 4 % small. The gain lowers its DP-16QAM point penalty at 13.9 dB from
0.183 dB to 0.154 dB (``rx_float.py`` with and without the gain, on a ``chgen`` record of 1.3
million symbols, seed 4), and its penalty at BER 1e-2 on the target 1 records from 0.177 dB to
0.149 dB. No fault was found in the error, gradient, decision or tap-update path of the RTL. Its
equalizer share comes from
misadjustment, the 10-bit taps and the untraced part above, and the largest share of both
receivers is carrier phase.

Target 2 (``make target2``, seed 4, DP-16QAM with 5,000 ps/nm loaded, 200 kHz, 2 GHz, 200 ppm
and 50 krad/s on the RTL, AWGN only on the float receiver):

.. list-table::
   :header-rows: 1

   * - Es/N0
     - RTL BER
     - Float BER, AWGN only
     - RTL against theory
     - RTL against float
   * - 13.403 dB
     - 1.793e-2
     - 1.554e-2
     - 0.484 dB
     - 0.259 dB
   * - 13.653 dB
     - 1.560e-2
     - 1.330e-2
     - 0.481 dB
     - 0.275 dB
   * - 13.903 dB
     - 1.343e-2
     - 1.128e-2
     - 0.473 dB
     - 0.285 dB
   * - 14.153 dB
     - 1.157e-2
     - 9.516e-3
     - 0.479 dB
     - 0.303 dB
   * - 14.403 dB
     - 9.907e-3
     - 7.968e-3
     - 0.486 dB
     - 0.321 dB

The RTL reaches BER 1e-2 at 14.388 dB, 0.308 dB above the float AWGN-only result of 14.080 dB
against a limit of 0.5 dB, so target 2 is met. The five points took 15 minutes at two jobs.

The loss was traced to the tracking step with single impairments on ``+test=link`` (DP-16QAM,
13.90 dB, seed 4, 48 frames), with SHADOW.MU_TRACK set in the immediate commit that starts the
16QAM acquisition. The 50 krad/s rotation alone cost 0.37 dB over the AWGN run at a tracking
step of 10, 0.09 dB at 8 and 0.10 dB at 7. The AWGN run itself was 0.289 dB from theory at 10
and 0.287 dB at 8. With all target 2 impairments the cost over the AWGN run was 0.31 dB at a
step of 9 and 0.24 dB at 7 and 8. A tracking step of 8 for both modulations made the DP-QPSK
points of target 1 0.02 to 0.03 dB worse, so 16QAM tracking blocks use a step two shifts below
MU_TRACK (8 with the reset value) and QPSK keeps MU_TRACK, as the adaptation document gives under
Gradient and tap update. The 16QAM runs of target 2 and target 1 take the same steps with one
tracking step for both modulations and with the two, and the 13.903 dB point of target 2 repeated
with the two gave the same 107,431 errors. The DP-QPSK point at 7.333 dB of target 1 repeated
with them gave 1.134e-2, against 1.079e-2 in the target 1 table.

Impairment results
------------------

DP-QPSK at 12 dB (theory 3.43e-5) over 32 frames (4.9997 x 10^5 bits), ``P`` = 8, fixed seeds from
``accuracy.txt``. Wall times are from two runs at once on a shared machine with a load
average of 25 to 38 on eight cores, so a quiet machine is faster.

.. list-table::
   :header-rows: 1

   * - Test
     - Errors
     - Penalty against theory
     - Monitors
     - Wall time
   * - ``top_imp_cd_0``
     - 21
     - 0.11 dB
     - MON_CD 0
     - 39 s
   * - ``top_imp_cd_p2500``
     - 31
     - 0.32 dB
     - MON_CD 2,500
     - 44 s
   * - ``top_imp_cd_m2500``
     - 26
     - 0.22 dB
     - MON_CD -2,500
     - 68 s
   * - ``top_imp_cd_p5000``
     - 23
     - 0.15 dB
     - MON_CD 5,000
     - 65 s
   * - ``top_imp_cd_m5000``
     - 27
     - 0.24 dB
     - MON_CD -5,000
     - 34 s
   * - ``top_imp_linewidth``
     - 44
     - 0.52 dB
     -
     - 30 s
   * - ``top_imp_freq_p2g``
     - 16
     - -0.04 dB
     - coarse +2,006.5 MHz, tracked +2,000.04 MHz
     - 45 s
   * - ``top_imp_freq_m2g``
     - 26
     - 0.22 dB
     - coarse -2,004.6 MHz, tracked -2,000.04 MHz
     - 42 s
   * - ``top_imp_ppm_p200``
     - 26
     - 0.22 dB
     - MON_TR +200.5 ppm
     - 35 s
   * - ``top_imp_ppm_m200``
     - 33
     - 0.35 dB
     - MON_TR -202.8 ppm
     - 36 s
   * - ``top_imp_sop``
     - 23
     - 0.15 dB
     -
     - 30 s
   * - ``top_foe_edge_p``
     - 32
     - 0.34 dB
     - coarse +2,500.6 MHz, tracked +2,499.99 MHz
     - 28 s
   * - ``top_foe_edge_m``
     - 25
     - 0.20 dB
     - coarse -2,500.2 MHz, tracked -2,499.92 MHz
     - 26 s
   * - ``top_foe_beyond_p``
     - 22
     - 0.13 dB
     - coarse +2,750.3 MHz, tracked +2,750.03 MHz
     - 25 s
   * - ``top_foe_beyond_m``
     - 23
     - 0.15 dB
     - coarse -2,750.7 MHz, tracked -2,750.04 MHz
     - 14 s
   * - ``top_foe_alias_p``
     - no frame
     -
     - coarse -3,478.5 MHz, SEQ_INFO cause 4 from FS to CMA, two time-outs
     - 29 s
   * - ``top_foe_alias_m``
     - no frame
     -
     - coarse +3,479.0 MHz, SEQ_INFO cause 4 from FS to CMA, two time-outs
     - 27 s
   * - ``top_ambiguity_*`` (16 tests)
     - 3 frames each
     -
     - published state equal to the transform in all 16
     - 13 to 27 s each

The coarse estimate at zero offset was between -6.8 and +6.9 MHz in these runs, against 0.28 MHz
in a unit testbench of the offset estimator at 20 dB with 2^12 symbols, whose cases the top-level
cases of the offset estimator replace.

Full parallelism
----------------

``dv/top/run_p64.sh`` (``make test-p64``) builds the harness from ``rtl/sbr_metro_p64.f`` and
``rtl/sbr_campus_p64.f`` through ``run_top.sh`` and runs the tests below on each, two at a time,
with the names ``top_p64_`` (metro) and ``top_campus_p64_`` (campus). The campus build runs them
without the loop tests. The harness is the one of ``P`` = 8. Only the test lengths change, because
every acquisition step that counts beats spans eight times more symbols. Variants can be named on the command line
(``bash dv/top/run_p64.sh campus``) and tests selected with ``P64_TESTS``.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass criteria
   * - ``top_p64_model_<unit>``
     - DP-QPSK at 12 dB, 14,000 cycles after ACQ_START
     - As ``top_model_<unit>``
   * - ``top_p64_model_ppm_p200_<unit>``, ``top_p64_model_ppm_m200_<unit>``
     - As above with a sampling offset of +200 and -200 ppm
     - As ``top_model_<unit>``
   * - ``top_p64_model_chain_qpsk``, ``top_p64_model_chain_16qam``, ``top_p64_model_chain_ppm_p200``
     - As ``top_model_chain``, at most 14,000 cycles, the last with DP-QPSK at +200 ppm
     - As ``top_model_chain``
   * - ``top_p64_awgn_qpsk``, ``top_p64_awgn_16qam``
     - As ``top_awgn_*``, 8 frames, 2^20 symbols allowed for the first frame
     - Frames in sequence with the right modulation, penalty at most 0.2 dB
   * - ``top_p64_ppm_p200``, ``top_p64_ppm_m200``
     - DP-QPSK at 12 dB with +200 and -200 ppm, 8 frames, 2^20 symbols allowed for the first frame
     - As ``top_imp_ppm_*``
   * - ``top_p64_acquisition``
     - The first frame of each AWGN and sampling-offset test
     - Within 2^18 symbols of the start
   * - ``top_p64_loops_p200``, ``top_p64_loops_m200``
     - DP-QPSK at 12 dB with +200 ppm, +2 GHz and 200 kHz linewidth (and with -200 ppm and
       -2 GHz), ACQ_START, then 2^19 symbols in TRACK
     - See below

The acquisition time is checked separately from the BER because it exceeded its budget at ``P`` = 64
on earlier RTL (see the results below), and a BER test that failed on it would measure nothing.

Loop test
~~~~~~~~~

``+test=loops`` follows the status that each acquisition step waits for, from the rise of the
step's own enable or start pulse: ``tr_sts_lock`` after ``seq_tr_en``, ``eqa_sts_converged`` after
``seq_eqa_init``, ``foe_sts_coarse_done`` after ``seq_foe_go``, ``cpr_sts_lock`` after
``seq_cpr_en`` and ``fs_sts_lock`` after ``seq_fs_en``. It also follows the error of the frequency
word ``foe_sts_freq`` against the channel offset from the coarse estimate on. All registers keep
their reset values. Once STATUS reads TRACK the test holds the link for ``+hold_symbols`` and
fails on any of the following:

* a fall of any of the five status flags, a restart (SEQ_INFO.RESTARTS), an ``eqa_evt_diverge``
  or a cycle slip (CNT_CPR_FS.SLIP) in TRACK, or STATUS leaving TRACK,
* a timing pull-in longer than the 2^14 symbols that the timing unit document gives as its share
  of the acquisition budget,
* a frequency word more than 2 MHz from the offset over the second half of the hold,
* MON_TR more than 25 ppm from the sampling offset,
* frames out of sequence, or a BER penalty above 0.7 dB.

The pull-in times are logged in cycles and symbols, the carrier-phase lock also in 32-symbol
windows, together with the last cycle after the coarse estimate in which the frequency word was
more than 2 MHz from the offset.

Results at full parallelism
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs below were made one by one with the options of ``tests/cases/p64.txt`` unless a figure says
otherwise, two at a time on a machine with a load average of 25 to 35.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Figures
   * - ``top_p64_model_<unit>``
     - pass for fe, cdc, cdg, tr, eq, eqa, foe, cpr and fs
     - Run for 7,000 cycles, which ended before frame lock, so the demapper had no beat to compare.
       The 14,000 cycles of the script were not run on this RTL
   * - ``top_p64_model_ppm_p200_<unit>``
     - pass for fe, cdc, cdg, tr, eq, eqa, foe, cpr and fs
     - Run for 10,000 cycles, with no demapper beat as above
   * - ``top_p64_model_chain_16qam``
     - pass
     - 489 beats and 7 frames equal by cycle 8,523
   * - ``top_p64_awgn_qpsk``
     - pass
     - BER 1.140e-2 over 171,864 bits at 7.33 dB, penalty 0.187 dB
   * - ``top_p64_awgn_16qam``
     - fail
     - BER 1.175e-2 over 281,232 bits at 13.90 dB, penalty 0.253 dB, as at ``P`` = 8
       (``top_awgn_16qam``)
   * - ``top_p64_ppm_p200``, ``top_p64_ppm_m200``
     - pass
     - BER 3.49e-5 and 4.07e-5 over 171,864 bits each at 12 dB, penalty 0.009 and 0.090 dB
   * - ``top_p64_acquisition``
     - fail
     - First frame after 284,288 symbols in ``top_p64_awgn_qpsk`` (limit 262,144), and after
       225,536, 232,064 and 226,752 symbols in ``top_p64_awgn_16qam``, ``top_p64_ppm_p200`` and
       ``top_p64_ppm_m200``
   * - ``top_p64_loops_p200``, ``top_p64_loops_m200``
     - pass
     - See the loop table
   * - ``top_campus_p64_model_chain_ppm_p200``
     - pass
     - 317 beats and 5 frames equal by cycle 8,019
   * - ``top_campus_p64_awgn_qpsk``
     - pass
     - BER 1.091e-2 over 140,616 bits at 7.33 dB, penalty 0.123 dB, first frame after 491,648 symbols
   * - ``top_campus_p64_ppm_m200``
     - pass
     - 6 errors in 171,864 bits at 12 dB (theory 3.43e-5), penalty 0.009 dB, MON_TR -199.9 ppm
   * - ``top_campus_p64_acquisition``
     - fail
     - First frame of ``top_campus_p64_ppm_m200`` after 491,776 symbols, with about 5,190 cycles
       in CMA

The metro rows above come from RTL in which the error-power period of the adaptation unit is a
fixed number of symbols (128 blocks at ``P`` = 64). The model comparisons were not run on that
build, because its adaptation model did not follow that period. About 2,800 to 3,000 cycles of
every acquisition lie outside CMA, which leaves eight to ten periods for CMA within the budget. In
``top_p64_awgn_qpsk`` (seed 3) CMA lasted eleven periods (about 1,430 cycles). A probe of
``eqa_sts_err_power`` showed the error power near its final value from the second period on, but it
moved by 10 to 20% from one period to the next until the third stable period in a row ended. Once
the flag was set it moved by 2 to 5%. The same test with seeds 5, 6 and 7 and ``+frames=2`` needed
six, six and ten periods and delivered its first frame after 228,608, 235,584 and 271,040 symbols,
so DP-QPSK at 7.33 dB misses the budget in two of four seeds. In the other runs CMA took five or six
periods (661 to 809 cycles). The acquisition step of 9 puts the CMA loop above the ring-free limit
of Stability and misadjustment in the adaptation unit document, and at ``P`` = 64 one error-power
period is about as long as one ring of that loop. Seeds 3 and 7 run with SHADOW.MU_ACQ = 10 and an
immediate commit instead of ACQ_START showed no such swings and needed eight periods each (first
frame after 251,072 and 246,144 symbols), which is two periods more than the good seeds need at the
step of 9, so the reset step is 9.

The convergence test of the adaptation unit allows a quarter of the previous period, with a limit
of 20,480 for QPSK and 12,288 for 16QAM (section Error power and convergence of the adaptation
unit document). The figures above and the loop figures below were measured on RTL with a tighter
convergence test and without the later timing recovery and carrier-phase features of the
documented RTL. The runs on later RTL are given in the next sections.

Loop figures of ``top_p64_loops_p200`` (seed 31, DP-QPSK at 12 dB, +200 ppm, +2 GHz, 200 kHz) and
``top_p64_loops_m200`` (seed 32, -200 ppm, -2 GHz), each counted from the enable or start pulse of
the step:

.. list-table::
   :header-rows: 1

   * - Loop
     - Plan
     - +200 ppm, +2 GHz
     - -200 ppm, -2 GHz
   * - Timing, ``tr_sts_lock``
     - Median 8,960 symbols at 7.3 dB and 8,512 at 25 dB, at most 2^14 (timing unit document)
     - 207 cycles (13,248 symbols), MON_TR 199.7 ppm
     - 185 cycles (11,840 symbols), MON_TR -196.0 ppm
   * - Adaptation, ``eqa_sts_converged``
     - Not before four periods of 128 blocks, about 540 cycles
     - 792 cycles (50,688 symbols)
     - 792 cycles (50,688 symbols)
   * - Coarse frequency, ``foe_sts_coarse_done``
     - 2^16 symbols of estimate
     - 1,066 cycles (68,224 symbols), error 0.45 MHz
     - 1,067 cycles, error 0.82 MHz
   * - Carrier phase, ``cpr_sts_lock``
     - 16 good windows and the 13-cycle report delay
     - 29 cycles (1,856 symbols)
     - 29 cycles
   * - Fine frequency, ``foe_sts_freq``
     - Well damped at the reset shift of 6 (offset unit document)
     - Inside 2 MHz from the cycle after the coarse word on, worst 1.21 MHz and rms 0.40 MHz over
       the second half of the hold
     - Inside 2 MHz from the cycle after the coarse word on, worst 0.88 MHz and rms 0.41 MHz over
       the second half of the hold
   * - Frame lock, ``fs_sts_lock``
     - Three frames
     - 191 cycles (12,224 symbols)
     - 169 cycles (10,816 symbols)
   * - TRACK, then the hold
     - 2^19 symbols without a fall, restart, divergence or slip
     - From 236,864 symbols, held for 535,872 (131 frames), BER 5.42e-5, penalty 0.24 dB, first
       frame after 236,096 symbols
     - From 233,664 symbols, held for 535,744 (130 frames), BER 5.56e-5, penalty 0.26 dB, first
       frame after 233,472 symbols

Both runs passed. No status flag fell and no slip, divergence or restart occurred in TRACK, and the
step gear rose about 1,000 cycles after TRACK as TRACK_DWELL sets it. Each BER is over 2.0 x 10^6
bits at 12 dB, where theory gives 3.43e-5. Both timing pull-ins lie above the 90th percentile of
the unit model runs (10,368 symbols at 7.3 dB) and inside the 2^14-symbol limit. Two runs cannot
confirm the 2% rate of long pull-ins that the timing unit document gives for ``P`` = 64.

Results with the widened convergence test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The metro harness at ``P`` = 64 was built with ``OPT_FAST=-O0`` in 22 minutes 46 s from RTL with
the widened convergence test and with a scan fill that follows the judgement of each candidate.
Verilator peaked at 7.6 GB and ran beside up to 5 GB of compilers, so the build needs about 12 GB
free. The runs below were made with it, three at a time, on a machine with a load average of 11 to
40, where an acquisition run of about 4,600 cycles took 120 to 410 s. The campus harness at
``P`` = 64 was not built from this RTL, so no campus test has run with it.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Figures
   * - ``top_p64_model_<unit>``
     - pass for all ten units
     - 14,000 cycles, from 256 beats (cdg) to 14,000 (fe) compared, 10,228 of them at the demapper
   * - ``top_p64_model_chain_qpsk``, ``top_p64_model_chain_16qam``
     - pass
     - 509 and 532 beats and 8 frames each equal to the model by cycles 4,019 and 4,023
   * - ``top_p64_model_chain_ppm_p200``
     - pass
     - 385 beats and 6 frames equal to the model by cycle 4,019
   * - ``top_p64_awgn_qpsk``
     - pass
     - BER 1.109e-2 over 156,240 bits at 7.33 dB, penalty 0.147 dB, first frame after 222,848
       symbols
   * - ``top_p64_awgn_16qam``
     - pass
     - BER 1.127e-2 over 312,480 bits at 13.90 dB, penalty 0.187 dB, first frame after 225,536
       symbols
   * - ``top_p64_ppm_p200``, ``top_p64_ppm_m200``
     - pass
     - 3 and 10 errors in 171,864 bits at 12 dB, MON_TR 200.1 and -201.7 ppm, first frame after
       232,064 and 226,752 symbols
   * - ``top_p64_acquisition``
     - pass
     - worst 232,064 symbols of the four runs above (limit 262,144)
   * - ``top_p64_acq_m<mod>_cd<D>_s<n>``
     - pass, seeds 1 to 5 of every point and 2 runs of seed 6
     - worst 236,480 symbols over 52 runs (DP-QPSK at 0 ps/nm, seed 1), limit 262,144
   * - ``top_p64_acq_scan_cd<D>_s<n>``
     - fail, seed 1 at +4,900 ps/nm, the only scan run
     - no frame within 2,097,152 symbols. CD was entered at 67,200 symbols and
       was still the state at the limit, with no restart or time-out after ACQ_START (SEQ_INFO
       0x00010101)
   * - ``top_p64_model_ppm_*``, ``top_p64_loops_*``, every
       ``top_campus_p64_*`` test, ``make target1`` at ``P`` = 64
     - not run
     - see below

Worst first frame of each acquisition point (``make target4``, group ``target4_p64``):

.. list-table::
   :header-rows: 1

   * - Point
     - Runs
     - Passed
     - Worst first frame (symbols)
     - Limit (symbols)
   * - DP-QPSK, 0 ps/nm
     - 6
     - 6
     - 236,480
     - 262,144
   * - DP-QPSK, +2,500 ps/nm
     - 6
     - 6
     - 222,912
     - 262,144
   * - DP-QPSK, -2,500 ps/nm
     - 5
     - 5
     - 223,936
     - 262,144
   * - DP-QPSK, +5,000 ps/nm
     - 5
     - 5
     - 228,032
     - 262,144
   * - DP-QPSK, -5,000 ps/nm
     - 5
     - 5
     - 230,848
     - 262,144
   * - DP-16QAM, 0 ps/nm
     - 5
     - 5
     - 225,856
     - 262,144
   * - DP-16QAM, +2,500 ps/nm
     - 5
     - 5
     - 227,520
     - 262,144
   * - DP-16QAM, -2,500 ps/nm
     - 5
     - 5
     - 227,520
     - 262,144
   * - DP-16QAM, +5,000 ps/nm
     - 5
     - 5
     - 227,136
     - 262,144
   * - DP-16QAM, -5,000 ps/nm
     - 5
     - 5
     - 227,136
     - 262,144
   * - DP-QPSK, +4,900 ps/nm, blind scan
     - 1
     - 0
     - none within the limit
     - 2,097,152

The acquisition tests log the symbol count at which each sequencer state is first seen, polled
every 16 cycles (1,024 symbols). Over the 52 runs with known dispersion the states lasted:

.. list-table::
   :header-rows: 1

   * - State
     - Symbols
   * - SETTLE
     - 64,512 to 65,984
   * - CD (dispersion load)
     - 18,432 to 20,352
   * - TR
     - 9,152 to 15,552
   * - CMA
     - 41,280 to 50,816
   * - FOE
     - 67,072 to 69,056
   * - CPR, where a poll saw it
     - 1,216 to 1,536
   * - FS
     - 8,000 to 13,440
   * - TRACK to the first frame start
     - 2,048 to 3,520

SETTLE waits 1,024 cycles at the reset SETTLE of 4, which at ``P`` = 64 is 2^16 symbols, four times
the 2^14 symbols that the Acquisition budget section of the Sambar-DSP architecture gives front
end and timing lock together. CMA met the convergence test after five to six periods of 128
blocks, against eleven periods in ``top_p64_awgn_qpsk`` with the tighter test.

The scan had not ended after 31,718 cycles in CD. Over the 59 candidates of the reset range that
is more than 537 cycles each, while a metric window takes 256 cycles (SCAN_STEP.DWELL resets to
16384 / P). The generator model of that RTL, run with the swap timing of the compensator, gives 561
cycles per candidate (257 for the window and judgement, 263 for the fill that followed the
judgement, 41 from request to acknowledge) and 2,137,792 symbols for the scan alone. The documented
generator fills the next candidate while the window is measured, and the model check
``cdg_scan_budget`` gives 304 cycles per candidate and 1,183,808 symbols for the scan (see the
generator document, Scan). The runs with that overlap follow in the next section.

The following were not run with this RTL for lack of machine time: ``top_p64_model_ppm_p200``
and ``top_p64_model_ppm_m200``, ``top_p64_loops_p200`` and ``top_p64_loops_m200``,
``make target1`` at ``P`` = 64 (ten runs of about 21,000 cycles, near 35 minutes each at this
load), and every campus test, because the campus harness build waited for a build slot and was
withdrawn.

Results with the overlapped scan fill
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The metro harness at ``P`` = 64 was built from the RTL with the overlapped scan fill
(``VARIANT=metro P=64 bash dv/top/run_top.sh --build-only``) with the default ``OPT_FAST=-O1`` of
``run_top.sh``. Verilator took 13 minutes at 7.6 GB. A compile that ran while Verilator still held
its 7.6 GB was stopped by the out-of-memory killer, so the model was compiled by a second build,
which found the generated model unchanged. Its two fast
translation units (about 212 MB of C++ each) took 32 and 47 minutes at ``-O1`` on a machine with a
load average of 20 to 26, with up to 3.7 GB per compiler. With this build a scan run of about
22,000 cycles took 140 to 230 s, and a ``+test=link`` run of 256 frames (about 21,000 cycles)
8.5 minutes with about a quarter of a processor at a load average near 34. Each run held about
200 MB.

The blind scan (``target4_p64``, DP-QPSK at 12 dB, reset scan registers), each test run with
``P=64 bash dv/top/run_top.sh --one <name>``:

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - First frame (symbols)
     - Chosen (ps/nm)
     - State CD (symbols)
   * - ``top_p64_acq_scan_cd-3700_s1``
     - pass
     - 1,381,248
     - -3,640
     - 1,183,744
   * - ``top_p64_acq_scan_cd1200_s1``
     - pass
     - 1,400,384
     - 1,290
     - 1,183,744
   * - ``top_p64_acq_scan_cd4900_s1``
     - pass
     - 1,386,624
     - 4,860
     - 1,183,360
   * - ``top_p64_acq_scan_cd-3700_s2``
     - pass
     - 1,390,912
     - -3,640
     - 1,183,232
   * - ``top_p64_acq_scan_cd1200_s2``
     - pass
     - 1,381,184
     - 1,290
     - 1,183,424
   * - ``top_p64_acq_scan_cd4900_s2``
     - pass
     - 1,387,648
     - 4,860
     - 1,184,384
   * - ``top_p64_acq_scan_cd-3700_s3``
     - pass
     - 1,388,032
     - -3,640
     - 1,184,192

The time in state CD agrees, to within the 1,024-symbol poll, with the 1,183,808 symbols of the
model check ``cdg_scan_budget``, and the steps from TR to the first frame took 130,304 to 149,952
symbols. The worst run keeps 696,768 symbols of the 2^21-symbol limit. The scan chose the nearest
candidate at -3,700 and 4,900 ps/nm and the second nearest, 90 ps/nm off, at 1,200 ps/nm with
both seeds, which is inside the one step that the test allows. Seeds 3 to 8 of the scan points
were not run, except seed 3 at -3,700 ps/nm.

Target 1 on the same build (``P=64 JOBS=4 python3 dv/float/targets.py target1 --no-build``, seeds 3
and 4, 256 frames per point) took 1,728 s at four jobs. Every run delivered its first frame
after 221,696 to 231,424 symbols, inside the 2^18 symbols of the link test.

.. list-table::
   :header-rows: 1

   * - Es/N0
     - RTL BER
     - Float BER
     - RTL against theory
     - RTL against float
   * - 6.833 dB (QPSK)
     - 1.523e-2
     - 1.482e-2
     - 0.127 dB
     - 0.043 dB
   * - 7.083 dB
     - 1.291e-2
     - 1.260e-2
     - 0.121 dB
     - 0.037 dB
   * - 7.333 dB
     - 1.088e-2
     - 1.061e-2
     - 0.119 dB
     - 0.036 dB
   * - 7.583 dB
     - 9.092e-3
     - 8.850e-3
     - 0.118 dB
     - 0.037 dB
   * - 7.833 dB
     - 7.468e-3
     - 7.300e-3
     - 0.107 dB
     - 0.029 dB
   * - 13.403 dB (16QAM)
     - 1.486e-2
     - 1.447e-2
     - 0.146 dB
     - 0.046 dB
   * - 13.653 dB
     - 1.282e-2
     - 1.244e-2
     - 0.145 dB
     - 0.050 dB
   * - 13.903 dB
     - 1.100e-2
     - 1.063e-2
     - 0.149 dB
     - 0.054 dB
   * - 14.153 dB
     - 9.283e-3
     - 9.012e-3
     - 0.138 dB
     - 0.044 dB
   * - 14.403 dB
     - 7.880e-3
     - 7.597e-3
     - 0.149 dB
     - 0.052 dB

.. list-table::
   :header-rows: 1

   * - Modulation
     - RTL at BER 1e-2
     - Float at BER 1e-2
     - Against theory (0.2 dB)
     - Against float (0.1 dB)
     - Result
   * - DP-QPSK
     - 7.451 dB
     - 7.415 dB
     - 0.117 dB
     - 0.036 dB
     - Pass
   * - DP-16QAM
     - 14.044 dB
     - 13.995 dB
     - 0.141 dB
     - 0.048 dB
     - Pass

The float receiver is 0.082 dB (DP-QPSK) and 0.092 dB (DP-16QAM) from theory on these records, as
at ``P`` = 8. The 8-frame tests ``top_p64_awgn_qpsk`` and ``top_p64_awgn_16qam`` were not run on
this build.

Seeds 6 to 8 of every point with known dispersion (``target4_p64``), one run at a time with
``P=64 bash dv/top/run_top.sh --one <name>``, all passed. Each took 16 to 87 s. SETTLE lasted
64,512 to 65,984 symbols, as in the previous section.

.. list-table::
   :header-rows: 1

   * - Point
     - Runs
     - Passed
     - Worst first frame (symbols)
     - Limit (symbols)
   * - DP-QPSK, 0 ps/nm
     - 3
     - 3
     - 222,912
     - 262,144
   * - DP-QPSK, +2,500 ps/nm
     - 3
     - 3
     - 228,160
     - 262,144
   * - DP-QPSK, -2,500 ps/nm
     - 3
     - 3
     - 227,968
     - 262,144
   * - DP-QPSK, +5,000 ps/nm
     - 3
     - 3
     - 226,688
     - 262,144
   * - DP-QPSK, -5,000 ps/nm
     - 3
     - 3
     - 228,096
     - 262,144
   * - DP-16QAM, 0 ps/nm
     - 3
     - 3
     - 227,712
     - 262,144
   * - DP-16QAM, +2,500 ps/nm
     - 3
     - 3
     - 224,704
     - 262,144
   * - DP-16QAM, -2,500 ps/nm
     - 3
     - 3
     - 227,264
     - 262,144
   * - DP-16QAM, +5,000 ps/nm
     - 3
     - 3
     - 227,328
     - 262,144
   * - DP-16QAM, -5,000 ps/nm
     - 3
     - 3
     - 227,264
     - 262,144

The worst run, DP-QPSK at +2,500 ps/nm with seed 8, keeps 33,984 symbols of margin. Seeds 1 to 5
were not run on this build, and neither were the tests of ``make test-p64`` (model, chain,
8-frame, sampling-offset and loop tests). The campus harness at ``P`` = 64 was not built, because
the metro build alone took over an hour on the shared machine, so ``target4_campus_p64`` and
``bash dv/top/run_p64.sh campus`` did not run.

Results with the timing lock condition and the campus skew rules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The metro harness at ``P`` = 64 was built from RTL that adds the frame-sync and sequencer rules for
campus differential group delay, the frequency condition of the timing lock bit and the single
tap-shift request to the RTL of the previous section. The build
(``VARIANT=metro P=64 bash dv/top/run_top.sh --build-only``, default ``OPT_FAST=-O1``) verilated
and compiled in two steps and took 32 minutes 19 s, with a peak of 7.6 GB in Verilator, at a load
average of 8 to 11. The tests below ran on it without a rebuild (``HARNESS_STATUS=0``), four at a
time, at a load average of 10 to 21. A run with known dispersion took 26 s alone and 44 to 90 s
beside three others, a scan run 327 to 408 s. The largest run held 0.72 GB.

Group ``target4_p64`` ran in full (``HARNESS_STATUS=0 CONTROL_JOBS=4 bash dv/top/run_control.sh
target4_p64``, the ``P`` = 64 metro part of ``make target4``) in 3,075 s, and all 104 runs passed.

.. list-table::
   :header-rows: 1

   * - Point
     - Runs
     - Passed
     - Worst first frame (symbols)
     - Limit (symbols)
   * - DP-QPSK, 0 ps/nm
     - 8
     - 8
     - 236,480
     - 262,144
   * - DP-QPSK, +2,500 ps/nm
     - 8
     - 8
     - 228,160
     - 262,144
   * - DP-QPSK, -2,500 ps/nm
     - 8
     - 8
     - 227,968
     - 262,144
   * - DP-QPSK, +5,000 ps/nm
     - 8
     - 8
     - 228,032
     - 262,144
   * - DP-QPSK, -5,000 ps/nm
     - 8
     - 8
     - 230,848
     - 262,144
   * - DP-16QAM, 0 ps/nm
     - 8
     - 8
     - 229,120
     - 262,144
   * - DP-16QAM, +2,500 ps/nm
     - 8
     - 8
     - 228,800
     - 262,144
   * - DP-16QAM, -2,500 ps/nm
     - 8
     - 8
     - 227,520
     - 262,144
   * - DP-16QAM, +5,000 ps/nm
     - 8
     - 8
     - 228,864
     - 262,144
   * - DP-16QAM, -5,000 ps/nm
     - 8
     - 8
     - 228,544
     - 262,144

Over the 80 runs with known dispersion the first frame came after 220,032 to 236,480 symbols. The
worst run, DP-QPSK at 0 ps/nm with seed 1, keeps 25,664 symbols of margin. SETTLE lasted 64,512 to
65,984 symbols and CMA 41,280 to 50,816, as in the runs of the previous sections.

.. list-table::
   :header-rows: 1

   * - Point (blind scan)
     - Runs
     - Passed
     - Worst first frame (symbols)
     - Chosen (ps/nm)
     - Limit (symbols)
   * - DP-QPSK, -3,700 ps/nm
     - 8
     - 8
     - 1,396,288
     - -3,640 in all eight
     - 2,097,152
   * - DP-QPSK, +1,200 ps/nm
     - 8
     - 8
     - 1,400,384
     - 1,290 in seven, 1,120 with seed 8
     - 2,097,152
   * - DP-QPSK, +4,900 ps/nm
     - 8
     - 8
     - 1,387,904
     - 4,860 in all eight
     - 2,097,152

State CD lasted 1,182,912 to 1,184,832 symbols, which agrees with the 1,183,808 symbols of the
model check ``cdg_scan_budget`` to within the poll of 1,024 symbols, and the steps from TR to the
first frame took 133,504 to 149,952 symbols. The worst scan run keeps 696,768 symbols of margin. At
+1,200 ps/nm the candidates lie 80 ps/nm (1,120) and 90 ps/nm (1,290) from the channel, and the
scan chose the farther one with seven of the eight seeds, which the test allows.

The metro part of ``make test-p64`` ran as ``HARNESS_STATUS=0 P64_JOBS=4 bash dv/top/run_p64.sh
metro`` in 154 s. It gave 39 passes and one failure, ``top_p64_loops_p200``, which is listed.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Figures
   * - ``top_p64_model_<unit>``, ``top_p64_model_ppm_p200_<unit>``, ``top_p64_model_ppm_m200_<unit>``
     - pass for all ten units in each
     - 14,000 cycles, from 256 beats (cdg) to 14,000 (fe) compared, 9,922 to 10,228 of them at
       the demapper
   * - ``top_p64_model_chain_qpsk``, ``top_p64_model_chain_16qam``
     - pass
     - 509 and 532 beats and 8 frames each equal to the model by cycles 4,019 and 4,023
   * - ``top_p64_model_chain_ppm_p200``
     - pass
     - 385 beats and 6 frames equal to the model by cycle 4,019
   * - ``top_p64_awgn_qpsk``
     - pass
     - BER 1.115e-2 over 156,240 bits at 7.33 dB, penalty 0.155 dB, first frame after 222,848
       symbols
   * - ``top_p64_awgn_16qam``
     - pass
     - BER 1.130e-2 over 312,480 bits at 13.90 dB, penalty 0.191 dB, first frame after 225,536
       symbols
   * - ``top_p64_ppm_p200``, ``top_p64_ppm_m200``
     - pass
     - 2 and 11 errors in 171,864 bits at 12 dB, MON_TR 200.1 and -201.9 ppm, first frame after
       232,064 and 226,752 symbols
   * - ``top_p64_acquisition``
     - pass
     - worst 232,064 symbols of the four runs above (limit 262,144)
   * - ``top_p64_loops_m200``
     - pass
     - timing lock after 208 cycles (13,312 symbols), TRACK from 233,664 symbols, held for
       535,744 (130 frames), BER 4.96e-5, penalty 0.196 dB, MON_TR -196.4 ppm
   * - ``top_p64_loops_p200``
     - fail
     - timing lock after 297 cycles (19,008 symbols), limit 2^14 symbols

In ``top_p64_loops_p200`` (seed 31, +200 ppm, +2 GHz, 200 kHz) no status flag fell and no slip,
divergence or restart occurred, TRACK began at 232,448 symbols and 131 frames were held. A second
run with ``+tr_limit=32768``, to reach the checks after the pull-in, passed them: worst tracked
offset 1.212 MHz, MON_TR 201.4 ppm, BER 5.51e-5 and penalty 0.253 dB over 130 frames. On the RTL
of the loop table under Results at full parallelism, with earlier timing recovery, the same run
locked in 207 cycles (13,248 symbols). The pull-in of 19,008 symbols lies among the slow runs of
``make tr-pullin-sweep``
(10 of 1,440 over 2^14 at ``P`` = 64, slowest 26,496).

The campus harness at ``P`` = 64 was built from the same RTL (``VARIANT=campus P=64 bash
dv/top/run_top.sh --build-only``) in about 15 minutes, with a peak of 2.6 GB. Group
``target4_campus_p64`` ran in full (``HARNESS_STATUS=0 CONTROL_JOBS=4 bash dv/top/run_control.sh
target4_campus_p64``) in 186 s, and 8 of its 24 runs passed.

.. list-table::
   :header-rows: 1

   * - Point
     - Runs
     - Passed
     - Worst first frame (symbols)
     - Limit (symbols)
   * - DP-QPSK, 0 ps/nm
     - 8
     - 8
     - 203,264
     - 262,144
   * - DP-QPSK, +1,000 ps/nm
     - 8
     - 0
     - none within the limit
     - 262,144
   * - DP-QPSK, -1,000 ps/nm
     - 8
     - 0
     - none within the limit
     - 262,144

Every run at +-1,000 ps/nm locked timing, passed CMA and FOE, entered CPR after 181,440 to 217,984
symbols and was still in CPR at the limit, with no restart (SEQ_INFO 0x00010101). At 0 ps/nm CPR
took about 1,300 symbols. To tell a difference of the RTL from one of the design, the dispersion
tests ``top_campus_cd_p1000`` and ``top_campus_cd_m1000``, which pass at ``P`` = 8, were run on
this harness with the options of their lines in ``tests/cases`` (``+test=dispersion +chain=1``,
seeds 24 and 25). Both stalled in CPR in the same way until their limit of 390,144 symbols, with
every unit boundary equal to the closed-loop model. The stall therefore follows the reference
model at ``P`` = 64 and is not a fault of the RTL alone. ``top_campus_cd_p500`` and
``top_campus_cd_m500`` pass on this harness, with first frames after 202,112 and 200,960 symbols
and 517 and 540 LLR beats equal to the model. With the campus dispersion start the 16 runs pass
(see Campus dispersion start and rebuild).

The stall was reproduced in the closed loop of the models at ``P`` = 64 without differential group
delay (``bash dv/model/run_closed_loop.sh 1 1000 24 0 8000 0 64``, where the seventh argument is
``P``). The cause is the coarse frequency estimate, which is taken on an equalizer output that has
not yet converged on the dispersion. CMA at ``P`` = 64 adapts at the same rate per block as at
``P`` = 8, and at +-1,000 ps/nm its error power stays on a plateau near 3,500 to 4,000 for several
thousand blocks (about 4,000 to 6,000 at ``P`` = 64) before it falls to about 1,500. A period of
the error power holds 128 blocks at ``P`` = 64, so the plateau changes by less than a quarter per
period, and the convergence flag rises after about 660 cycles. At ``P`` = 8 the flag also rises on
the plateau, but the FOE step of 2^16 symbols lasts 8,192 blocks there, and CMA, which continues
through FOE, leaves the plateau during the estimate. At ``P`` = 64 the same step lasts 1,024
blocks, and the estimate is formed entirely on the plateau.

.. list-table::
   :header-rows: 1

   * - Run (DGD 0, seed 24 unless stated)
     - CMA (cycles)
     - Error power at CPR entry
     - Frequency word at CPR entry
     - Result
   * - ``P`` = 8, +1,000 ps/nm
     - 1,393 to 7,166
     - 1,866
     - 9,522
     - CPR 66 cycles, TRACK at cycle 18,514
   * - ``P`` = 64, +1,000 ps/nm
     - 1,153 to 1,817
     - 3,706
     - 2,021,521 (3.70 GHz)
     - in CPR at cycle 8,000
   * - ``P`` = 64, -1,000 ps/nm
     - 1,157 to 2,211
     - 3,949
     - -387,748
     - in CPR at cycle 8,000
   * - ``P`` = 64, +500 ps/nm (seed 23)
     - 1,185 to 1,849
     - 1,540
     - 6,099
     - TRACK at cycle 3,104
   * - ``P`` = 64, 0 ps/nm
     - 1,180 to 1,844
     - 1,463
     - -396
     - TRACK at cycle 3,085

The channel has no frequency offset. With seeds 309 to 324 at +-1,000 ps/nm (the channel of
``top_campus_cd_p1000``, not that of ``target4_campus_p64``) all 32 runs stalled in CPR, with
an error power of 2,985 to 4,121 and a frequency word of -1,941,447 to 1,734,132 at CPR entry, the
smallest in magnitude 51,312 (94 MHz). A window step of pi/16 corresponds to about 30 MHz, so the
estimates of carrier phase are spread over the whole range. In the run of seed 24 at +1,000 ps/nm,
909 of 3,229 judged windows were good (28%, near the 17 in 64 of a uniform spread), and the
longest run of good windows was 6 against the 16 that lock needs. Fine tracking gets no usable
reports and does not pull the word in. CMA goes on in CPR, and the error power fell to about 1,500
by cycle 8,192, but the word is not estimated again. CPR_TO is 16,384 cycles, which is
2^20 symbols at ``P`` = 64, so no restart comes within the limit.

The timing lag and the lock rule of three windows per beat are not the cause. With the CMA step
held in the model until its timer reached 6,000 cycles (an experiment, not kept), four runs (seeds
24, 309 and 313 at +1,000 ps/nm and 317 at -1,000 ps/nm) gave frequency words of -1,578 to 2,473,
locked carrier phase within 17 to 52 cycles and reached TRACK at cycles 8,443 to 8,653 (about
540,000 to 554,000 symbols, twice the 2^18 limit). With 3,000 cycles two of the four reached
TRACK. An acquisition step shift of 8 instead of 9 brought two of three runs to TRACK (at cycles
3,533 and 4,590), and a shift of 7 none.

SETTLE, timing and FOE take about 2,200 of the 4,096 cycles of the limit at ``P`` = 64, so the
campus equalizer must be close to its solution after about 1,700 cycles of CMA, which a parameter
change does not give. Campus knows the dispersion from CD_TARGET, so the campus adaptation unit
starts the equalizer from the matched filter combined with the inverse dispersion of CD_TARGET
(Campus dispersion start and rebuild). A trial of such a start in the model alone, with the 31
start taps of xx and yy made of the matched-filter taps filtered by exp(j pi lambda^2 D f^2 / c)
at 61.44 GS/s, D the dispersion of the channel, truncated to 31 taps (99.9% of the energy,
largest magnitude 104) and rounded, brought all 32 runs of seeds 309 to 324 at +-1,000 ps/nm to
TRACK at ``P`` = 64 by cycle 3,239 (207,296 symbols), and at ``P`` = 8 seed 24 at +1,000 ps/nm and
seed 25 at -1,000 ps/nm to TRACK at cycles 16,978 and 16,824. A convergence rule that counts
blocks, or a minimum CMA dwell of about 6,000 blocks, would end the stall as well, but the first
frame would come after about 550,000 symbols.
Time-outs in cycles cover eight times more symbols at ``P`` = 64 than at ``P`` = 8, which is why
CPR_TO does not restart a stalled step within the acquisition limit.

The campus part of ``make test-p64`` ran as ``HARNESS_STATUS=0 P64_JOBS=4 bash dv/top/run_p64.sh
campus`` in 217 s, and all 32 results passed, ``top_campus_p64_acquisition`` among them.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Figures
   * - ``top_campus_p64_model_<unit>``, ``top_campus_p64_model_ppm_p200_<unit>``,
       ``top_campus_p64_model_ppm_m200_<unit>``
     - pass for all eight units in each
     - 14,000 cycles, 10,375 to 10,503 beats compared at the demapper
   * - ``top_campus_p64_model_chain_qpsk``, ``top_campus_p64_model_chain_16qam``
     - pass
     - 358 and 319 beats and 5 frames each equal to the model by cycles 3,519 and 3,523
   * - ``top_campus_p64_model_chain_ppm_p200``
     - pass
     - 296 beats and 4 frames equal to the model by cycle 3,519
   * - ``top_campus_p64_awgn_qpsk``
     - pass
     - BER 1.078e-2 over 156,240 bits at 7.33 dB, penalty 0.106 dB, first frame after 200,832
       symbols
   * - ``top_campus_p64_awgn_16qam``
     - pass
     - BER 1.125e-2 over 312,480 bits at 13.90 dB, penalty 0.184 dB, first frame after 203,520
       symbols
   * - ``top_campus_p64_ppm_p200``, ``top_campus_p64_ppm_m200``
     - pass
     - 2 and 8 errors in 171,864 bits at 12 dB, MON_TR 204.1 and -198.9 ppm, first frame after
       210,112 and 200,640 symbols
   * - ``top_campus_p64_acquisition``
     - pass
     - worst 210,112 symbols of the four runs above (limit 262,144)

Target 1 at ``P`` = 64 was not run on either build with this RTL.

Both P = 64 harnesses were also built from RTL that adds the parallel Y offset update and the split
index subtraction of the commit switch of carrier phase, the constant phase counters of the
compensator at P = 64 and the single last-interpolant register of campus timing recovery. On the
metro harness the metro part of ``make test-p64`` gave the same results as above (39 passed, 1 failed,
``top_p64_loops_p200`` with the same pull-in of 19,008 symbols), with every unit boundary equal to
the model, ``top_p64_model_cdc`` among them. Seed 1 of each of the 13 points of ``target4_p64``
passed with the same worst counts (236,480 symbols with known dispersion, 1,400,384 with the
scan). On the campus harness the campus part of ``make test-p64`` passed (32 of 32, worst first
frame 210,112 symbols), and seeds 1 and 2 of ``target4_campus_p64`` at 0 ps/nm passed. The other
seeds of both groups were not run on that RTL.

Cover points
------------

``make coverage-report`` reports each point below as hit or not under the name in the first
column of ``dv/coverage/cover_points.tsv`` (see Coverage). The states give the results of the unit
tests and of single top-level runs.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where
     - State
   * - Every sequencer state from IDLE to TRACK reached, for each modulation
     - STATUS polling in ``top_awgn_*``
     - Done. ``top_awgn_qpsk`` and ``top_awgn_16qam`` read every state from SETTLE to TRACK that
       the reset RDE_DWELL of 0 leaves in, and ``top_awgn_16qam_rde`` reads RDE as well
   * - Elastic buffer beats of P - 1, P and P + 1 symbols per cycle
     - ``c_block_short``, ``c_block_nominal`` and ``c_block_long`` of the timing checker
     - Hit in ``tr_p8``
   * - A 65-symbol cycle at a bank swap
     - ``top_long_cycle_swap``, a block of P + 1 = 9 symbols at ``P`` = 8
     - Done at ``P`` = 8 (four coincidences), not run at ``P`` = 64
   * - Frame start in every lane of a beat
     - Frame-start lane of the LLR sink, counted in ``top_awgn_*``
     - Done in ``top_awgn_qpsk`` (every one of the 9 lanes at ``P`` = 8)
   * - Commit early, on time, late, and a second commit refused
     - ``c_commit_ahead``, ``c_commit_late`` and ``c_commit_refused`` of the control checker
     - Hit in ``ctl_p8``. A commit sent exactly at the lead distance is not told apart
   * - Offset at +-2.5 GHz: coarse estimate read from MON_FOE, lock
     - ``top_foe_edge_*``
     - Done
   * - Swap, conjugation and quadrant of the link, all 16 combinations
     - ``top_ambiguity_*``
     - Done
   * - Cycle slip on a pilot and just before one, a single turned pilot, polarization singularity
       during CMA
     - ``top_slip``, ``top_sing_shared``
     - Done (the singularity from a shared source)
   * - Differential group delay that puts the equalizer outputs a symbol or more apart (40 ps):
       skew reported, taps shifted, frame lock reached
     - ``top_dgd_0p5``, ``top_dgd`` (1.23 symbols), ``top_dgd_2p5``, ``top_dgd_3``
     - Passes at all four delays, with one shift at 1.23 and 3 symbols, none at 0.5 and two at
       2.5, and every LLR equal to the model. At 0.5 and 2.5 symbols timing recovery locks
       through its determinant detector
   * - Campus at 1,000 ps/nm with roll-off 0.2: timing locks through the lag-matched detector
     - ``top_campus_cd_p1000``, ``top_campus_cd_m1000``
     - Done, every LLR equal to the model. ``top_campus_cd_p1000`` runs in ``make test``
   * - 16QAM frames over many frames: zero cycle slips with training and pilots on the corners
     - ``top_mod_switch`` (slip counter and symbol accounting over the 16QAM frames between switches)
     - Done at ``P`` = 8
   * - A commit held over an outage longer than half the frame-number range is applied late on
       relock, with the late interrupt
     - ``top_commit_long_outage`` (``make outage``), ``top_commit_outage_jump``
     - Not run in full at the top level (covered in ``ctl_p64``). ``top_commit_outage_jump``
       reaches the same send decision after a 16-frame outage
   * - An immediate commit without a grid changes the settings and restarts acquisition
     - ``c_commit_now`` of the control checker
     - Hit in ``ctl_p8``, not at the top level
   * - AXI4-Lite: AW before W, W before AW, both together, response back-pressure
     - ``c_aw_before_w``, ``c_w_before_aw``, ``c_aw_with_w`` and ``c_b_stalled`` of the control
       checker
     - Hit in ``ctl_p8``

Run time
--------

The generated C++ of the design at ``P`` = 8 is about 30 MB, so the build is compiled without
optimization (``OPT_FAST=-O0``), which takes about 2.5 minutes with two jobs on a quiet machine,
against about 7 minutes at ``-O1``. The AWGN tests then run at a few hundred cycles per second and
take 3 to 4 minutes each, in parallel with the other tests. ``top_model_chain`` runs as two
processes, one per modulation, which reach their fourth frame near cycle 24,500 (DP-QPSK) and
20,000 (DP-16QAM), so each takes about as long as ``top_model``. ``OPT_FAST`` can be set in the
environment for long runs. At ``OPT_FAST=-O1`` the harness runs at about 2,000 cycles per second,
which makes a 2^20-symbol run about two minutes. The 33 tests of ``accuracy.txt`` ahead of
``top_awgn_16qam_rde`` use about 12 s of processor time each (6.8 minutes in total) and took 5.4
minutes at ``TOP_JOBS=2`` on a loaded machine. ``top_awgn_16qam_rde`` adds 7.5 s. ``make target1`` and ``make target2`` are not part of the
test suite, and each takes about 20 minutes at two jobs.

At ``P`` = 64 Verilator generates about 480 MB of C++ for the metro build, 16 times the ``P`` = 8
code, which it groups into four translation units. With ``OPT_FAST=-O0`` and two jobs the metro
build took 21.5 minutes (10 minutes of Verilator at a peak of 7.4 GB, then about 2.5 GB for each
compiler process) and the campus build 26 minutes at a peak of 3.1 GB, both on a machine with a
load average of about 30. The harness then runs about 30 to 35 cycles per second of processor time
(about 2,000 symbols per second), and a test that acquires and then measures 8 frames needs about
10,000 cycles, which is 5 minutes of processor time. The tests of ``make test-p64`` use about
70 minutes of processor time on the metro build and 55 on the campus build, so the target takes
well over an hour besides its builds and is not part of ``make test`` or CI.

Continuous integration
----------------------

``.ci/run`` installs the tools it uses (apt packages, ccache, NumPy and SciPy) and runs six
pieces. Lint, elaboration and the proofs are single-threaded tools and start first, in the
background. The tests follow in the foreground with coverage of the unit tests on, then the
coverage report and the mutants. Each piece writes ``build/ci_<piece>.log``. The run prints every log, then one line with
the exit status and wall time of each piece, and closes with the test tally. CI keeps every check
of the serial arrangement described under CI time.

.. list-table::
   :header-rows: 1

   * - Piece
     - Command
     - Runs beside
   * - lint
     - ``make lint`` on ``metro_p8``, ``campus_p8`` and ``metro_p64``, then on ``campus_p64``
     - every other piece
   * - elab
     - ``make elab``, after the lint of ``metro_p64``
     - the lint of ``campus_p64`` and every other piece
   * - formal
     - ``make formal``
     - every other piece
   * - test
     - ``COVERAGE=1 make test``
     - lint, elab and formal
   * - coverage
     - ``make coverage-report``
     - lint, elab and formal
   * - mutants
     - ``COVERAGE=1 make mutants``
     - lint, elab and formal

The Verilator lint of ``metro_p64`` takes about 7.5 GB, the largest of any piece. Elaboration
takes about 3 GB for each P = 8 build and checks the two builds side by side, so it waits for the
``metro_p64`` lint and then runs beside the lint of ``campus_p64``. The lint piece reports the
status of both lint runs and the wall time from the start of the first to the end of the second.

``make test`` starts the harness build (two compile jobs) and the model self-check build at once
and runs the unit tests beside them, ``(JOBS - 2) / 2`` at a time with two compile jobs each
(``UNIT_JOBS`` and ``BUILD_JOBS`` override this). With ``COVERAGE=1`` the harness is instrumented
in the six units without a testbench of their own (see Coverage), so no second harness build is
needed for their figures. Once the harness is built, ``run_top.sh`` and the
``control`` and ``target3`` groups run side by side from that one build, which the groups receive
through ``HARNESS_STATUS`` instead of building again. A failed model self-check build is reported
as ``FAIL model_tests``.

Verilator builds go through ccache. CI keeps the cache in ``$TMPDIR/sbr-ccache`` with paths taken
relative to the clone, so a later run on the same machine compiles only the C++ of the modules that
changed, and every unit test and mutant shares one compiled copy of the Verilator runtime.
``run_mutants.sh`` takes paths relative to its work folder, so the mutant copies share the objects
that a mutation does not touch. CI runs the mutants with ``COVERAGE=1``, which builds each mutant
with the coverage instrumentation that the P = 8 unit tests have in CI. The generated C++ of an
untouched module is then the same as in the unit test build, so it comes from the cache.

A mutant whose test is a top-level test is built as a mutated copy of the metro harness.
``run_mutants.sh`` copies the harness objects that the test piece left in
``build/dv/top_metro_p8/obj`` into the copy and runs ``run_top.sh --one <test>`` there, which
builds the harness with the instrumentation of the test piece and runs the one test from its list
in ``tests/cases``. Verilator translates the whole design again for every mutant, and the C++
that the mutant does not change comes from the objects or from the cache.

Linting the P = 64 builds unit by unit, with each unit inside a wrapper that gives it the
parameters of its instance and ``sbr_top`` against port-only copies of the units, would cut the
peak memory and let the units run in parallel. It is not used, because it does not report the same
warnings as the whole build. Verilator finds SYNCASYNCNET only across units. Without the waiver file
the whole ``metro_p8`` build reports it on ``sync_q`` (``rtl/common/sbr_rst_sync.v``) and on
``dp_rst_n_q`` (``rtl/ctl/sbr_ctl_regs.v``), and the split lint reports neither, while the other six
warnings of ``metro_p8`` and the other 15 of ``campus_p8`` come out the same both ways.

The long runs stay outside CI under their own targets because each takes 10 to 20 minutes or
more: ``make test-campus``, ``make target1`` to
``make target4``, ``make elab-full`` (flattening the P = 64 builds takes over 12 GB) and
``make mutant-proofs``.

CI time
~~~~~~~

A serial arrangement of the same checks took 25 minutes on the CI machine. Its pieces ran one after
the other except lint and elaboration: the unit tests with four compile jobs each, then the
harness build, the top-level tests, the ``control`` group and the ``target3`` group in turn (each
group first running the harness build step again), and then the mutants. The pieces below were
measured on the
development machine beside other work at a load average of 25 to 30 on 8 cores, where wall time
is four to five times the processor time, so the processor time is the figure to plan with.

.. list-table::
   :header-rows: 1

   * - Piece
     - Processor time
     - Wall time at that load
   * - 11 unit tests built and run with two compile jobs each (``cdg_p8`` 21 s, ``cdc_p8`` 170 s)
     - 905 s
     - 52 minutes in total, two at a time
   * - Harness build at ``OPT_FAST=-O1``, two compile jobs
     - 531 s
     - 32 minutes
   * - ``top_awgn_qpsk``, ``top_awgn_16qam``
     - 13 s each
     - 2.1 and 1.3 minutes
   * - ``dmap_p8`` built and run, without and with the compiler cache filled
     - 58 s and 19 s
     - 1.8 and 0.6 minutes
   * - ``make formal``
     - 57 s
     - 5 minutes

The 13 unit tests measured use 1,791 s of processor time (``eqa_p8`` 387 s and ``eqa_p16`` 499 s,
of which 131 s and 225 s are simulation at ``-O0``), so the 24 unit tests and the harness build are
most of the test piece. In the serial arrangement the harness build and the three groups of
top-level tests waited for the unit tests and for each other. In ``.ci/run`` the harness build
overlaps the unit tests, the groups overlap each other and the unit tests run beside the top-level
tests, and the compiler cache removes most of the repeated C++ compilation from the unit tests and
the mutants.

The P = 64 lint builds run one after the other, elaboration waits for the metro P = 64 lint, and
coverage comes from the P = 8 unit tests, to stay within the memory of the machine. In a whole
run of ``.ci/run`` on a
clean clone on the development machine, with an empty compiler cache and a layout run and other
simulations beside it, the Verilator lint of the metro P = 64 build and the instrumented build of
``cdc_p16`` were killed for lack of memory, and the run took 2,158 s. A second whole run on a
clean clone of the arrangement with these three measures, with the cache of the first, took 979 s:
lint 805 s, test 650 s, elaboration 174 s, proofs 55 s, coverage report 8 s and mutants 191 s,
with lint, elaboration and the proofs beside the rest.

Lint followed by elaboration was the longest chain of that run, in which elaboration started after
all lint and checked its two builds one after the other, and the mutants did not reuse the objects
of the instrumented unit tests. The arrangement of ``.ci/run``, with elaboration side by side after
the metro P = 64 lint and the mutants on the objects of the instrumented unit tests, was measured
piece by piece on the development machine at a load average of 8 to 25 on 8 cores, each piece in
both arrangements in the same way and close together in time, and not as a whole CI run. In the
table, before is the arrangement of the 979-s run and after that of ``.ci/run``. Times are wall
times, with
the user processor time in parentheses where it was taken. The mutant figures start from an empty
compiler cache and one instrumented build of the unit test, as the test piece leaves it.

.. list-table::
   :header-rows: 1

   * - Piece
     - Command
     - Before
     - After
   * - Elaboration of ``metro_p8`` and ``campus_p8``
     - ``time bash syn/elab.sh metro_p8 campus_p8``
     - 307 s, one build after the other (166 s and 141 s)
     - 233 s, side by side
   * - Lint of ``campus_p64`` and elaboration, the part of the chain after the metro P = 64 lint
     - ``make lint BUILDS=campus_p64`` and ``make elab``
     - 424 s at a load average near 20 and 395 s near 10, one after the other
     - 391 s near 20 and 200 s near 10, side by side
   * - Mutant ``m01`` built and run after the instrumented build of ``dmap_p8``
     - ``time bash dv/scripts/run_unit.sh dmap_p8`` in the mutant copy, ``BUILD_JOBS=2``, and
       ``COVERAGE_DIR`` set after
     - 52.6 s (31.5 s) without instrumentation
     - 29.9 s (18.3 s) with it
   * - The six ``ctl`` mutants after the instrumented build of ``ctl_p8``
     - ``time bash dv/mutants/run_mutants.sh`` with ``ctl`` alone in ``dv/mutants/units.txt``,
       ``JOBS=2 BUILD_JOBS=2``, and ``COVERAGE=1`` after
     - 126 s (164 s)
     - 95 s (158 s)

The mutants gave the same results both ways (``m01`` killed, four of the six ``ctl`` mutants killed
and ``m04`` and ``m08`` surviving as proved equivalent). Alone, the campus P = 64 lint took 337 s
(161 s of processor time) and 1.75 GB, and elaboration peaked at 3.1 GB for ``metro_p8`` and
2.4 GB for ``campus_p8``, so the part that runs side by side stays below the 7.5 GB of the metro
P = 64 lint. Near a load average of 20 every core is already busy, so running side by side gains
little there. The metro P = 64 lint itself was not timed in this arrangement, because its one run
was killed at 7.5 GB for lack of memory on the shared machine.

A whole run of ``.ci/run`` on a clean clone of the documented RTL, with the compiler cache of
earlier runs and with a P = 64 harness run and a synthesis beside it, took 1,673 s: lint 1,332 s,
test 1,066 s, elaboration 253 s, proofs 60 s, coverage report 14 s and mutants 593 s. The lint
chain was the longest, and the mutants took longer than the 191 s of the 979-s run. That run had
no other work beside it, so the two are not compared here.

With six units tested at the top level, the test piece holds the 42 cases of ``units.txt`` in
place of ten unit tests, and the mutants of those units run at the top level. These pieces were
measured piece by piece on the shared machine at a load average of 35 to 68 on 8 cores, not as a
whole CI run. Run six at
a time on the ``COVERAGE=1`` harness, the cases took 27 minutes in all and 6,896 s of summed wall
time (6 s for ``top_fe_impulse_a`` to 776 s for ``top_fs_disable``), at a load where wall time is
several times the processor time. The harness build itself costs nothing extra, because CI builds
one harness with the six units instrumented (1,461 s against 1,428 s plain, see Coverage).

A top-level mutant costs a full Verilator run of the design and the C++ that the mutation changes.
At two compile jobs Verilator gathers the generated C++ into two translation units for speed and
two for size (``Vsbr_top_vm_classes_*``), and a mutation in any unit changes at least one of the
large ones, so that unit is compiled again whole. Three mutants run side by side at a load average near 45
(``run_mutants.sh`` with ``COVERAGE=1``, one row each) took 40 to 41 minutes of wall time and 466
to 496 s of processor time each, and all three were killed: ``m12`` by ``top_fs_quad_x0_y1``,
``m16`` by ``top_fe_overrange`` and ``m20`` by ``top_cdg_scan``. At that cost the fifteen
top-level mutants need about two hours of processor time, which does not fit the half hour that CI
aims at. The other twelve have not been run. Disabling the grouping of the generated C++, so that
only the files that a mutation changes are compiled again, has not been tried.

Coverage
--------

``make coverage`` runs the test suite with ``COVERAGE=1 COVERAGE_TOP=1`` and then ``make
coverage-report``. ``COVERAGE=1`` instruments the P = 8 unit tests with ``--coverage-line`` and
``--coverage-user`` (the P = 16 and P = 64 tests repeat them, and an instrumented ``cdc_p16`` needs
over 6 GB to compile), so the tests run once for both results. It also instruments the metro
top-level harness, but only in the folders listed in ``dv/coverage/top_units.txt``: the front end,
the offset estimator, the coefficient generator, the demapper, the equalizer and frame sync, which
have no testbench of their own, and the shared primitives of ``rtl/common``, which those units
use. ``run_top.sh`` switches coverage off for every other folder of
``rtl/`` with a Verilator configuration file that it writes into the build folder. With
``COVERAGE_TOP=1`` the whole harness is instrumented. CI sets ``COVERAGE=1`` only, so the figures
of CI come from the unit tests for the units that have them and from every metro top-level test
for the six others. The campus build is not instrumented. Every unit test writes
``build/coverage/data/unit_<test>.dat``. The harness writes one file for each design it
builds during a test (``<test>.<n>.dat``), from the ``Bench`` destructor, because the counters are
freed with the design. ``verilator_coverage`` merges the files into ``build/coverage/merged.dat``.

Points are summed over instances and tests, and only files under ``rtl/`` count. A line is covered
when a block that contains it ran. A branch is each arm of an ``if``, ``case`` or conditional as
Verilator counts them. The report gives one ``coverage_<unit>`` line for every folder of ``rtl/``
with its line and branch figures, which pass at 90 % each. A unit with an ``always`` block but
no points fails. The
uncovered points are listed in ``build/coverage/uncovered.txt``.

Exclusions are listed in ``dv/coverage/exclusions.tsv`` with the file, the line or line range, the
kind (``line``, ``branch`` or ``any``) and the reason. A row without a reason, or one that matches no
point, fails the report. Verilator instruments the bodies of constant functions although they run
only at elaboration, so those bodies are excluded (``seed_table`` and ``gains_of`` of the demapper,
``spike_taps`` and ``level_count`` of the equalizer, ``matched_tap`` of the adaptation, ``fs_prbs``
and ``fs_bits_of`` of frame sync, ``clog2`` of the offset estimator, and the twiddle, exponent, stage
and age functions of the dispersion compensator). Nothing else is excluded.

The figures of ``cdc``, ``cpr``, ``eqa`` and ``tr`` below come from the unit tests at
P = 8 on the RTL of an earlier release, run two at a time with ``COVERAGE_DIR`` set, and were not
measured on the documented RTL. The ``ctl`` figure comes from ``ctl_p8`` and ``ctl_campus_p8``
compared with ``CtlUnit``, run one after the other with ``COVERAGE_DIR`` set and read with
``dv/coverage/report.py``. The ``common`` figure comes from two cases of ``units.txt`` (``top_fe_iq_dc`` and
``top_cdg_scan_short``) on a harness with ``rtl/common`` instrumented as well. The figures of ``cdg``, ``dmap``, ``eq``, ``fe``, ``foe`` and ``fs`` come from the 42
cases of ``tests/cases/units.txt`` alone, run on the ``COVERAGE=1`` harness, and the other
top-level tests add to them in CI. The existing exclusions of those units (constant functions) all
matched points of the harness. ``sbr_top`` holds wiring only and gives no points, so a folder
without an ``always`` block is not reported. The checkers of the harness are instrumented as well,
so its runs also count toward the cover points of source ``point``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``cdc``
     - 118 of 118 (100 %)
     - 41 of 42 (97.6 %)
   * - ``cdg``
     - 41 of 43 (95.3 %)
     - 43 of 44 (97.7 %)
   * - ``common``
     - 305 of 310 (98.4 %)
     - 6 of 6 (100 %)
   * - ``cpr``
     - 460 of 471 (97.7 %)
     - 109 of 118 (92.4 %)
   * - ``ctl``
     - 359 of 359 (100 %)
     - 124 of 126 (98.4 %)
   * - ``dmap``
     - 146 of 146 (100 %)
     - 141 of 142 (99.3 %)
   * - ``eq``
     - 96 of 96 (100 %)
     - 40 of 40 (100 %)
   * - ``eqa``
     - 301 of 303 (99.3 %)
     - 116 of 120 (96.7 %)
   * - ``fe``
     - 183 of 183 (100 %)
     - 32 of 32 (100 %)
   * - ``foe``
     - 150 of 150 (100 %)
     - 43 of 44 (97.7 %)
   * - ``fs``
     - 236 of 242 (97.5 %)
     - 135 of 138 (97.8 %)
   * - ``tr``
     - 169 of 169 (100 %)
     - 124 of 130 (95.4 %)

Instrumented, a unit test took 1 % (``eq_p8``) to 42 % (``cdg_p8``) more processor time, most of
it in the build. ``eqa_p8`` went from 387 s to 410 s and ``cpr_p8`` from 109 s to 131 s. ``cdc_p8``
is the exception at 1,181 s against 170 s, 421 s of it system time. The cause has not been
looked into. The whole harness instrumented took 1,556 s to build against 531 s plain. With only
the six units instrumented, the harness built in 1,461 s from an empty compiler cache against
1,428 s for the plain harness started at the same moment beside it (``bash dv/top/run_top.sh
--build-only`` with and without ``COVERAGE_DIR``, two compile jobs each, on the shared machine at
a load average of 40 to 45). A rebuild after a change of the test C++ took 292 s with the cache
filled, of which 268 s were Verilator (96 s of processor time). These builds did not instrument
``rtl/common``, and the build that does (5,206 s at a load average of 40 to 68 with memory short,
the two large translation units compiled again) was not timed under comparable conditions. How
much the counters of the six units slow the runs was not measured, because the plain build of that
comparison was lost to the memory pressure of the machine.

The cover points of the test plan are listed in ``dv/coverage/cover_points.tsv`` and reported as
``cover_<name>``. A point of source ``point`` is a ``cover property`` of a bound checker, counted in
the coverage database. A point of source ``log`` is one or more regular expressions (joined by
`` & ``) that must each match the given number of lines in the named test logs. A point of source
``none`` is measured by no test and fails. A figure under the goal or a cover point not hit is a
failure, and the report tallies failures against ``dv/tests/known_failures.txt`` as ``make test``
does.

Formal proofs
-------------

``make formal`` (``dv/formal/run_formal.sh``) runs every task of each ``.sby`` file of
``dv/formal`` through SymbiYosys, one or more ``prove`` tasks and a ``cover`` task. A ``prove``
task uses abc pdr, or k-induction with smtbmc and yices where the file gives an induction depth,
so a pass is an unbounded proof. The ``cover`` task (smtbmc with yices, at the depth given in the
file) must reach the covers of the same wrapper, which shows that the assumptions leave the
assertions something to check. Each wrapper drives the inputs of its unit freely, resets it once
in the first cycle and holds the assumptions in the table. A failed assertion, an unreached
cover, a time-out (``FORMAL_TIMEOUT``, 1,800 s per task) or a missing tool fails the target.
Every property is also a concurrent assertion in the bound checker
of its unit, so it is checked in every simulation that contains the unit.

.. list-table::
   :header-rows: 1

   * - Proof
     - RTL read and size
     - Assumptions
     - Properties
   * - ``tr_eb``
     - ``rtl/tr/sbr_tr_eb.v`` at P = 2 (W = 3, five entries)
     - Blocks of P - 1 to P + 1 symbols at any rate. One data bit per symbol, because every bit of
       a symbol takes the same path.
     - A symbol picked by the solver leaves in the beat and slot that its place in the stream
       gives, with its data, so none is lost, repeated or reordered. The fill never exceeds
       2W - 1, and a beat leaves only with W symbols held. Symbols taken and not yet delivered
       never exceed 2W - 1 + 2W. A symbol leaves within (W + P - 2) / (P - 1) + 2 blocks after its
       own (five at P = 2). The beat index counts the symbols delivered.
   * - ``ctl_axil``
     - ``rtl/ctl/sbr_ctl_axil.v`` at full width
     - The master holds a valid until ready and holds BREADY and RREADY low for at most two
       cycles.
     - At most two writes and two reads are taken and unanswered. No response comes without a
       request, and one register write is made per write response. A write whose address and data
       are in, with no response waiting, is answered in the next cycle, and a read likewise. Every
       response handshake follows within three cycles. Responses are OKAY or SLVERR.
   * - ``ctl_commit``
     - ``rtl/ctl/sbr_ctl_commit.v`` with ``sbr_params.vh``
     - A frame commit is requested only while none is pending and an immediate commit only without
       a grid, as the register file ensures (checked in simulation by ``a_one_commit`` and
       ``a_imm_no_grid``). Acknowledgements, frame numbers and the datapath reset are free.
     - The pending flag follows the one commit in flight, and a sent commit is pending. Every
       frame commit that is applied was requested, is applied once and carries the requested
       settings. The active settings change only with the done event. The commit bus never
       carries a frame commit and an immediate one in the same cycle.
   * - ``tr_interp``
     - ``rtl/tr/sbr_tr_nco.v`` and ``sbr_tr_mupow.v`` at P = 2 (blocks of 1 to 3 symbols),
       k-induction depth 8
     - The frequency word changes freely in every cycle within -2^14 to 2^14 - 1, the range that
       the loop filter clamp allows. ``tr_in_valid`` reaches neither module, because a gap only
       zeroes the samples at the unit input, so gaps cannot change what is proved. The Farrow
       arithmetic is left out.
     - A reference time line starts at 0 and advances the first symbol instant of each block by
       the symbols it emits times the spacing 2 + 2f 2^-24 samples, less the block of 2P samples.
       Every block emits exactly the symbols whose instants fall inside it, which are P - 1 to
       P + 1. Every interpolant has the sample offset (-1 to 2) and the 10 fraction bits of its
       own instant, so the symbols leave in order and evenly spaced. One block leaves the mask
       stage in every cycle from the fifth after the NCO starts, with the same count, and the
       mask enables exactly lanes 0 to 2n - 1. The reference instant equals the NCO phase
       register, which makes the induction close.
   * - ``cdc_bank``
     - ``rtl/cdc/sbr_cdc.v`` and ``sbr_cdc_bank.v`` at P = 8 (T = 8), with empty modules in place
       of the feed, the transforms, the bin multiplier and the unload, k-induction depth 4
     - The generator neither writes nor requests a swap from a request until its
       acknowledge, as the bank section of the specification requires. Writes, addresses and
       ``fe_valid`` are free.
     - ``cdc_active_bank`` toggles exactly at the block boundary that closes a cycle with a request
       pending or arriving, and ``cdc_swap_ack`` follows T + 40 cycles after each toggle. A block
       picked by the solver keeps one bank through its T feed cycles, its T coefficient reads
       (T + 39 cycles after each feed cycle) select that bank and phases 0 to T - 1 in turn, its
       bank is not written before its last read, and its T output words carry that bank on
       ``cdc_bank``. Both polarizations take their coefficients from the one bank register, so a
       swap reaches them at the same boundary.
   * - ``dmap_lane``
     - ``rtl/dmap/sbr_dmap_lane.v`` at full width (12-bit symbols), one task for the sign bit and
       one for the level bit of each of the four components, k-induction depth 5
     - The gains of both polarizations hold for the run, and the 16QAM offset is 162 G as the gain
       block forms it, which holds for G up to 414,252 (the estimate gives at most 331,755). The
       component under proof takes every value and may switch between QPSK and 16QAM from symbol
       to symbol. The other three components are held at zero, because they share no logic with
       it. The sign tasks take every 20-bit gain. The level tasks take gains below 4,096, because
       yices does not decide ``|v| G`` against 324 G with 20 free gain bits within minutes. From
       G = 1,160 on the largest symbols still saturate the level LLR.
     - Every used LLR is non-zero and its sign is the hard decision: negative for b0 and b1 when
       the component is negative, and for b2 and b3 when its magnitude is at most 324. QPSK slots
       carry zeros in b2 and b3, and an unused slot is all zeros.

Every proof is unbounded. On the development machine ``tr_eb`` took 55 s of processor time
and the two control proofs about one second each. In a ``make formal`` run on the shared machine
every task passed, ``tr_eb`` in 88 s, ``tr_interp`` in 11 s, ``cdc_bank`` in 7 s and each
``dmap_lane`` task in 6 to 12 s of wall-clock time. Under heavier load the same tasks took up to
81 s each. The concurrent forms of ``tr_eb``, ``ctl_axil`` and ``ctl_commit`` are
``a_held_bound``, ``a_symbol_order`` and ``a_symbol_progress`` beside the count checks of the
timing checker, which follows one symbol in about 64 blocks chosen at random, and
``a_open_bound``, ``a_b_matched``, ``a_r_matched``, ``a_b_prompt``, ``a_r_prompt``,
``a_applied_once`` and ``a_pending_tracks`` of the control checker.

The concurrent forms of ``tr_interp``, ``cdc_bank`` and ``dmap_lane`` are ``a_symbol_interval``, ``a_symbol_position``
and ``a_lane_mask`` of the timing checker, ``a_tag_steady``, ``a_read_one_bank``,
``a_write_idle``, ``a_swap_toggles``, ``a_swap_at_boundary``, ``a_ack_timing`` and ``a_out_bank``
of the compensator checker, and ``a_llr_sign`` of the demapper checker, which checks every lane
of every beat with the gains of the run. The timing checker runs in ``tr_p64``, so blocks of 63 to
65 symbols are checked there. The same proof at P = 64 did not finish within 10 minutes.

The SLVERR answer to a second commit in the register file is not proved. It is checked in
simulation by ``a_one_commit`` and the cover point ``commit_refused``.

Results at P = 64 and for the campus targets
--------------------------------------------

The harnesses at ``P`` = 64 were built from the documented RTL, which adds the sequencer time unit
of 2,048 symbols and the low-SNR condition, the settle time of the scan window, the campus
dispersion start and rebuild and the split front-end lane to the RTL of the sections above. The
runs below used those builds without a rebuild, two to four at a time beside other simulations
and a CI run.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Command
   * - ``target4_campus_p64``, 24 runs (0 and +-1,000 ps/nm, seeds 1 to 8)
     - all pass; worst first frame 152,832 symbols at 0 ps/nm, 152,704 at +1,000 and 152,640 at
       -1,000 (limit 262,144); 410 s at three jobs
     - ``CONTROL_JOBS=3 bash dv/top/run_control.sh target4_campus_p64``
   * - Campus part of ``make test-p64``
     - 32 passed, worst acquisition 151,488 symbols, 943 s at two jobs
     - ``P64_JOBS=2 bash dv/top/run_p64.sh campus``
   * - Metro part of ``make test-p64``
     - 39 passed, 1 known failure (``top_p64_loops_p200``, timing lock after 18,752 symbols against
       2^14), worst acquisition 174,720 symbols, 1,114 s at two jobs
     - ``HARNESS_STATUS=0 P64_JOBS=2 bash dv/top/run_p64.sh metro``
   * - ``target4_p64``, 105 runs
     - all pass: worst first frame 172,032 symbols with known dispersion (ten points, seeds 1 to
       8, limit 262,144) and 1,602,304 with the blind scan (three points, seeds 1 to 8, limit
       2,097,152), every counted tone update from its candidate's bank and MON_CD.SCAN_BEST within
       one scan step in every scan run; ``top_p64_acq_stall`` passes; 4,004 s at four jobs
     - ``CONTROL_JOBS=4 bash dv/top/run_control.sh target4_p64``
   * - Target 1, campus at P = 64, 2^20 symbols per point
     - DP-QPSK 0.109 dB from theory and 0.042 dB from the float receiver, DP-16QAM 0.145 dB and
       0.067 dB (targets 0.2 dB and 0.1 dB), 1,616 s at two jobs
     - ``VARIANT=campus P=64 python3 dv/float/targets.py target1 --no-build``
   * - Target 1, metro at P = 64
     - DP-QPSK 0.110 dB from theory and 0.029 dB from the float receiver, DP-16QAM 0.143 dB and
       0.050 dB, 1,213 s at three jobs
     - ``P=64 python3 dv/float/targets.py target1 --no-build``
   * - Target 2, campus at P = 8 (1,000 ps/nm, 200 kHz, 2 GHz, 200 ppm, 50 krad/s)
     - 0.524 dB from the float receiver's AWGN result, against 0.5 dB (listed); the RTL BER is
       1.918e-2 to 1.065e-2 from 13.40 to 14.40 dB, so the crossing of 1e-2 is taken from the mean
       point penalty
     - ``VARIANT=campus make target2``
   * - Target 2, campus at P = 64
     - 0.592 dB, against 0.5 dB (listed)
     - ``VARIANT=campus P=64 python3 dv/float/targets.py target2 --no-build``

At ``P`` = 64 the reset SETTLE takes 8,192 symbols with the sequencer time unit, against 65,536
without it, which accounts for most of the 57,000 symbols by which the campus acquisitions are
faster than in the runs of the section Campus dispersion start and rebuild.

Acquisition over the input level
--------------------------------

The metro build at P = 8 acquires with DP-QPSK at an Es/N0 of 25 dB and DP-16QAM at 27 dB
(immediate commit), a random static polarization rotation and no dispersion at ADC levels from 24
to 48 codes RMS per component, the range of the interface document. The closed loop of the
reference models (``bash dv/model/run_closed_loop.sh level 1 16``, 16 seeds per level and
modulation) counts the runs with a first frame within 2^18 symbols:

.. list-table::
   :header-rows: 1

   * - Level (codes RMS)
     - 24 to 38
     - 40
     - 42
     - 45
     - 48
   * - DP-QPSK, without the level shift and the centred rebuild
     - 80 of 80
     - 14 of 16
     - 10 of 16
     - 9 of 16
     - 0 of 16
   * - DP-16QAM, without them
     - 80 of 80
     - 14 of 16
     - 10 of 16
     - 15 of 16
     - 7 of 16
   * - DP-QPSK and DP-16QAM, with them
     - 160 of 160
     - 32 of 32
     - 32 of 32
     - 32 of 32
     - 32 of 32
   * - DP-QPSK and DP-16QAM, with ``n`` = -1 below 26.9 codes
     - 160 of 160
     - 32 of 32
     - 32 of 32
     - 32 of 32
     - 31 of 32

Without the level shift the failing runs settled on two delays of one source, which frame sync
reports with the code -8, or on outputs 4 to 6 symbols apart, and at 48 codes DP-QPSK diverged in
CMA. The rebuild about the centre tap then left the Y output 4 to 6 symbols from the X output,
beyond the 3 symbols that frame sync aligns. In trials with a temporary change of the model, the
centred rebuild alone left 29 of 128 runs from 40 to 48 codes failing, and one more step shift
from 40 codes alone left 7 of 96 runs from 42 to 48 codes failing, all at 48 codes.

The last row was measured on this revision, the two rows above it on an earlier one. The run
that fails (DP-QPSK at 48 codes, seed 1) gives the same events with the model of this revision
before ``n`` could be -1. Frame sync sees a skew of -4, beyond the 3 symbols it aligns, and the
sequencer restarts CMA after the time-out. At 24 codes, where ``n`` is now -1, the first frame
came after 18,145 cycles on average for DP-QPSK and 17,793 for DP-16QAM (worst 20,282 and
19,257), against 18,977 and 17,921 (worst 21,306 and 19,412) before. At 48 codes every run gave
the same count as before.

The lines ``top_acq_level24_*`` and ``top_acq_level48_*`` of group ``target4`` run the same
channels on the RTL, three seeds per modulation at each end of the range. On RTL without the level
shift and the centred rebuild all six runs at 48 codes failed (no LLR frame within 2^18 symbols)
and the six at 24 codes passed. With ``n`` = -1 below 26.9 codes all 37 ``top_acq_level*`` lines pass, the
worst at 184,352 symbols (DP-QPSK at 48 codes, seed 32) and at 151,576 symbols at 24 codes. The
whole group (54 runs, ``HARNESS_STATUS=0 bash dv/top/run_control.sh target4``, 268 s) passes,
and its points at the nominal level give the same worst counts as on RTL without the level shift, 144,808 symbols with
known dispersion and 1,204,288 with the scan (see Control and reconfiguration tests). In
these runs CMA can start before the first window that holds only signal, so
``top_acq_level45_qpsk_s2``, ``top_acq_level48_m0_s33`` and ``top_acq_level48_m1_s35`` depend on
the rule that a window with a zero beat leaves ``n``. ``top_eqa_level48`` and
``top_eqa_level24`` of ``tests/cases/units.txt`` compare the
adaptation unit with its model at 48 and 24 codes, above the first threshold of the level shift
and below the threshold of ``n`` = 0.

Target 2 at the low end of the range runs in ``make target2`` at 24 codes RMS, on the RTL and on
the AWGN-only records of the float receiver, at the three points around BER 1e-2
(``python3 dv/float/targets.py target2 --level 24 --offsets 0,0.25,0.5``, seed 4):

.. list-table::
   :header-rows: 1

   * - Es/N0
     - Float BER, AWGN only
     - RTL BER, ``n`` = 0
     - RTL BER, ``n`` = -1
   * - 13.903 dB
     - 1.0654e-2
     - 1.3577e-2
     - 1.2778e-2
   * - 14.153 dB
     - 9.0135e-3
     - 1.1659e-2
     - 1.0955e-2
   * - 14.403 dB
     - 7.5794e-3
     - 9.9713e-3
     - 9.3779e-3

The RTL reaches BER 1e-2 at 14.398 dB with ``n`` = 0 and at 14.300 dB with ``n`` = -1, against
13.998 dB for the float receiver, so the penalty went from 0.401 dB to 0.302 dB (limit 0.5 dB).
At 32 codes the same run of ``make target2`` gives 14.316 dB for the RTL and 13.996 dB for the
float receiver (0.320 dB), as on RTL where ``n`` is never negative, so at 24 codes the slower loop had cost the RTL
0.08 dB and the change recovers it. The three points took 156 s at two jobs and the five at 32
codes 265 s.

Adaptation at P = 64
--------------------

The metro and campus harnesses at ``P`` = 64 were built from the RTL with one deep limit, the
singularity sums built from the separation sums and ``n`` = -1 below 26.9 codes
(``P=64 OPT_FAST=-O0 bash dv/top/run_top.sh --build-only``, and the same with
``VARIANT=campus``). Each line ran alone with the options of its list, two at a time beside two
layouts. First frames are counted from the starting write, and the limit is 2^18 symbols.

.. list-table::
   :header-rows: 1

   * - Runs
     - Result
   * - ``top_p64_sing_shared_s1``, ``_s2`` and ``top_campus_p64_sing_shared_s1``, ``_s2``
       (group p64)
     - all pass. One singularity in each run, in CMA and 1,048 cycles after the entry to CMA
       (limit 2,000), every tap load and LLR beat equal to the closed-loop model, TRACK at cycle
       3,910 (metro) and 3,648 to 3,650 (campus), no bit error
   * - ``top_p64_acq_qpsk7p3_t<t>_s<n>``, 8 runs
     - all pass, first frame after 199,040 to 226,496 symbols, MON_FOE at the first entry to CPR
       from -22.6 to +20.8 MHz (limit 50 MHz)
   * - ``top_p64_acq_foe_entry_t<t>_s<n>``, 16 runs
     - all pass, 199,040 to 214,912 symbols, MON_FOE at most 12.3 MHz from zero
   * - ``top_campus_p64_acq_foe_entry_t<t>_s<n>``, 16 runs
     - all pass, 177,024 to 197,568 symbols, MON_FOE at most 13.6 MHz from zero
   * - ``top_p64_acq_level<L>_m<mod>_s<n>``, 8 runs
     - 6 pass (168,832 to 239,680 symbols). ``top_p64_acq_level24_m0_s2`` and
       ``top_p64_acq_level48_m1_s2`` give no LLR frame within 2^18 symbols after about 200,000
       symbols in CMA (both pass on the documented RTL, see Acquisition with the fourth-moment
       verdict)
   * - ``top_campus_p64_acq_level<L>_m<mod>_s<n>``, 8 runs
     - 7 pass (143,232 to 193,728 symbols). In ``top_campus_p64_acq_level48_m1_s1`` frame sync
       does not lock before its time-out (it passes on the documented RTL)
   * - Seed 1 of the ten points with known dispersion of ``target4_p64``, and
       ``top_p64_acq_stall``
     - all pass, 162,816 to 171,520 symbols, and 250,240 for the stall
   * - Seed 1 of the three points of ``target4_campus_p64`` without a rotation
     - all pass, 145,920 to 152,640 symbols
   * - Metro part of ``make test-p64`` without the singularity lines
       (``HARNESS_STATUS=0 bash dv/top/run_p64.sh metro`` with ``P64_TESTS``)
     - 40 passed and 1 known failure (``top_p64_loops_p200``, timing lock after 18,752
       symbols), worst acquisition 174,720 symbols
   * - Campus part of ``make test-p64`` without the singularity lines
       (``HARNESS_STATUS=0 bash dv/top/run_p64.sh campus`` with ``P64_TESTS``)
     - 32 passed and no failure, worst acquisition 151,488 symbols

The closed loop of the models at ``P`` = 64 on its own channel with a random static rotation
(``dv/model/tests/closed_loop.cpp`` with the arguments ``0 0 SEED 0 6000 1 64 MOD ESN0 LEVEL
1``, seeds 1 to 6, DP-QPSK at 25 dB and DP-16QAM at 27 dB) gives its first frame within 2^18
symbols in 12 of 12 runs at 24 codes and in 9 of 12 at 48 codes. At 48 codes DP-16QAM with seed 2
read 248.4 MHz at the entry to CPR and did not reach TRACK within 6,000 cycles, and DP-QPSK with
seeds 4 and 5 kicked once and gave its first frame 272,384 and 275,264 symbols after reset.

The three scan points of ``target4_p64`` and seeds 2 to 8 of the points with known dispersion of
both groups were not run on this RTL.

Acquisition with the fourth-moment verdict
------------------------------------------

The documented RTL turns the campus clock tone back by the detector lag, judges separation from
the fourth moments and auto cumulants of the outputs, clears the convergence flag on a verdict
that is not separated, scales the start set by the input level and chooses the kick from the odd
flag of the verdict (the timing recovery and adaptation units). FS completes only with the
adaptation converged, and TRACK restarts from CMA after CMA_TO without it (the control unit).

Closed loop of the models, first frame within 2^18 symbols from the starting write, the reference
model of the documented RTL, run outside the make targets:

.. list-table::
   :header-rows: 1

   * - Runs
     - Result
   * - Metro at ``P`` = 64, random static channel of the harness acquisition test at 24, 32 and 48
       codes RMS, DP-QPSK at 25 dB and DP-16QAM at 27 dB, seeds 217 to 232
       (``bash dv/model/run_closed_loop.sh static 217 232``)
     - 94 of 96 (77 of 96 on the RTL before these changes). The two misses give their first frame
       after 269,440 symbols (DP-QPSK, 32 codes, seed 230, a kick on a mixture of about 18 %
       that was already separating) and 276,352 symbols (DP-16QAM, 48 codes, seed 226, one output
       settling slowly without a kick)
   * - Metro at ``P`` = 64, static rotations of ``tests/cases/closed_loop_rotation.txt``, seeds 1
       to 8 (``bash dv/model/run_closed_loop.sh rotation 1 8``)
     - 48 of 48, latest 226,112 symbols, one kick in every rotated run and none without a rotation
   * - Metro at ``P`` = 8 over the input range, 24 to 48 codes RMS, seeds 1 to 4
       (``bash dv/model/run_closed_loop.sh level 1 4``)
     - 72 of 72, latest 182,424 symbols
   * - Campus at ``P`` = 64, DP-16QAM at 27 dB and 48 codes RMS, 0 ps/nm, random static channel,
       seeds 341 to 348 (``closed_loop 1 0 SEED 0 5500 1 64 1 27 48 2``)
     - 8 of 8, latest 179,328 symbols (5 of 8 with the start set not scaled)

The unit tests ``eqa_p8``, ``eqa_p16``, ``eqa_shift_p8``, ``eqa_campus_p8``, ``tr_campus_p8``,
``tr_campus_p16``, ``tr_p8``, ``tr_p16``, ``tr_p64`` and the five ``ctl`` benches compare the RTL
with the model in every cycle and pass. The model self-checks add ``eqa_separation_verdict``,
``eqa_verdict_clears_converged``, ``eqa_level_start``, ``eqa_kick_choice`` and four checks of the
control changes. ``tr_campus_dgd_lock`` fails on its 4,096-cycle limit and is listed.

Top-level tests of the changes, each built from the documented RTL:

.. list-table::
   :header-rows: 1

   * - Tests
     - Result
   * - ``top_los_below_run``, ``top_los_lowered_below_run``, ``top_timeout_below_timer``,
       ``top_unconverged_track`` (group ``control``, metro at ``P`` = 8)
     - pass; loss of signal and the step time-out come in the first cycle with a length at or
       below the running count, once per run, and the restart with cause 9 comes when the flag
       has been low for CMA_TO x U cycles, then the receiver relocks. The first three fail on the
       RTL with exact compares.
   * - ``top_campus_acq_edge16_m911``, ``top_campus_acq_edge16_p660`` (campus at ``P`` = 8, in the
       short campus group of ``make test``)
     - pass, first frame within 2^18 symbols and no frame error after TRACK; both gave no frame
       within 2^18 symbols on the RTL without the lag turn
   * - The 17 edge, static and 48-code lines of ``target4_campus_p64`` with ``+check_frames=12``
       and ``top_campus_p64_acq_level48_m1_s1``
     - all pass, first frame after 136,896 to 234,240 symbols, no bit error in the 12 frames after
       TRACK, MON_FOE at the first entry to CPR within 11.6 MHz where the line checks it; on the
       RTL before these changes 14 of the 18 failed, among them a TRACK with one output wrong in
       every frame (``top_campus_p64_acq_edge16_m911_s1``)
   * - Metro at ``P`` = 64: ``top_p64_acq_level<L>_m<mod>_s<n>`` and the three control lines of
       group p64
     - all pass; the eight level lines give their first frame after 168,832 to 225,216 symbols
       (``top_p64_acq_level24_m0_s2`` and ``top_p64_acq_level48_m1_s2``, which failed on the
       earlier RTL, after 217,024 and 202,816), and ``top_p64_sing_shared_s1`` and ``_s2`` give one
       singularity 1,048 cycles after the entry to CMA

The rest of ``make test-p64``, seeds 2 to 8 of the other points of ``target4_p64`` and
``target4_campus_p64``, the campus DGD runs of ``make test-campus`` and targets 1 and 2 were not
run on the documented RTL.

Convergence across the switch to DD and the first level
-------------------------------------------------------

The adaptation unit starts a new error power period without a predecessor at every change of error
type and keeps its convergence flag across it, and it judges no rise in the first three periods
after a start (Error power and convergence of the adaptation unit). It also initializes again when
the first input level arrives after ``seq_eqa_init`` (First level). On the RTL before these
changes the first DD period in FS was compared with the last CMA period. For DP-QPSK at 24 dB it
read 230 to 1,490 against about 140, which cleared the flag, and FS waited for a new plateau of DD
periods before TRACK (661 to 1,179 cycles at ``P`` = 64, 5,766 at ``P`` = 8). At 48 codes RMS CMA
often started with the start set and step of the reset level, and the outputs settled up to 6
symbols apart.

Closed loop of the models, run outside the make targets:

.. list-table::
   :header-rows: 1

   * - Runs
     - Before
     - After
   * - Campus at ``P`` = 64, the three DP-QPSK channels of ``top_campus_p64_acq_track4_*`` with
       the random static draws of seeds 380 to 399 (``closed_loop 1 CD SEED 0 6000 0 64 0 ESN0 RMS
       2 T A B TIMING CARRIER``), TRACK by cycle 4,096
     - 17, 18 and 10 of 20
     - 20 of 20 each, latest TRACK at cycle 3,678
   * - Metro at ``P`` = 8, DP-QPSK at 24 dB, rotation seeds 1 and 2, cycles in FS
     - 5,770 and 5,771
     - 1,526 and 1,364
   * - Metro at ``P`` = 8, DP-QPSK at 25 dB, 48 codes RMS, random static channel of the harness
       acquisition test, seeds 1 to 240 (``closed_loop 0 0 SEED 0 40000 0 8 0 25 48 2``)
     - 225 of 240
     - 240 of 240
   * - As above at 40 codes RMS, seeds 1 to 80
     - 78 of 80
     - 80 of 80
   * - ``bash dv/model/run_closed_loop.sh level 1 4`` and ``static 217 232``
     - 72 of 72, 94 of 96
     - 72 of 72, 94 of 96 with the same two misses
   * - Campus at 48 codes RMS, DP-QPSK at 25 dB, random static channel, seeds 1 to 40 at ``P`` = 8
       and 1 to 16 at ``P`` = 64
     - 34 of 40, 13 of 16
     - 34 of 40, 13 of 16 (listed in the README)

The model self-checks ``eqa_type_change`` and ``eqa_first_level`` cover the two rules, and
``eqa_type_change`` fails on the model before its rule. On the harness, ``top_conv_kept_fs`` failed on the RTL before the change
(STATUS.EQA_CONV cleared 9,288 symbols after the entry to FS, FS lasted 5,766 cycles, TRACK after
175,680 symbols) and passes with it (FS 1,350 cycles, TRACK after 140,352 symbols).
``top_acq_level48_first_s139`` and ``_s239`` gave no LLR frame within 2^18 symbols on the RTL
before the level start, with frame sync at a skew of -4, and give their first frame after 149,120
and 149,440 symbols with it. Over seeds 1 to 240 of the 48-code acquisition at ``P`` = 8, 229
runs acquired on the RTL before the level start, 239 with it and 240 with the wide alignment of the
next section as well. Of the three campus lines ``top_campus_p64_acq_track4_*``, the line at
0 ps/nm and 32 codes (``_cd0``) failed the TRACK check on the RTL before the change (TRACK after
265,088 symbols, first frame after 235,520), and the other two passed (TRACK after 257,920 and
247,680). With the change all three pass, with TRACK after 219,776, 217,216 and 232,384 symbols.

On the RTL with both changes and without the wide alignment, every P = 64 line of ``target4_p64``
with known dispersion (113), seed 1 of each scan point, all 68 lines of ``target4_campus_p64`` and
``make test-p64`` (83 passed and the known failure ``top_p64_loops_p200``) pass, with the figures of
the README. The unit tests ``eqa_p8``, ``eqa_p16``, ``eqa_campus_p8`` and ``eqa_shift_p8`` pass
against the model. The campus DGD runs of ``make test-campus`` and targets 1 and 2 were not run on
these changes.

Alignment of skews up to 7 symbols
----------------------------------

Frame sync requests every skew from 1 to 7 symbols, and above ``(NTAPS - 1) / 4`` the tap shift
moves both equalizer outputs (the Alignment section of the adaptation unit). The model
self-checks ``eqa_tap_shift`` (every metro skew from -7 to 7 and campus skews of 1, -4, 5 and
+-7), ``fs_skew_request`` (the request for every skew from -8 to 8 and for one training on both
inputs, in both variants) and ``link_metro_p8_pol_skew_5`` and ``_-6`` (one shift, then frames)
pass, and all four fail with the model before the change. The whole set gives 93 passes and the
known failure ``tr_campus_dgd_lock``.

Closed loop of the models with the change, metro at ``P`` = 8, first frame within 2^18 symbols:

.. list-table::
   :header-rows: 1

   * - Runs
     - Result
   * - DP-QPSK at 25 dB, 48 codes RMS, random static channel, seeds 1 to 240
       (``closed_loop 0 0 SEED 0 40000 0 8 0 25 48 2``)
     - 240 of 240, latest 191,992 symbols. 49 runs shift, 25 of them with the code -8, the
       others with skews of -3 to 3
   * - As above at 40 codes RMS, seeds 1 to 80
     - 80 of 80, latest 162,544 symbols, no shift
   * - ``bash dv/model/run_closed_loop.sh level 1 4``
     - 72 of 72, latest 182,424 symbols, two shifts of -2 and two of 3
   * - ``bash dv/model/run_closed_loop.sh static 217 232`` (``P`` = 64)
     - 94 of 96 with the two misses of the row above, no shift

No run of the closed loop requests a skew above 3, so the wide shift is exercised there only by
the self-checks. On the RTL, ``top_acq_level48_skew_s51`` (group ``control``) settles with the
outputs 5 symbols apart. Before the change it gave no LLR frame within 2^18 symbols with
FS_STATUS.POL_SKEW 5, and with it the first frame comes after 181,424 symbols and TRACK after
202,008. ``eqa_shift_p8`` adds split shifts of -4, 5 and -6 symbols with the decisions of both
outputs checked after each. Before the change it failed at the first of them (filter 0 tap 0 at
-7 where the model gives 0).

On the RTL with the change ``eqa_shift_p8``, ``eqa_p8``, ``eqa_p16`` and ``eqa_campus_p8`` pass,
and ``bash syn/lint.sh metro_p8 campus_p8`` is clean. On the metro harness at ``P`` = 8 group
``control`` gives 35 passes and the known failures ``top_phase_move_16qam`` and
``top_phase_ramp_16qam`` (251 s), ``bash dv/top/run_top.sh`` gives 114 passes and the known
failure ``top_awgn_16qam`` (BER 1.150e-2, the same on the RTL before the change), and the six
48-code lines of ``target4`` pass after 139,248 to 172,056 symbols, the same counts as before the
change. The acquisition of ``top_acq_level48_skew_s51`` over seeds 1 to 240 (DP-QPSK, 48 codes
RMS, initial state from the seed) gives a first frame within 2^18 symbols in all 240 runs, the
latest after 191,944 symbols (seed 89). Before the change 239 passed with the same counts, and
seed 51 failed with FS_STATUS.POL_SKEW 5. On the campus harness at ``P`` = 8 the quick group of
``make test`` (``bash dv/top/run_campus.sh short``, 10 tests) and ``top_campus_fs_skew_large``
pass.

Not done
--------

No test compares a blind scan with the closed-loop model (the scan runs compare the generator
alone), and target 2 has no differential group delay. At ``P`` = 64 the groups ``control``,
``target3`` and ``sweep``, target 2 on the metro build and the impairment tests other than the
sampling offset have not been run, so the 65-symbol cycle at a bank swap is not covered there. The
top-level run takes longer than its budget of four minutes at ``P`` = 8 (see Run time).
