Lane front end (sbr_fe)
=======================

The front end conditions the four ADC lanes (XI, XQ, YI, YQ) before dispersion compensation. Each
lane is delayed by an integer and a fractional number of samples, its running mean is removed, and
each polarization is made orthogonal and balanced in I and Q by an adaptive Gram-Schmidt stage.
The unit runs at a fixed rate. Every cycle takes one block of ``2P`` samples per lane and delivers
one block of ``2P`` samples per lane, 11 cycles later. Samples at the ADC extremes are counted per
lane.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``adc_xi``, ``adc_xq``, ``adc_yi``, ``adc_yq``
     - in
     - 16P
     - ``2P`` 8-bit two's-complement codes per lane, sample 0 the earliest
   * - ``adc_valid``
     - in
     - 1
     - The lanes hold samples this cycle
   * - ``ctl_fe_skew_int``
     - in
     - 24
     - Integer delay per lane in samples, 0 to 63, 6 bits each, XI in bits 5:0, then XQ, YI, YQ
   * - ``ctl_fe_skew_frac``
     - in
     - 20
     - Fractional delay per lane in 1/32 sample, 5 bits each, same lane order
   * - ``ctl_fe_dc_shift``
     - in
     - 4
     - DC removal time constant ``s_dc``. Zero turns DC removal off.
   * - ``ctl_fe_gs_en``
     - in
     - 1
     - Gram-Schmidt adaptation enable
   * - ``ctl_fe_gs_shift``
     - in
     - 4
     - Gram-Schmidt step ``s_gs``
   * - ``ctl_fe_ovr_clear``
     - in
     - 1
     - One-cycle pulse that clears the overrange counters
   * - ``fe_valid``
     - out
     - 1
     - Output block valid. Low after reset until the first block has passed the pipeline, then
       high on every cycle.
   * - ``fe_xi``, ``fe_xq``, ``fe_yi``, ``fe_yq``
     - out
     - 20P
     - ``2P`` 10-bit samples per lane, sample 0 the earliest, code ``c`` reads as ``4c``
   * - ``fe_nodata``
     - out
     - 1
     - The output block is the one whose input cycle had ``adc_valid`` low
   * - ``fe_sts_ovr_count``
     - out
     - 64
     - Overrange counters, 16 bits each, XI in bits 15:0, then XQ, YI, YQ

Timing conventions
------------------

Cycle 0 is the first cycle whose closing clock edge sees reset released. The block at the ADC ports
in cycle ``n`` is block ``n``, and its samples are ``a[2Pn + j]`` for ``j`` = 0 to ``2P - 1``. A
register named below with stage ``k`` holds the data of block ``n`` during cycle ``n + k``. Stage 11
drives the output ports, so the latency is 11 cycles at every ``P``.

Every ``ctl_fe_*`` input except ``ctl_fe_ovr_clear`` is registered once. A configuration value
present at the port in cycle ``k`` is in effect during cycle ``k + 1`` and later, and all uses below
refer to that registered copy. In particular block ``n`` is delayed with the skew values present in
cycle ``n``.

A lane whose ``adc_valid`` was low has every sample of that block replaced by code 0 before any
processing, so that block enters deskew, DC removal, adaptation and the overrange count as zeros.
``fe_nodata`` is high during cycle ``n + 11`` exactly when ``adc_valid`` was low in cycle ``n``.

Deskew
------

For output sample ``t = 2Pn + j`` of a lane with integer delay ``d`` and fractional code ``f``,
the interpolator reads the four input codes ``u0 = a[t - d - 3]``, ``u1 = a[t - d - 2]``,
``u2 = a[t - d - 1]`` and ``u3 = a[t - d]``. Samples before block 0 are zero. It computes

.. code-block:: text

   acc = h0(f)*u0 + h1(f)*u1 + h2(f)*u2 + h3(f)*u3
   x   = (acc + 32) >> 6        (arithmetic shift, 13-bit result)

``x`` has four fraction bits (code ``c`` reads as ``16c``) and never exceeds 2,560 in magnitude.
The taps are cubic Lagrange weights that estimate the lane at time ``t - 1 - d - f/32``, so the
lane delay is ``1 + d + f/32`` samples plus the pipeline. The fixed sample of delay is common to all
lanes. The weights are scaled by 1,024, ``h0``, ``h1`` and ``h3`` are rounded half up, and ``h2``
is chosen to make the four sum to 1,024. Code 0 is transparent.

.. list-table::
   :header-rows: 1

   * - f
     - h0
     - h1
     - h2
     - h3
     - f
     - h0
     - h1
     - h2
     - h3
   * - 0
     - 0
     - 0
     - 1024
     - 0
     - 16
     - -64
     - 576
     - 576
     - -64
   * - 1
     - -5
     - 32
     - 1007
     - -10
     - 17
     - -65
     - 612
     - 539
     - -62
   * - 2
     - -11
     - 66
     - 988
     - -19
     - 18
     - -66
     - 647
     - 503
     - -60
   * - 3
     - -16
     - 100
     - 968
     - -28
     - 19
     - -66
     - 681
     - 467
     - -58
   * - 4
     - -21
     - 135
     - 945
     - -35
     - 20
     - -65
     - 715
     - 429
     - -55
   * - 5
     - -26
     - 171
     - 920
     - -41
     - 21
     - -64
     - 748
     - 392
     - -52
   * - 6
     - -31
     - 207
     - 895
     - -47
     - 22
     - -62
     - 780
     - 354
     - -48
   * - 7
     - -36
     - 243
     - 869
     - -52
     - 23
     - -59
     - 810
     - 317
     - -44
   * - 8
     - -40
     - 280
     - 840
     - -56
     - 24
     - -56
     - 840
     - 280
     - -40
   * - 9
     - -44
     - 317
     - 810
     - -59
     - 25
     - -52
     - 868
     - 244
     - -36
   * - 10
     - -48
     - 354
     - 780
     - -62
     - 26
     - -47
     - 895
     - 207
     - -31
   * - 11
     - -52
     - 392
     - 748
     - -64
     - 27
     - -41
     - 921
     - 170
     - -26
   * - 12
     - -55
     - 429
     - 715
     - -65
     - 28
     - -35
     - 945
     - 135
     - -21
   * - 13
     - -58
     - 466
     - 682
     - -66
     - 29
     - -28
     - 967
     - 101
     - -16
   * - 14
     - -60
     - 503
     - 647
     - -66
     - 30
     - -19
     - 988
     - 66
     - -11
   * - 15
     - -62
     - 540
     - 611
     - -65
     - 31
     - -10
     - 1007
     - 32
     - -5

The interpolated samples ``x`` of block ``n`` are in stage 4.

DC removal
----------

Each lane keeps a mean ``m`` (signed, 32 bits, weight 2^-20 code), an error register ``e``
(signed, 32 bits) and a rounded mean ``mr`` (signed, 16 bits, weight 2^-4 code). The four lanes
share a cycle count ``t`` (unsigned, 19 bits) and a gear flag ``h``. ``S_n`` is the sum of the
``2P`` values ``x`` of block ``n`` and ``B_n = S_n * 2^(16 - log2(2P))``, the block mean in the
units of ``m``. The gear ``u = 7 - log2(2P)`` is 3 at ``P`` = 8, 2 at 16, 1 at 32 and 0 at 64.
With ``s`` the registered ``ctl_fe_dc_shift`` during cycle ``k``, the registers move as follows
at the end of cycle ``k``:

.. code-block:: text

   t(k+1)  = 0                              if s = 0
             t(k)                           if t(k) >= 2^(s + 3)
             t(k) + 1                       otherwise
   h(k+1)  = 1                              if s != 0 and t(k) >= 2^(s + 3)
             0                              otherwise
   e(k+1)  = 0                              if s = 0 or k < 7
             B(k-7) - m(k)                  otherwise
   m(k+1)  = 0                              if s = 0
             m(k) + (e(k) >> (s + u h(k)))  otherwise
   mr(k+1) = (m(k) + 2^15) >> 16

All shifts are arithmetic (floor). ``t``, ``h``, ``e``, ``m`` and ``mr`` are 0 at reset, and
"k < 7" refers to cycles counted from cycle 0 after the latest reset, so sums of blocks from
before the reset never enter. The DC-free sample of block ``n`` is formed in stage 5 with the
value of ``mr`` during cycle ``n + 4``:

.. code-block:: text

   y = sat13(x - mr(n+4))

where ``sat13`` clamps to -4,096 and 4,095. Block ``n`` first affects ``mr`` during cycle
``n + 10``, so it first corrects block ``n + 6``. The loop from ``m`` back to ``m`` takes two cycles,
which leaves it stable for every ``s`` from 1 to 15. The loop pulls in with a time constant of
about ``2^s`` cycles. Once ``t`` has counted ``2^(s + 3)`` cycles, eight time constants, ``h``
rises and the loop steps ``2^u`` times finer, so that the settled loop has the gain per sample of
``P`` = 64 at every ``P``, a time constant of about ``2^(s + 7)`` samples. A larger ``s`` written
later clears ``h`` until ``t`` reaches the new limit. Setting ``s`` to 0 clears ``t``, ``m`` and
``e`` and passes ``x`` unchanged.

The gear is there because the mean of a short block is noisy. A loop of gain ``2^-s`` leaves
``m`` with about ``2^-(s + 1)`` of the variance of a block mean. At ``P`` = 8 and the reset ``s``
of 10 that would be about 0.2 code rms on a lane at 32 codes rms, an error 44 dB below the lane
that reaches the decisions. The gear divides the variance by ``2^u``, to about 0.07 code rms, as
at ``P`` = 64. In the reference model on the channel of ``top_awgn_16qam`` (DP-16QAM at
13.90 dB, seeds 1 to 60, 16 frames each, ``bash dv/model/run_closed_loop.sh awgn 1 60 1 13.90``)
DC removal then costs 0.001 dB against DC removal off (``0x210`` as the eighth argument, an
FE_CFG with DC_SHIFT = 0).

Gram-Schmidt orthogonalization
------------------------------

Polarization X takes ``I = y`` of XI and ``Q = y`` of XQ, and Y likewise takes YI and YQ. Each
polarization has a correlation coefficient ``c`` and a gain ``g``, held as 32-bit accumulators
``C`` and ``G`` of weight 2^-30. Their top halves ``c16 = C >> 16`` (signed) and ``g16 = G >> 16``
(0 to 32,767) are registered once before use and multiply each sample pair of a block:

.. code-block:: text

   stage 6:  pc = c16(n+5) * I                    (29-bit product)
   stage 7:  qr = (pc + 2^13) >> 14
   stage 8:  q1 = sat13(Q - qr)
   stage 9:  pg = g16(n+8) * q1
   stage 10: qo = sat13((pg + 2^13) >> 14)
   stage 11: out_I = sat10((I + 2) >> 2),  out_Q = sat10((qo + 2) >> 2)

``c16(n+5)`` is the registered value during cycle ``n + 5``, and ``sat10`` clamps to -512 and 511.
``I`` is passed along unchanged from stage 5 to stage 11.

The adaptation needs no divider. The correlation is sign-sign LMS, which drives the I component
out of ``q1``, and the gain is sign-error LMS, which drives the mean magnitudes of ``I`` and ``qo``
together. Each term is registered one stage after its operands, and each sum takes three further
cycles:

.. code-block:: text

   stage 9:  tc_j = 512 sign(I_j) sign(q1_j), with sign(0) = 0          (I, q1 of stage 8)
   stage 11: tg_j = |I_j| - |qo_j|                                       (I, qo of stage 10)
   stage 12: Ec = sum of tc_j over the block
   stage 13: Dc = floor(Ec * 2^(K - s))
   stage 14: Eg = sum of tg_j over the block
   stage 15: Dg = floor(Eg * 2^(K - s))

Here ``K = 8`` at every ``P`` and ``s`` is the
registered ``ctl_fe_gs_shift`` during the cycle at whose end the ``D`` register is written, cycle
``n + 12`` for ``Dc`` and cycle ``n + 14`` for ``Dg`` of block ``n`` (the port values of cycles
``n + 11`` and ``n + 13``). ``Dc`` and ``Dg`` are zero for blocks from before the latest reset. With
``gs_en`` the registered ``ctl_fe_gs_en``, the accumulators move at the end of cycle ``k``:

.. code-block:: text

   C(k+1)   = 0                                     if gs_en(k) = 0
              clamp(C(k) + Dc(k), -2^31, 2^31 - 1)  otherwise
   G(k+1)   = 2^30                                  if gs_en(k) = 0
              clamp(G(k) + Dg(k), 0, 2^31 - 1)      otherwise
   c16(k+1) = C(k) >> 16
   g16(k+1) = G(k) >> 16

So ``C`` includes block ``n`` from cycle ``n + 14`` and ``c16`` from cycle ``n + 15``, and ``G``
includes it from cycle ``n + 16`` and ``g16`` from cycle ``n + 17``. At reset ``C = 0``,
``G = 2^30``, ``c16 = 0`` and ``g16 = 16,384``, which is the transparent setting, and ``gs_en`` low
holds them there.

.. list-table:: Loop delays (block in stage 5 or 8 to the first block that uses its update)
   :header-rows: 1

   * - Loop
     - Cycles
     - Symbols at P = 8
     - P = 16
     - P = 32
     - P = 64
   * - Correlation ``c``
     - 10
     - 80
     - 160
     - 320
     - 640
   * - Gain ``g``
     - 9
     - 72
     - 144
     - 288
     - 576
   * - DC mean ``m`` (``m`` to ``m``)
     - 2
     - 16
     - 32
     - 64
     - 128

The correlation takes the product of two signs, which has zero mean on an orthogonal input at
every carrier phase of a constellation that repeats every quarter turn. For ``q1 = a (sin(phi) I0 +
cos(phi) Q0)`` the loop settles at ``c = a sin(phi)``, with ``a`` the ratio of the Q to the I
amplitude, which is the value that the orthogonalization needs.

The loop gain per sample of the correlation is about ``512 * 2 E|I| p(0) * 2^(-22 - s)``, where
``p(0)`` is the density of ``q1`` at zero. The product ``2 E|I| p(0)`` does not depend on the
input level and is about 0.6 for the shaped signal, so at the reset ``s`` of 2 the time constant
is about 52,000 samples (26,000 symbols) at every ``P``, which is 3,300 cycles at ``P`` = 8 and
410 cycles at ``P`` = 64. The gain loop has a gain per sample of about ``E|I| * 2^(-22 - s)``,
with ``E|I|`` in stage-5 units, and at a typical input level of 32 codes rms (``E|I|`` near 400)
a time constant of about 42,000 samples. The gain per cycle is ``2P`` times that per sample. Near
full scale the gain loop needs a gain per cycle no larger than that of ``s`` = 1 at ``P`` = 64,
which is the smallest stable setting of a gain per cycle that does not depend on ``P``.

The step is the same per sample at every ``P`` because the sums of a block are noisy. With a gain
per cycle that did not depend on ``P`` (``K = 16 - log2(2P)``) and ``s`` = 2, an integer replay of
the X loop in Python on the ADC lanes of a harness channel record (DP-16QAM, 13.9 dB, ``P`` = 8,
deskew and DC removal left out) moved ``g`` by 1.4 % rms and ``c`` by 2.4 % rms, which put an
error 31 dB below the Q power on the output, about 0.04 dB at the DP-16QAM BER 1e-2 point. With
the fixed ``K`` of 8 the replay gives 0.3 % rms on both and an error 47 dB below the Q power. With the sign
product the same replay on a link record at 14.10 dB with Y 45 degrees behind X moves ``c`` by
0.29 % rms.

Overrange counters
------------------

Each lane counts its valid samples at code -128 or 127 in a 16-bit counter that saturates at
65,535. The count of block ``n`` is complete in cycle ``n + 4`` and is added at the end of that
cycle. A ``ctl_fe_ovr_clear`` pulse in cycle ``k`` makes the counter 0 during cycle ``k + 1``, and
the block that would have been added at the end of cycle ``k`` is dropped. The counters are 0 at
reset and ignore blocks from before it.

Reset
-----

All control state is reset: the configuration copies, the valid pipeline, the deskew history
(zero samples), ``t``, ``h``, ``m``, ``e``, ``mr``, ``C``, ``G``, ``c16``, ``g16`` and the
counters. ``fe_valid`` is low from reset until cycle 11 and high from then on. Output samples
while ``fe_valid`` is low carry no meaning. Block 0 is the first block the unit accepts after
reset.
