Interface
=========

Sambar-DSP has one clock, one asynchronous active-low reset, four ADC lanes in, an AXI4-Lite
register port and an AXI4-Stream LLR port out. Everything in this document is observable at those
ports. The unit documents under ``doc/units/`` specify the algorithms behind them bit-exactly.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Meaning
   * - ``P``
     - 8, 16, 32, 64
     - Symbols per polarization per cycle on the ADC side. The shipped builds use 8 and 64.
   * - ``VARIANT``
     - 0 (metro), 1 (campus)
     - Metro contains bulk dispersion compensation and a 15-tap equalizer. Campus omits the
       compensator and has a 31-tap equalizer.

After the interpolator every stream carries ``W = P + 1`` symbols per beat. The shipped builds have
one file list each: ``rtl/sbr_metro_p8.f``, ``rtl/sbr_metro_p64.f``, ``rtl/sbr_campus_p8.f`` and
``rtl/sbr_campus_p64.f``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 480 MHz
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low, released synchronously inside the block
   * - ``adc_xi``, ``adc_xq``, ``adc_yi``, ``adc_yq``
     - in
     - 16P
     - 2P two's-complement 8-bit samples per lane per cycle, sample k at bits [8k+7:8k], sample 0
       the earliest
   * - ``adc_valid``
     - in
     - 1
     - The four lanes hold samples this cycle. A cycle with ``adc_valid`` low is processed as zero
       samples and counted.
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - 
     - 
     - AXI4-Lite slave, 12-bit address, 32-bit data, ``AWPROT`` and ``ARPROT`` ignored
   * - ``m_axis_tdata``
     - out
     - 48P
     - LLR slots, see below
   * - ``m_axis_tvalid``
     - out
     - 1
     - Beat valid. There is no ``TREADY``, so the sink must take every beat.
   * - ``m_axis_tlast``
     - out
     - 1
     - Last beat of a frame
   * - ``m_axis_tuser``
     - out
     - 10
     - Bit 0 first beat of a frame, bit 1 modulation of the frame (0 QPSK, 1 16QAM), bits 9:2
       number of filled slots
   * - ``irq``
     - out
     - 1
     - Level interrupt, the OR of the enabled interrupt status bits

ADC samples are at two samples per symbol, 61.44 GS/s at the nominal rate, so one cycle carries P
symbols per polarization. The transmitter's clock may be up to 200 ppm off the block's clock.

Input level
-----------

The nominal input level is 32 ADC codes RMS per component, and acquisition meets its time budget
for levels from 24 to 48 codes RMS per component, which an automatic gain control ahead of the
ADC must hold. The adaptation unit measures the level and adds one step shift above 38 codes RMS
(see its Input level section). At 48 codes about 0.8 % of the samples clip. The metro build at
P = 8 was tested at both ends of the range with DP-QPSK at an Es/N0 of 25 dB and DP-16QAM at
27 dB, a random static polarization rotation and no dispersion (``top_acq_level24_*`` and
``top_acq_level48_*`` of ``make target4``). The closed loop of the reference models on the same
channels acquired in all 288 runs from 24 to 48 codes (nine levels, 16 seeds per level and
modulation, ``dv/model/run_closed_loop.sh`` with the level arguments). Levels outside the range
were not measured, and the equalizer document gives the wider range of its arithmetic.

LLR port
--------

A beat carries P symbol slots. Slot s occupies bits [48s+47:48s] and holds four 6-bit two's-complement
LLRs per polarization.

.. list-table::
   :header-rows: 1

   * - Bits within slot
     - Content
   * - [6k+5:6k], k = 0..3
     - X polarization LLR of bit b_k
   * - [24+6k+5:24+6k], k = 0..3
     - Y polarization LLR of bit b_k

A positive LLR means that bit 0 is more likely. Bits b0 to b3 are those of the symbol maps in the
frame format. QPSK fills b0 and b1 and leaves b2 and b3 zero. Empty slots are zero. A used LLR is never
zero and its sign always matches the hard decision on the same symbol.

Only data symbols leave the port, in transmission order. Training and pilots are removed. The 3,906
data symbols of a frame start a new beat, so a frame takes ceil(3906 / P) beats and its last beat holds
3906 mod P symbols when that is not zero (489 beats with 2 symbols in the last at P = 8, 62 beats with
2 in the last at P = 64). The first beat of a frame has ``m_axis_tuser[0]`` set and its last beat has
``m_axis_tlast`` set. Output starts only at a frame boundary while the receiver holds frame lock,
and a frame that has started is always sent whole. The one exception is a reset (``rst_n`` or the
datapath soft reset) in the middle of a frame, which ends that frame early without a beat with
``m_axis_tlast``. The next beat on the port then has ``m_axis_tuser[0]`` set, and the sink must
discard the truncated frame when it sees a frame-start beat while a frame is still open. When
acquisition restarts or frame lock is lost during a frame, the rest of that frame carries LLRs with
no meaning. At the fastest symbol rate the port carries up to 0.969 beats per cycle at P = 64.

Output starts in state FS of the acquisition sequencer, at the first frame boundary after frame
lock, and the sequencer enters TRACK once the frame number has been read as well. TRACK usually
comes within one frame of the first frame. A singularity or a rebuild in FS clears the convergence
flag, and FS then lasts until the adaptation has converged again, while frames can already flow. The
sequencer enters TRACK only with the adaptation converged on separated outputs, and the adaptation
keeps that judgement when FS switches it from CMA to decision-directed errors. The first frames are
therefore sent while decision-directed adaptation still settles from the switch and from its
acquisition step. The acquisition tests allow up to 1.6 % bit errors in each of the first five
frames after TRACK and none from the sixth at an Es/N0 that tracking runs without errors. In campus
at ``P`` = 64 near ±1,000 ps/nm, DP-16QAM at 24 dB gave no bit error from the first frame after
TRACK in every run of the verification document.

Latency
-------

The latency from the ADC ports to the LLR port is the sum of the unit latencies that the unit
documents give, 217 cycles in the metro build and 110 cycles in the campus build at P = 8 (170 and
82 at P = 64), plus up to 5 cycles that depend on where a symbol falls in its beats (the elastic
buffer, the equalizer's symbol delay, the demapper's packing and cycles without a beat). The
latency is counted from the cycle in which the on-time sample of a symbol is on the ADC ports to
the cycle in which the LLR beat that carries it is on the LLR port.

.. list-table::
   :header-rows: 1

   * - Build
     - Cycles
     - Symbols
   * - Metro, P = 8
     - 217 to 222
     - 1,736 to 1,776
   * - Campus, P = 8
     - 110 to 115
     - 880 to 920
   * - Metro, P = 64
     - 170 to 175
     - 10,880 to 11,200
   * - Campus, P = 64
     - 82 to 87
     - 5,248 to 5,568

Campus saves the dispersion compensator (108 cycles at P = 8, 89 at P = 64) and spends one more
cycle in its longer equalizer. The carrier phase unit takes 28 cycles at P = 64 against 56 at
P = 8.

Frame format
------------

The frame format, symbol maps, known sequences and frame-number code are in :doc:`frame`.

Registers
---------

.. include:: registers.rst
   :start-line: 3

Resets
------

``rst_n`` resets the whole block. It is asserted asynchronously and released through a two-stage
synchronizer, so the synchronized reset rises at the second rising edge of ``clk`` after ``rst_n``
rises. The block leaves reset at the third edge, which is edge 0 of the AXI4-Lite slave section of
the control unit document. While ``rst_n`` is asserted, and until that edge, the AXI4-Lite port
holds every ready low and accepts nothing, ADC samples are discarded and ``m_axis_tvalid`` is low.

The datapath soft reset is a self-clearing bit of the control register. It holds every unit except
the register file in reset for a fixed number of cycles, given with the register. The AXI4-Lite port
stays open during it, and status fields of units in reset read their reset values. Configuration,
shadow registers and a pending commit are kept. When the soft reset ends, the control unit loads the
active traffic settings into the units again and acquisition restarts.

A reset of either kind in the middle of a frame ends that frame early on the LLR port. The beats
already sent stay sent, the rest of the frame never appears and no beat with ``m_axis_tlast``
closes it (see LLR port).

The first cycle in which each port accepts a transfer after each reset is given in the control unit
document (:doc:`units/ctl`).
