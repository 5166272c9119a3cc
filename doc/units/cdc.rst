Bulk dispersion compensator (sbr_cdc)
=====================================

The compensator removes the bulk chromatic dispersion of each polarization with a 256-point
overlap-save filter. Each block of 256 input samples is transformed, multiplied bin by bin with a
coefficient bank, transformed back, and the middle 128 results are kept, so every block delivers
128 new samples. Both polarizations use the same coefficients. Two banks of 256 coefficients are
held in registers. The coefficient generator (``sbr_cdg``) fills the idle bank and then requests a
swap, which takes effect at a block boundary for both polarizations at once.

A block takes ``T = 64/P`` cycles to arrive (1, 2, 4 or 8 cycles at ``P`` = 64, 32, 16 or 8), and
the transforms accept ``L = 4P`` points per cycle per polarization. The arithmetic below is defined
on whole 256-point blocks and does not depend on ``P``. Only the latency and the hardware
organization change with ``P``. The unit has no feedback loop and no configuration input other than
the banks.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``fe_valid``
     - in
     - 1
     - Input word valid, high on every cycle in normal operation
   * - ``fe_xi``, ``fe_xq``, ``fe_yi``, ``fe_yq``
     - in
     - 20P
     - ``2P`` 10-bit samples per lane, sample 0 the earliest, ADC code ``c`` reads as ``4c``
   * - ``cdg_wr_en``
     - in
     - 1
     - Writes one coefficient into the idle bank this cycle
   * - ``cdg_wr_addr``
     - in
     - 8
     - Bin ``k`` of the write
   * - ``cdg_wr_re``, ``cdg_wr_im``
     - in
     - 12 each
     - Coefficient, two's complement, unit magnitude is 2,047
   * - ``cdg_swap_req``
     - in
     - 1
     - One-cycle pulse that requests a bank swap
   * - ``cdc_active_bank``
     - out
     - 1
     - Bank given to blocks that enter now. The other bank is the idle bank.
   * - ``cdc_swap_ack``
     - out
     - 1
     - One-cycle pulse once the previous bank is read by no block in flight
   * - ``cdc_valid``
     - out
     - 1
     - Output word valid
   * - ``cdc_xi``, ``cdc_xq``, ``cdc_yi``, ``cdc_yq``
     - out
     - 20P
     - ``2P`` 10-bit samples per lane, same order and scale as the input
   * - ``cdc_bank``
     - out
     - 1
     - Bank of the block that the output word belongs to

Stream and block framing
------------------------

Cycle 0 is the first cycle whose closing clock edge sees reset released. The input word of cycle
``c`` holds samples ``s[2Pc + j]`` of each polarization, ``j`` = 0 to ``2P - 1``, where the complex
sample is ``(fe_xi, fe_xq)`` for X and ``(fe_yi, fe_yq)`` for Y.

Block ``b`` (``b`` >= 0) is the 256-point vector

.. code-block:: text

   x_b[n] = s[128b - 64 + n],    n = 0 .. 255

The impulse response of the compensation filter is centred on index 0, so the results at indices 64
to 191 are free of circular wrap for any response that spans at most 129 taps (64 on each side).
Result ``y_b[m]`` for ``m`` = 64 to 191 becomes output sample ``o[128b + m - 64]``. Output sample
``o[i]`` is therefore the compensated version of input sample ``s[i]``, and block ``b`` fills the
output words of input cycles ``Tb`` to ``Tb + T - 1``.

The output word that carries ``o[2Pc + j]`` leaves in cycle ``c + LAT``.

.. list-table::
   :header-rows: 1

   * - P
     - T (cycles per block)
     - L (points per cycle)
     - LAT (cycles)
     - LAT (input samples per polarization)
   * - 8
     - 8
     - 32
     - 108
     - 1,728
   * - 16
     - 4
     - 64
     - 97
     - 3,104
   * - 32
     - 2
     - 128
     - 91
     - 5,824
   * - 64
     - 1
     - 256
     - 89
     - 11,392

Fixed-point transform
---------------------

All values are integers. Products and sums are exact. Two operations lose precision:

.. code-block:: text

   rnd(v, sh)      = floor((v + 2^(sh-1)) / 2^sh)          (round half up)
   sat(v, w)       = min(max(v, -(2^(w-1) - 1)), 2^(w-1) - 1)
   rot(x, w, sh, ow):
     re = sat(rnd(x.re * w.re - x.im * w.im, sh), ow)
     im = sat(rnd(x.re * w.im + x.im * w.re, sh), ow)

Internal values have ``DW`` = 18 bits and ``F`` = 6 fraction bits below the input LSB.

The twiddle table has 16-bit entries scaled by 2^14, for ``e`` = 0 to 255:

.. code-block:: text

   C[e] = round(16384 * cos(2*pi*e/256))
   S[e] = round(16384 * sin(2*pi*e/256))

No entry lies on a rounding tie. ``C[0]`` = 16,384, so exponent 0 multiplies exactly by one and
exponent 64 exactly by ``-j`` (forward) or ``+j`` (inverse). ``C[32]`` = ``S[32]`` = 11,585, so every
exponent that is a multiple of 32 is a quarter turn, possibly combined with the factor
``11585*(1 - j)`` (forward) or ``11585*(1 + j)`` (inverse).

**Input.** ``a[n] = x_b[n] * 2^F`` for each component.

**Forward transform**, stages ``s`` = 0 to 7 (decimation in frequency, natural order in, bit-reversed
order out). With ``d = 2^(7-s)``, for every position ``p`` whose bit ``7 - s`` is clear:

.. code-block:: text

   u[p]     = a[p] + a[p + d]
   u[p + d] = a[p] - a[p + d]

then for every position ``n``:

.. code-block:: text

   a[n] = rot(u[n], (C[e], -S[e]), 15, DW)

where the exponent ``e`` depends on the stage as listed below, with ``n_i`` for bit ``i`` of ``n``.
The stages form radix-2^3 groups (stages 0 to 2 and 3 to 5) and a radix-2^2 group (stages 6 and
7), so general twiddles only follow stages 2 and 5.

.. list-table::
   :header-rows: 1

   * - Stage
     - Exponent ``e``
   * - 0
     - ``64*n_7*n_6``
   * - 1
     - ``32*n_5*(n_7 + 2*n_6)``
   * - 2
     - ``((n_7 + 2*n_6 + 4*n_5) * (n mod 32)) mod 256``
   * - 3
     - ``64*n_4*n_3``
   * - 4
     - ``32*n_2*(n_4 + 2*n_3)``
   * - 5
     - ``((n_4 + 2*n_3 + 4*n_2) * (n mod 4) * 8) mod 256``
   * - 6
     - ``64*n_1*n_0``
   * - 7
     - 0

The shift of 15 includes a division by two per stage, so the forward transform computes
``DFT(x_b) / 256`` and can never overflow. After stage 7 position ``n`` holds bin
``k = bitrev8(n)``.

**Bin multiply.** With the block's bank ``B`` and coefficient ``Q_B[k] = (re, im)``:

.. code-block:: text

   z[n] = rot(a[n], Q_B[bitrev8(n)], 11, DW)

**Inverse transform**, stages ``s`` = 0 to 7 (bit-reversed order in, natural order out). With
``d = 2^s``, for every position ``p`` whose bit ``s`` is clear:

.. code-block:: text

   u[p]     = z[p] + z[p + d]
   u[p + d] = z[p] - z[p + d]

then for stages 0 to 6 and every position ``q``:

.. code-block:: text

   z[q] = rot(u[q], (C[e], S[e]), 14, DW)

with the exponent below (``q_i`` is bit ``i`` of ``q``), and for stage 7:

.. code-block:: text

   y_b[q] = rot(u[q], (16384, 0), 14 + F, 10)

The inverse stages form a radix-2^2 group (stages 0 and 1) and two radix-2^3 groups (stages 2 to 4
and 5 to 7). General twiddles only follow stages 1 and 4.

.. list-table::
   :header-rows: 1

   * - Stage
     - Exponent ``e``
   * - 0
     - ``64*q_1*q_0``
   * - 1
     - ``((4*q_2 + 2*q_3 + q_4) * (q mod 4) * 8) mod 256``
   * - 2
     - ``32*q_2*(q_4 + 2*q_3)``
   * - 3
     - ``64*q_4*q_3``
   * - 4
     - ``((4*q_5 + 2*q_6 + q_7) * (q mod 32)) mod 256``
   * - 5
     - ``32*q_5*(q_7 + 2*q_6)``
   * - 6
     - ``64*q_7*q_6``

The inverse transform has no scaling, so the path gain is ``Q/2048`` per bin (2,047/2,048 for a
unit-magnitude coefficient). Saturation is symmetric everywhere, so the output never reads -512.

Word widths and noise
---------------------

Forward values stay within 512 times the square root of two (times 2^F), so the forward transform
uses 17 of its 18 bits. Inverse values grow by the square root of two per stage for random data and
reach the output scale at the end, so 18 bits leave 2,048 input LSB of range, about seven standard
deviations of a full-scale random signal. Larger intermediate values saturate.

The noise added by the path is measured against a float64 reference of the same filter (``Q/2048``
per bin), over the 128 kept results of each block. Random input is uniform over the full 10-bit
range per component. The figures below are from the unit testbench at ``P`` = 8 (30 blocks per
polarization each).

.. list-table::
   :header-rows: 1

   * - Input and coefficients
     - Noise per component (LSB^2)
     - SNR
   * - Full-scale random, all coefficients (2047, 0)
     - 0.025
     - 65.4 dB
   * - Quarter-scale random, random unit-magnitude phases
     - 0.116
     - 46.7 dB

The second row includes the rounding of the 10-bit output (1/12 LSB^2), which dominates. The 8-bit
ADC quantization noise is 16/12 = 1.33 LSB^2 per component at this scale, so the path adds noise at
least 10.6 dB below it. A full-scale random input with random phases gives a Gaussian output that
clips at the 10-bit range, so that case is limited by the output format and not by the path.

Coefficient banks
-----------------

The two banks each hold 256 coefficients of 2 x 12 bits in registers. They have no reset. After
reset their contents are unknown, the active bank is bank 0 and no block is valid until the first
swap (see Valid).

A write in cycle ``c`` stores ``(cdg_wr_re, cdg_wr_im)`` at bin ``cdg_wr_addr`` of the bank that is
not active in cycle ``c`` (``!cdc_active_bank``). Writes are taken in every cycle, including
during reset, where they go to bank 1.

The block boundary is the clock edge that closes a cycle whose feed phase is ``T - 1`` (every edge
at ``P`` = 64). The feed phase of cycle ``c`` is ``(c - K) mod T`` with ``K`` = 5, 3, 2, 2 for ``P``
= 8, 16, 32, 64. Block ``b`` is fed in cycles ``Tb + K`` to ``Tb + K + T - 1``.

A swap request is held as pending until the next block boundary. At a boundary, if a request is
pending or ``cdg_swap_req`` is high in the cycle that the boundary closes, the active bank toggles
and the pending request clears. A request in the last cycle before a boundary therefore takes effect
at that boundary, and one in the first cycle after it waits up to ``T`` cycles. ``cdc_active_bank``
shows the new bank from the cycle after the boundary.

Every block carries the value of ``cdc_active_bank`` during its feed cycles as its bank tag. The tag
cannot change within a block, so all 256 bins of the block use the same bank. ``cdc_bank`` is the tag
of the block whose output word is on the port.

``cdc_swap_ack`` is high for exactly one cycle, ``T + 40`` cycles after the cycle that closed with
the toggle. The last read of the previous bank (the coefficient register load of the final block
tagged with it) happens in the cycle before, so a write from the acknowledge cycle on is safe. The
generator must not write between its request and the acknowledge, and must not request again before
the acknowledge. A second request while one is still pending is merged into it, so one toggle and
one acknowledge follow. A request after the toggle but before the acknowledge is taken as a new
swap, and each toggle gets its own acknowledge ``T + 40`` cycles after it. The bound checker flags
both cases as protocol errors.

.. list-table::
   :header-rows: 1

   * - P
     - Request to toggle (cycles)
     - Toggle to acknowledge (cycles)
   * - 8
     - 0 to 7
     - 48
   * - 16
     - 0 to 3
     - 44
   * - 32
     - 0 to 1
     - 42
   * - 64
     - 0
     - 41

Valid
-----

A block is valid when both of the following hold:

* every input word that it reads, from input cycle ``Tb - ceil(T/2)`` to ``Tb + floor(191/(2P))``,
  arrived after reset with ``fe_valid`` high
* a swap has taken effect since reset before the block is fed, so the block reads a bank that the
  generator has filled

``cdc_valid`` is high for the ``T`` output words of every valid block and low otherwise. Samples
of words with ``fe_valid`` low, and blocks that read a bank before the first swap, are processed
as they are and only marked invalid.

The second condition is held in the register ``bank_loaded``. It is cleared by reset and set by
the first swap, at the block boundary where the active bank toggles. The block whose feed ends at
that boundary still carries the old bank and is invalid. If the first swap since reset takes
effect at the boundary that closes cycle ``c_s``, the first block that can be valid is block
``(c_s + 1 - K)/T`` and no output word is valid before cycle ``c_s + 1 - K + LAT``. With
``fe_valid`` high from cycle 0 on, ``cdc_valid`` rises in cycle
``max(c_s + 1 - K + LAT, T + LAT)`` and stays high.

.. list-table::
   :header-rows: 1

   * - P
     - Swap cycle ``c_s`` to first valid word (cycles)
     - Swap acknowledge to first valid word (cycles)
   * - 8
     - 104
     - 56
   * - 16
     - 95
     - 51
   * - 32
     - 90
     - 48
   * - 64
     - 88
     - 47

The first column counts from cycle ``c_s`` (the cycle that closes with the toggle), so ``cdc_valid``
rises ``LAT - K`` cycles after ``cdc_active_bank`` first shows the new bank. After reset the unit
therefore gives no valid output until the generator requests its first swap.

Reset
-----

Reset clears the phase counter, the active bank (to 0), the pending request, ``bank_loaded``, the
acknowledge delay, the input valid count and the tag and valid pipelines. A swap or acknowledge in
flight is dropped. The sample history, the transform pipelines and the banks are not reset. A word
with ``cdc_valid`` high depends only on input words and coefficient writes received since power-up,
never on the initial contents of these registers. After a reset in mid-traffic ``cdc_valid`` is low
during reset and stays low until the first swap after it, as after power-up, even though both banks
still hold coefficients.

Hardware organization
---------------------

Write the position of a point as ``n = tL + l``, where ``t`` = 0 to ``T - 1`` is the cycle within
the block and ``l`` = 0 to ``L - 1`` the lane. Forward stages with distance ``d >= L`` pair points of
one lane ``d/L`` cycles apart. They are radix-2 single-path delay feedback stages, one per lane,
with a feedback delay of ``d/L`` cycles (``T/2`` down to 1). The remaining forward stages pair lanes
of the same cycle and are fully parallel. The inverse transform mirrors this: its first stages are
parallel and its last ``log2 T`` stages are delay feedback stages with delays 1 up to ``T/2``. A
delay feedback stage keeps position order, so no reordering buffer is needed anywhere. At ``P`` =
64 all 16 stages are parallel, and at ``P`` = 8 each polarization has 32 lanes with three delay
feedback stages on each side.

Every stage is a butterfly followed by a five-cycle rotation for each lane. The rotation of a lane
takes one of three forms, chosen from the exponents that the lane sees over the ``T`` cycles of a
block:

* If every exponent is a multiple of 64, the rotation swaps the two components where the quarter
  turn needs it and folds any negation into the rounding add (``~v + 1 + 2^(sh-1)``), followed by
  the shift and saturation. Two delay registers pad it to the multiplier latency.
* If every exponent is a multiple of 32 and at least one is an odd multiple, an odd multiple is
  split into the factor ``11585*(1 - j)`` and a quarter turn. The lane forms ``re + im`` and
  ``im - re``, multiplies both by 11,585 as the shift-add sum ``2^13 + 2^11 + 2^10 + 2^8 + 2^6 +
  1`` (by 2^14 in cycles without the factor), and then applies the quarter turn and the rounding
  as above.
* Otherwise the lane holds a general twiddle. If the twiddle is the same in every cycle, the four
  products are shift-add sums over the canonical signed digits of ``C[e]`` and ``S[e]`` (at most
  seven nonzero digits). If it changes with ``t``, the rotation is an ``sbr_cmul`` that reads its
  twiddle from a constant table of ``T`` entries.

All three forms compute ``rot`` exactly, so the choice is invisible at the ports. The bin multiply
reads ``L`` coefficients per cycle through a registered multiplexer of ``2T`` words per lane. The
input history and the output buffer are multiplexers over ``T`` word positions.

.. list-table::
   :header-rows: 1

   * - Item (per polarization, forward plus inverse)
     - P = 8
     - P = 16
     - P = 64
   * - Delay feedback stages (lanes x stages)
     - 32 x 6
     - 64 x 4
     - none
   * - Parallel stages (lanes x stages)
     - 32 x 10
     - 64 x 12
     - 256 x 16
   * - Twiddle multipliers (``sbr_cmul``)
     - 62
     - 124
     - none
   * - Constant shift-add twiddles
     - 32
     - 64
     - 680
   * - Exact stages with the factor 11,585
     - 88
     - 112
     - 328
   * - Exact stages without a multiplier
     - 330
     - 724
     - 3,088
   * - Bin multipliers
     - 32
     - 64
     - 256

Every stage of the radix-2^3 split takes five cycles, as in a radix-2 form of the transform, so
``LAT`` is that of the radix-2 form. The two delay registers that pad each exact stage to that
latency are the main area left to save in this unit, but removing them changes ``LAT``.

Bound checker
-------------

``sbr_cdc_chk`` checks that the bank select does not change within a block at the coefficient
read, that no write reaches a bank that a block in flight (from feed to its last coefficient read)
still reads or that the next block will read, that every swap request toggles the active bank
within ``T`` cycles, that each toggle is followed by exactly one acknowledge, that ``cdc_valid``
stays low after reset before cycle ``c_s + 1 - K + LAT`` of the first swap, and the protocol
rules of the generator given above.

Unit tests
----------

The testbenches ``cdc_p8`` and ``cdc_p16`` run the unit at ``P`` = 8 and 16 against the ``Cdc``
class of the reference model, stepped through DPI-C, and compare every output sample, ``cdc_valid``, ``cdc_bank``,
``cdc_active_bank`` and ``cdc_swap_ack`` in every cycle, bit for bit. They cover random blocks at
full and quarter scale, random coefficient sets in both banks, swap requests at every block phase
(including the last cycle before a boundary), a write and a request in the first cycle after reset
and in the acknowledge cycle, a gap in ``fe_valid``, and reset in mid-traffic with a swap in
flight. After every reset they check that ``cdc_valid`` stays low until the first swap and that it
rises in the cycle given under Valid. The cases include a reset with both banks full followed by a
long run without a swap, and a request in the first cycle after reset, where the input and not the
swap sets the rise. Because the banks have no reset, both are written completely before the
first swap, so every valid block reads a known bank.

The dispersion cases feed a periodic band-limited signal (bins up to 0.3 ``fs``, rms 100 LSB per
component, no noise) through a fibre response ``exp(-j*pi*lambda^2*D*f^2/c)`` (1,550 nm, 61.44
GS/s) and compare the output with the undispersed signal. Two coefficient sets are loaded. The
full-band set is ``round(2047*exp(+j*pi*lambda^2*D*f_k^2/c))`` with ``f_k = k*fs/256`` for ``k`` <
128 and ``(k - 256)*fs/256`` above, and its cases pass above 25 dB. The generator set is the
band-limited set that ``sbr_cdg`` writes for ``D``, taken from ``Cdg::phase_of`` and the sine
table of the reference model, and its cases pass above 30 dB.

.. list-table::
   :header-rows: 1

   * - D (ps/nm)
     - Coefficient set
     - Input SNR
     - Output SNR, P = 8
     - Output SNR, P = 16
   * - 2,000
     - full band
     - -2.5 dB
     - 46.7 dB
     - 46.7 dB
   * - -3,500
     - full band
     - -2.5 dB
     - 44.0 dB
     - 43.8 dB
   * - 5,000
     - full band
     - -2.7 dB
     - 30.7 dB
     - 30.8 dB
   * - 0
     - generator
     - 50.8 dB
     - 47.0 dB
     - 47.0 dB
   * - 2,500
     - generator
     - -2.3 dB
     - 46.3 dB
     - 46.3 dB
   * - -2,500
     - generator
     - -2.3 dB
     - 46.3 dB
     - 46.3 dB
   * - 5,000
     - generator
     - -2.7 dB
     - 43.8 dB
     - 43.8 dB
   * - -5,000
     - generator
     - -2.7 dB
     - 43.3 dB
     - 43.6 dB

At 5,000 ps/nm the full-band set has response energy more than 64 samples from the centre (the
band edge at ``fs/2`` maps to about 75 samples), and it reaches the kept results through the
circular wrap. The generator set holds the group delay at its value for bin 88 outside the band
(52 samples at 5,000 ps/nm), so the response stays inside the overlap and the loss disappears. The
output SNR at 0 ps/nm is set by the rounding of the 10-bit input and output.
