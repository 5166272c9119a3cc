MIMO equalizer (sbr_eq)
=======================

The equalizer is a 2x2 butterfly of four complex FIR filters (xx, xy, yx, yy) with ``NTAPS``
half-symbol-spaced taps each (15 in metro, 31 in campus). Every timing-recovery beat of ``2W``
T/2 samples per lane yields one output beat of ``W`` symbols per polarization, with a fixed
latency and the input index tag. Taps come from the adaptation unit as whole sets and are
applied at a beat boundary to all filters and lanes at once. The number of active taps is a
committed setting centred on a fixed middle tap, so it never moves the equalizer delay.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``tr_valid``, ``tr_index``
     - in
     - 1, 32
     - Input beat valid and index of symbol 0 of the beat
   * - ``tr_xi``, ``tr_xq``, ``tr_yi``, ``tr_yq``
     - in
     - 20W each
     - ``2W`` T/2 samples per lane, 10 bits, sample ``2m`` the on-time sample of symbol ``m``
   * - ``eqa_taps``
     - in
     - 80 NTAPS
     - Tap set, packed as the shared definitions state
   * - ``eqa_taps_load``
     - in
     - 1
     - One-cycle pulse, ``eqa_taps`` holds a new set this cycle
   * - ``grid_valid``, ``grid_start``, ``grid_frame``
     - in
     - 1, 32, 16
     - Frame grid
   * - ``cmt_valid``, ``cmt_now``, ``cmt_frame``, ``cmt_ntaps``
     - in
     - 1, 1, 16, 6
     - Commit bus (the unit reads the tap count only)
   * - ``eq_cmt_ack``
     - out
     - 1
     - One-cycle pulse when a pending tap count becomes active
   * - ``eq_valid``, ``eq_index``
     - out
     - 1, 32
     - Output beat valid and tag, equal to ``tr_valid`` and ``tr_index`` delayed by the latency
   * - ``eq_xi``, ``eq_xq``, ``eq_yi``, ``eq_yq``
     - out
     - 12W each
     - ``W`` output symbols per polarization, 12 bits
   * - ``eq_tapset``
     - out
     - 8
     - Tag of the tap set that filtered the beat

Sample window
-------------

The unit keeps the newest ``H = NTAPS - 2`` input samples of each lane across beats (13 in
metro, 29 in campus). For every beat it forms a window of ``H + 2W`` samples per lane by
placing the ``2W`` samples of the beat above the history: window element ``k`` is history
sample ``k`` for ``k < H`` (element 0 the oldest) and beat sample ``k - H`` otherwise. After the
beat the history takes window elements ``2W`` to ``2W + H - 1``. At ``P`` = 8 in campus the
history is longer than one beat and spans two. Reset clears the history to zero.

Output lane ``m`` (0 to ``W - 1``) uses the window elements ``2m`` to ``2m + NTAPS - 1``. Tap
``t`` multiplies element

``k(m, t) = 2m + NTAPS - 1 - t``,

so tap 0 takes the newest sample, and the centre tap ``c = (NTAPS - 1) / 2`` takes element
``2m + c``, which is beat sample ``2(m - D)`` (a negative number counts back into the
history). Lane ``m`` of the beat tagged ``I`` therefore carries symbol ``I + m - D`` of the
timing-recovery stream, with

``D = (NTAPS - 3) / 4``, 3 symbols in metro and 7 symbols in campus.

Taps ``t < c`` reach up to ``c`` samples after the on-time sample and taps ``t > c`` up to ``c``
samples before it. ``eq_index`` equals the ``tr_index`` of the same beat. Every unit after the
equalizer uses ``eq_index + m`` as the tag of lane ``m``, so the fixed offset ``D`` only matters
where an equalizer output is related to an equalizer input.

Filtering
---------

With ``X[k] = XI[k] + j XQ[k]`` and ``Y[k] = YI[k] + j YQ[k]`` the window samples and ``h_f[t]``
the complex taps, lane ``m`` computes exactly (no rounding of products or partial sums)

``SX = sum over t of ( h_xx[t] X[k(m,t)] + h_xy[t] Y[k(m,t)] )``

``SY = sum over t of ( h_yx[t] X[k(m,t)] + h_yy[t] Y[k(m,t)] )``

and each real and imaginary part of ``SX`` and ``SY`` becomes an output component

``out = sat( (S + 2^(K - 1)) >> K )``

with the output shift ``K`` = 6 in metro and 7 in campus, an arithmetic shift (round half up)
and symmetric saturation to -2047 .. +2047. Inactive taps (see below) count as zero.

Taps are 10-bit two's-complement real and imaginary parts, and a component ranges from -512 to
511. In metro 256 is a gain of 4 from sample units to output units, which is 16 output units per
ADC code. Because the output unit-energy magnitude is 512, a centre spike of 256 delivers unit
energy for an input of 22.6 ADC codes RMS per component (90 in sample units). Adaptation
reaches magnitude 512 with the centre tap inside its range, where it settles between about 480
and 64, so the arithmetic covers the equivalent of 12 to 90 ADC codes RMS per component (48 to
360 in sample units).

Campus places its taps on a grid twice as fine: the same gain takes twice the metro tap value,
and the arithmetic covers the equivalent of 24 to 180 ADC codes RMS per component. The rounding
of the taps adds noise in proportion to the number of taps, and at the nominal input of 32 ADC
codes RMS the 31-tap set settles with a centre tap of about 100 on the metro grid. A replay of
the adaptation on a recorded campus input put the cost of that rounding at 0.8 % of the output
error power of DP-16QAM near BER 1e-2, and the finer grid cuts it to about a quarter.

Tap sets
--------

``eqa_taps`` is captured into the tap register in every cycle in which ``eqa_taps_load`` is
high. Each beat copies the tap register into the multiplier copies in a single cycle, so every
filter and lane of a beat uses one set. A load in cycle ``t`` is used by every beat presented on
``tr_*`` in cycle ``t - 1`` or later. A set that is overwritten by a later load before any beat
has used it is never applied.

``eq_tapset`` is an 8-bit counter carried with every beat. It increments by one (modulo 256)
at the first beat that uses a newly loaded set, so consecutive beats carry the same tag exactly
when they were filtered with the same loaded set. The counter is 0 after reset.

After reset the tap register holds the centre spike: the real part of the centre tap of xx and
yy is 256 in metro and 511 in campus (a gain of 3.99, because 512 is out of range), and every
other field is zero.

Active tap count
----------------

The active tap count ``n`` masks the taps on their way to the multipliers. Tap ``t`` is active
when ``|t - c| <= floor(n / 2)``, so an odd ``n`` keeps exactly ``n`` taps, an even one the next
odd count, 0 the centre tap alone, and any value at or above ``NTAPS`` all taps. The tap
register itself is not changed, so a wider count brings back the loaded outer taps.

The count follows the commit rules of the shared definitions on the ``tr_index`` stream:

* ``cmt_now`` in cycle ``t`` makes ``cmt_ntaps`` active for every beat presented in cycle
  ``t - 1`` or later and drops any pending count. A pending count that switches the beat
  presented in cycle ``t - 2`` still does so and is acknowledged.
* ``cmt_valid`` stores ``cmt_frame`` and ``cmt_ntaps`` as pending. A later ``cmt_valid`` replaces
  them.
* For every beat, while ``grid_valid`` is high, the unit computes
  ``offset = tr_index - grid_start`` and ``frame = grid_frame + offset[27:12]`` (mod 2^16). The
  first beat with ``(frame - cmt_frame) mod 2^16 < 2^15`` makes the pending count active and
  is itself filtered with it. When that beat is presented in cycle ``b``, ``eq_cmt_ack`` is high
  in cycle ``b + 3`` only. A ``cmt_valid`` in cycle ``t`` can switch beats presented in cycle
  ``t - 1`` or later. Beats seen while ``grid_valid`` is low never switch.

``grid_*`` are sampled in the cycle of the beat. The active count after reset is ``NTAPS``.

Latency and pipeline
--------------------

The latency from ``tr_valid`` to ``eq_valid`` is ``10 + ceil(log2(2 NTAPS))`` cycles: 15 in metro
and 16 in campus. ``eq_valid``, ``eq_index`` and ``eq_tapset`` follow ``tr_valid`` and ``tr_index``
exactly, and the output data is meaningful only while ``eq_valid`` is high. The adaptation unit
builds its loop delay on this latency (the adaptation unit specification, "Block selection and
timing").

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1 and 2
     - Beat samples held while the frame of the beat is computed (subtract, then add), compare
       with the pending frame in stage 2
   * - 3
     - Window formed and history updated, tap register masked and copied to the tap replicas
   * - 4
     - Complex products, exact
   * - 5
     - Sums of up to 8 products, the rounding constant ``2^(K - 1)`` added in the first sum
   * - 6
     - Total of the sums, shift and saturation
   * - 7 to 10 + L
     - Output delay of ``L + 4`` cycles, with ``L = ceil(log2(2 NTAPS))``

There is one tap replica for every full group of 8 lanes (one at ``P`` = 8, two at ``P`` = 16),
and the lanes are spread evenly over the replicas. The top ``H`` samples of the stage 3 window
register are the history.

No product or partial sum is rounded or saturated, and none can overflow. With samples and tap
components from -512 to 511, the real part of a product is at most 512 x 512 + 512 x 511 =
523,776 in magnitude and is held in 20 bits. The imaginary part reaches 2^19 when all four
operands are -512, so it is held in 21 bits. A sum of 8 products then fits 23 bits (real) and 24
bits (imaginary), and the total of ``2 NTAPS`` products fits 25 bits in metro and 26 bits in
campus. The output saturation is the only one in the filter.

Reset
-----

``rst_n`` clears the valid pipeline, the history, the set counter and the pending commit, sets
the tap register to the centre spike and the active count to ``NTAPS``. The first beat
presented in the cycle after reset is accepted and comes out after the latency with a zero
history.

Assertions
----------

The bound checker ``sbr_eq_chk`` checks that ``eq_valid`` is ``tr_valid`` delayed by the latency,
that ``eq_index`` of every output beat equals the ``tr_index`` of its input beat, that
``eq_tapset`` steps by at most one between consecutive output beats, that every tap replica of a
beat holds the same masked set (so no beat mixes sets), and that ``eq_cmt_ack`` is a
single-cycle pulse.
