Frequency offset unit (sbr_foe)
===============================

The unit removes the carrier frequency offset from the equalizer output. A numerically controlled
oscillator (NCO) holds a frequency word in turns per symbol and gives every lane of a beat its own
phase, and each symbol is rotated back by that phase. The frequency word is set once by a coarse
differential fourth-power estimate over a programmable number of symbols, and then follows the
phase slope reported by the carrier phase unit (fine tracking). Both polarizations share one NCO and
one phase per lane.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Description
   * - ``eq_valid``, ``eq_index``, ``eq_xi`` .. ``eq_yq``
     - 1, 32, W x 12 each
     - Input beats (equalizer output)
   * - ``cpr_phase_valid``, ``cpr_phase_x``, ``cpr_phase_y``
     - 1, 16, 16
     - Window phase reports of the carrier phase unit
   * - ``seq_foe_go``
     - 1
     - Pulse, starts a coarse estimate
   * - ``seq_foe_fine_en``
     - 1
     - Level, enables fine tracking
   * - ``ctl_foe_log2n``
     - 5
     - Coarse estimate length L, N = 2^min(L, 16) symbols
   * - ``ctl_foe_fine_shift``
     - 4
     - Fine tracking gain 2^-shift
   * - ``foe_valid``, ``foe_index``, ``foe_xi`` .. ``foe_yq``
     - 1, 32, W x 12 each
     - Derotated beats
   * - ``foe_phase``
     - W x 16
     - Phase removed from each lane
   * - ``foe_sts_freq``
     - 24
     - Frequency word F (two's complement)
   * - ``foe_sts_coarse_done``
     - 1
     - High from the end of a coarse estimate to the next ``seq_foe_go``

Cycle numbers below count from the cycle in which an input is presented (cycle 0). A register
written at the end of cycle t shows its new value in cycle t + 1.

Derotation
----------

The frequency word F is 24 bits, two's complement, with 2^24 equal to one turn per symbol (one LSB
is 30.72 GBd / 2^24 = 1,831 Hz). A beat presented in cycle t uses the word F(t - 2), the value of
``foe_sts_freq`` during cycle t - 2. The NCO keeps a 24-bit base phase B (reset value 0). For beat k
with frequency word F_k, lane m gets the phase::

    phi_m = (B_k + m * F_k) mod 2^24
    B_(k+1) = (B_k + W * F_k) mod 2^24

B advances only on valid beats, so the phase is continuous in the symbol index also across a change
of F. The lane phase that is applied and reported is ``foe_phase[m] = phi_m[23:8]`` (truncated to 16
bits, 2^16 per turn). Its cosine and sine come from the shared table (``sbr_sincos``, 12-bit,
amplitude 2047), and the output is the shared complex multiply (``sbr_cmul``, shift 11, 12-bit output,
round half up, symmetric saturation to +-2047)::

    foe = cmul(eq, cos - j sin)

for X and Y alike. The output beat, ``foe_index`` and ``foe_phase`` appear in cycle 7 (latency 7
cycles), and the valid pattern is passed along unchanged.

Coarse estimate
---------------

A coarse estimate starts with ``seq_foe_go`` in cycle g. The length exponent is taken at that
cycle as L = min(``ctl_foe_log2n``, 16), N = 2^L. The first valid beat presented after cycle g
defines the start index s0 (its ``eq_index``), and the estimate uses the symbols with index offset
``eq_index + m - s0`` (mod 2^32) from 0 to N - 1 on both polarizations.

For each such symbol n and each polarization, with y[n - 1] the preceding symbol of the same
polarization (lane m - 1, or lane W - 1 of the previous valid beat for lane 0; zero after reset),
the unit forms with the shared complex multiply, written cmul(a, b, shift, width)::

    z1 = cmul(y[n], conj(y[n - 1]), 6, 15)
    z2 = cmul(z1, z1, 12, 15)
    z4 = cmul(z2, z2, 12, 17)

The conjugate is formed in 13 bits, so an input of -2048 does not wrap. A unit-energy QPSK symbol
gives ``abs(z1) = abs(z2) = abs(z4) = 4096``. At a fixed offset z1 takes nearly the same value for every symbol,
so its rounding error does not average out, and the chain keeps enough fraction bits to hold that
bias below 0.5 MHz. The sums A = sum of Re z4 and B = sum of Im z4 over the 2N terms are exact in
36-bit two's complement. Then::

    s  = max(L - 7, 0)
    x0 = A >>> s,  y0 = B >>> s        (arithmetic shift, 27-bit two's complement)

A vectoring CORDIC gives the angle of x0 + j y0 in 24-bit turn units (2^24 per turn). x and y are
27-bit and z is 28-bit two's complement, and no step overflows.
Pre-rotation: if x0 >= 0 then (x, y, z) = (x0, y0, 0); if x0 < 0 and y0 >= 0 then
(x, y, z) = (y0, -x0, 2^22); otherwise (x, y, z) = (-y0, x0, -2^22). Then for i = 0 to 15, all
right-hand sides taken from the previous step::

    if y >= 0:  x' = x + (y >>> i),  y' = y - (x >>> i),  z' = z + A_i
    else:       x' = x - (y >>> i),  y' = y + (x >>> i),  z' = z - A_i

with A_i = round(2^24 * atan(2^-i) / (2 pi)):

.. list-table::
   :header-rows: 1

   * - i
     - A_i
     - i
     - A_i
   * - 0
     - 2,097,152
     - 8
     - 10,430
   * - 1
     - 1,238,021
     - 9
     - 5,215
   * - 2
     - 654,136
     - 10
     - 2,608
   * - 3
     - 332,050
     - 11
     - 1,304
   * - 4
     - 166,669
     - 12
     - 652
   * - 5
     - 83,416
     - 13
     - 326
   * - 6
     - 41,718
     - 14
     - 163
   * - 7
     - 20,860
     - 15
     - 81

The new frequency word is the final z divided by four, ``F = z >>> 2`` (24 bits). It replaces the
current word and ``foe_sts_coarse_done`` rises in the same cycle. The estimate is unambiguous for
offsets below one eighth of a turn per symbol (3.84 GHz at 30.72 GBd), so the range of +-2.5 GHz
(0.511 rad per symbol, 2.045 rad after the fourth power) is covered with margin. The new word shows in
cycle 34 + clog2(2W) counted from the beat that holds the last symbol of the estimate (39 at P = 8,
40 at P = 16, 41 at P = 32 and 42 at P = 64).
A ``seq_foe_go`` during an estimate restarts it. The word and the NCO keep running during the
estimate, because the estimate is taken on the input of the derotator.

An estimate over input that is zero throughout has A = B = 0. The CORDIC then adds every A_i, so
z = 4,654,801 and the new word is F = 1,163,700 (about +2.13 GHz), a large false offset. The
estimate counts every valid beat after ``seq_foe_go`` whatever it carries, so the sequencer must
issue ``seq_foe_go`` only once the equalizer output carries the received signal.

Fine tracking
-------------

While ``seq_foe_fine_en`` is high and no coarse estimate is running, every ``cpr_phase_valid``
updates F from the change of the reported carrier phase. A coarse estimate runs from the cycle of
``seq_foe_go`` to the cycle before its new word shows (cycle 33 + clog2(2W) counted from the beat
that holds its last symbol), so it covers the whole wait for the word. The carrier phase unit
reports one window in every R, with R = 1 for P = 8 and 16, R = 2 for P = 32 and R = 4 for P = 64,
so that reports are 32R symbols apart. With the previous report (px, py) and the new one (cx, cy)::

    dx = sext16(cx - px),  dy = sext16(cy - py)       (differences mod 2^16)
    e  = dx + dy                                      (17 bits)
    F  = F + ((e <<< (2 - log2 R)) >>> ctl_foe_fine_shift)   (mod 2^24)

The reports hold the unwrapped estimate without quadrant loads and slip corrections, so the
difference of two reports is the phase motion between them. The carrier phase unit unwraps steps of
up to pi/4 per 32-symbol window, which bounds the residual offset that fine tracking can pull in at
120 MHz for every P. In every cycle in which ``seq_foe_fine_en`` is low or a coarse estimate runs,
the unit ignores ``cpr_phase_valid`` and forgets the previous report. Apart from reset, nothing
else clears it.
The first report after fine tracking is enabled, and the first from the cycle in which the new word
of a coarse estimate shows, therefore only sets (px, py). A report in cycle c changes
``foe_sts_freq`` in cycle c + 2, and beats presented from cycle c + 4 on use the new word. A
``seq_foe_go`` in cycle c + 1 drops that change. Each report moves F by 2^-shift of the offset
measured between the last two reports. Because an update reaches the carrier phase unit only 6
reports later at P = 8 and 12 reports later at P = 16 and above (see the table below), the loop is a
first-order loop with a long delay, and the gain must stay well below the inverse of that delay:

.. list-table::
   :header-rows: 1

   * - P
     - Delay (reports)
     - Unstable
     - Stable, underdamped
     - Well damped
   * - 8
     - 6
     - shift 0 to 2
     - 3
     - 4 and more
   * - 16, 32, 64
     - 12
     - shift 0 to 3
     - 4
     - 5 and more

At P = 64 the delay is slightly shorter in reports, and a shift of 3 sits at the stability limit
there, so it is listed as unstable. The reset value of ``ctl_foe_fine_shift`` in the control unit,
6, is well damped at every P. Each report carries the estimation noise of two windows, so the
word jitters by about 2 MHz rms at a shift of 3 (P = 8) with a 200 kHz linewidth, and a shift of
6 to 8 is the better choice once the coarse error is pulled in.

Fine frequency loop delay
-------------------------

The carrier phase unit reports a window 13 cycles after the beat holding its last symbol. The loop
delay from that beat entering the carrier phase unit to the first beat derotated with the updated
word entering the carrier phase unit is 13 + 4 + 7 = 24 cycles. At the nominal rate of P symbols per
cycle this is:

.. list-table::
   :header-rows: 1

   * - P
     - Cycles
     - Symbols
     - Report spacing (symbols)
   * - 8
     - 24
     - 192
     - 32
   * - 16
     - 24
     - 384
     - 32
   * - 32
     - 24
     - 768
     - 64
   * - 64
     - 24
     - 1,536
     - 128

Status and reset
----------------

``foe_sts_freq`` shows F. ``foe_sts_coarse_done`` is low after reset, falls in the cycle after
``seq_foe_go`` and rises with the new word. The reset clears F, the base phase, the estimator and
all valid flags, so the first beat after reset is derotated with frequency zero from phase zero.
The delay lines of the symbols, the index and the lane phases, the arithmetic pipelines and the
output data registers have no reset. Their contents leave the unit only with a reset valid flag,
so ``foe_index``, ``foe_phase`` and ``foe_xi`` .. ``foe_yq`` are unknown until the first
``foe_valid`` after reset, and every other output is defined from the first cycle after reset.
The latency from ``eq_*`` to ``foe_*`` is 7 cycles and is part of the adaptation loop.

Verification
------------

The unit has no testbench of its own. The top-level cases ``top_foe_offset_*``,
``top_foe_log2n10``, ``top_foe_fine_shift*`` and ``top_foe_restart`` (``tests/cases/units.txt``)
compare the output beats, ``foe_phase``, ``foe_sts_freq`` and ``foe_sts_coarse_done`` in every
cycle with the reference model, run on the unit's own input bus, and read the coarse estimate from
MON_FOE at the first STATUS.FOE_DONE. The errors below were measured by those cases (``make
test``) on the DP-QPSK channel at 12 dB and DP-16QAM at 18 dB, with the estimate taken after
timing recovery and the equalizer.

.. list-table::
   :header-rows: 1

   * - Offset
     - Signal
     - N
     - Limit
     - Error
   * - 0
     - QPSK
     - 2^16
     - 10 MHz
     - -2.04 MHz
   * - +1 GHz
     - QPSK
     - 2^16
     - 10 MHz
     - +6.87 MHz
   * - -1 GHz
     - QPSK
     - 2^16
     - 10 MHz
     - -3.68 MHz
   * - +2.5 GHz
     - QPSK
     - 2^16
     - 10 MHz
     - -1.10 MHz
   * - -2.5 GHz
     - QPSK
     - 2^16
     - 10 MHz
     - +2.31 MHz
   * - +2.5 GHz
     - QPSK, 30 dB
     - 2^10
     - 10 MHz
     - +1.82 MHz
   * - +1.3 GHz
     - 16QAM
     - 2^16
     - 50 MHz
     - +11.34 MHz
   * - -2.5 GHz
     - 16QAM
     - 2^16
     - 50 MHz
     - -18.93 MHz

The 16QAM error is dominated by the self-noise of the fourth power and is left to fine tracking.
A unit testbench of the estimator, whose cases the top-level cases replace, also ran a noiseless
input (0.36 MHz at +2.5 GHz over 2^10 symbols, limit 0.5 MHz), which the top level cannot
reproduce because timing recovery and the equalizer leave residual noise ahead of the unit.

The test ``cpr_loop_p8`` closes the loop with the carrier phase unit: DP-QPSK at about 20 dB
Es/N0 with 200 kHz combined linewidth, coarse estimate over 2^12 symbols, then fine tracking at a
shift of 7. At +2 GHz and -2.5 GHz the mean frequency error after tracking was 0.006 MHz and
0.13 MHz, and the carrier phase output had no symbol error (up to the quadrant) in 57,456 symbols.
