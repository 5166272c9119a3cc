Timing recovery (sbr_tr)
========================

The timing recovery unit resamples the fixed-rate input stream at the
transmitter's symbol clock. A numerically controlled oscillator (NCO) places
two interpolants per symbol on the input time axis, a cubic Farrow
interpolator computes them, and a clock-tone detector on the interpolator
output steers the NCO through a second-order loop filter. Where differential
group delay (DGD) cancels the clock tone summed over the two polarizations,
the loop is steered by the determinant of the polarization tone matrix
instead. Each input cycle
yields P - 1, P or P + 1 whole symbols. An elastic buffer collects them and
emits beats of exactly W = P + 1 symbols, each tagged with the stream index of
its first symbol.

All arithmetic below is on integers. ``>>>`` is an arithmetic right shift
(rounding toward minus infinity), ``floor`` likewise, and ``sat(v, lo, hi)``
clamps v to the range [lo, hi].

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``tr_in_valid``
     - in
     - 1
     - input cycle holds samples; a cycle with it low is processed as zeros
   * - ``tr_in_xi``, ``tr_in_xq``, ``tr_in_yi``, ``tr_in_yq``
     - in
     - 2P x 10
     - input samples at about two per symbol, element 0 earliest
   * - ``ctl_tr_kp``
     - in
     - 4
     - proportional gain as a right shift (recommended reset value 3)
   * - ``ctl_tr_ki``
     - in
     - 4
     - integral gain as a right shift (recommended reset value 9)
   * - ``seq_tr_en``
     - in
     - 1
     - loop enable; low clears the loop filter and runs the NCO at its nominal rate
   * - ``ctl_cd_target``
     - in
     - 16
     - dispersion setting in ps/nm, sets the detector lag in campus (see Campus clock tone)
   * - ``tr_valid``
     - out
     - 1
     - one cycle per output beat
   * - ``tr_index``
     - out
     - 32
     - stream index of symbol 0 of the beat
   * - ``tr_xi``, ``tr_xq``, ``tr_yi``, ``tr_yq``
     - out
     - 2W x 10
     - sample 2m is the on-time sample of symbol m, 2m + 1 the half-symbol sample after it
   * - ``tr_tone_valid``
     - out
     - 1
     - one cycle per tone sub-block
   * - ``tr_tone_mag``
     - out
     - 16
     - clock-tone magnitude of the sub-block
   * - ``tr_sts_lock``
     - out
     - 1
     - loop lock indicator
   * - ``tr_sts_freq``
     - out
     - 24
     - loop filter integrator (frequency word)

Cycles and blocks
-----------------

Clock cycles are numbered from 0, the first cycle in which ``rst_n`` is high.
Input block c is the set of 2P samples presented in cycle c, with sample
values forced to zero when ``tr_in_valid`` is low in that cycle. The input
sample stream is ``x[2P*c + k] = block c, element k``, separately for each of
the four lanes. Samples with a negative index (before reset ended) are zero.

NCO block c is the set of interpolants computed from the samples of input
block c and its neighbours. The NCO advances exactly once per clock cycle, so
the block numbering of input, NCO and interpolator output is the same.

A loop block is ``NB = max(1, 64 / P)`` consecutive NCO blocks, about 64
symbols at every P. Loop block B holds NCO blocks ``B*NB`` to ``B*NB + NB - 1``.
A tone sub-block is 8 consecutive loop blocks (sub-block S holds loop blocks
``8S`` to ``8S + 7``), about 512 symbols. At 200 ppm the clock tone turns by
0.1 of a cycle over a sub-block.

.. list-table::
   :header-rows: 1

   * - P
     - NB (cycles per loop block)
     - cycles per tone sub-block
   * - 8
     - 8
     - 64
   * - 16
     - 4
     - 32
   * - 32
     - 2
     - 16
   * - 64
     - 1
     - 8

NCO
---

Positions are measured in input sample periods with 24 fraction bits. NCO
block c has a phase ``phase_c`` (unsigned, 26 bits, the position of the
on-time sample of its first symbol relative to sample ``2P*c``) and a spacing
word ``f_c`` (signed 16 bits). The interpolant spacing is ``1 + f_c * 2^-24``
input samples, so the symbol spacing is twice that. ``phase_0 = 0``.

Interpolant j of block c (j = 0 to 2P + 1) sits at position
``2P*c + j + a_j * 2^-24`` with

::

   a_j    = phase_c + j * f_c                  (signed, exact)
   off_j  = a_j >>> 24                         (always -1, 0, 1 or 2)
   mu_j   = (a_j mod 2^24) >> 14               (10 bits, truncated)
   base_j = j + off_j

The number of symbols ``n_c`` of block c and the next phase follow from three
candidates, all in units of 2^-24 samples:

::

   c0 = phase_c - 2^25 + 2*(P-1)*f_c
   c1 = phase_c + 2*P*f_c
   c2 = phase_c + 2^25 + 2*(P+1)*f_c

   if c0 >= 0:      n_c = P - 1, phase_(c+1) = c0
   else if c1 >= 0: n_c = P,     phase_(c+1) = c1
   else:            n_c = P + 1, phase_(c+1) = c2

Symbol m of the block is emitted when its on-time position is inside the
block (before sample ``2P*(c+1)``), so interpolants j = 0 to ``2n_c - 1`` are
valid and the others are forced to zero. The phase stays in [0, 2 + 2^-9)
and ``|f_c| <= 2^14`` keeps every offset in {-1, 0, 1, 2}, so each output lane j
chooses among four basepoints ``j - 1`` to ``j + 2`` (input samples ``j - 2``
to ``j + 4``) instead of the whole window.

The frequency word is ``f_c = u >>> 8``, where u is the loop filter output
current for block c (see Loop timing). The phase loop is one narrow add per
candidate and a sign select.

Farrow interpolator
-------------------

The interpolator is a cubic convolution kernel (Catmull-Rom, a = -1/2) in
Farrow form. For interpolant j with basepoint b, take the four samples
``s_m = x[2P*c + b + m]`` for m = -1, 0, 1, 2 of the same lane, and form the
doubled coefficients

::

   d1 = s1 - s_m1
   d2 = 2*s_m1 - 5*s0 + 4*s1 - s2
   d3 = 3*s0 - 3*s1 + s2 - s_m1

The powers of the fractional interval and the interpolant are

::

   m1 = mu_j                                   (0 to 1023)
   m2 = (m1 * m1) >> 10
   m3 = (m2 * m1) >> 10
   acc = s0 * 2^11 + d1 * m1 + d2 * m2 + d3 * m3
   y   = sat((acc + 2^10) >>> 11, -512, 511)

which is ``s0 + (d1*mu + d2*mu^2 + d3*mu^3) / 2`` with mu = m1 / 1024,
rounded half up and saturated to 10 bits. Interpolants ``2m`` and ``2m + 1``
are the on-time and half-symbol samples of symbol m of the block. The same
positions and fractions serve all four lanes.

Clock-tone detector
-------------------

The detector is the two-samples-per-symbol form of the Godard tone: its real
part is the alternating sum of the sample power and its imaginary part the
alternating sum of the lag-one correlation (the Gardner term). Both
polarizations are added. The detector sees each interpolant reduced to 8 bits,
``v = y >>> 2``. For NCO block c with interpolants ``v_j`` (zero for j >= 2n_c)
and ``v_-1``, the last valid interpolant (lane ``2n - 1``) of the previous block
(zero for block 0):

::

   r_j = vxi_j^2 + vxq_j^2 + vyi_j^2 + vyq_j^2
   q_j = vxi_j*vxi_(j+1) + vxq_j*vxq_(j+1) + vyi_j*vyi_(j+1) + vyq_j*vyq_(j+1)
   R_c = sum over j = 0 .. 2P+1 of (-1)^j * r_j
   Q_c = sum over j = -1 .. 2P of (-1)^j * q_j

The pair that straddles two blocks is included (as j = -1, with a minus
sign), so that the sum runs over the unbroken interpolant stream. Dropping it
would leave one unpaired positive term per block, which biases the tone and
doubles its noise at P = 8. The loop tone of loop block B is ``(RB, QB)``, the
sums of ``R_c`` and ``Q_c`` over its NB blocks (28-bit signed). With the tone
written as ``RB + i*QB`` its angle is ``-2*pi*tau``, where tau is the delay of
the on-time interpolants behind the symbol centres in symbols.

Tone angle and magnitude
------------------------

The loop tone is normalized and its angle taken by a CORDIC. The shift s is
the smallest value in 0 to 14 such that both ``RB >>> s`` and ``QB >>> s`` lie
in [-8192, 8191]. Then ``x = RB >>> s`` and ``y = QB >>> s``.

The CORDIC works on signed integers wide enough that nothing wraps, and keeps
a 16-bit angle z in units of 2^-16 turn, modulo 2^16. With N iterations:

::

   if x < 0:  x = -x, y = -y, z = 32768
   else:      z = 0
   for i = 0 .. N-1:
     if y >= 0:  x, y, z = x + (y >>> i), y - (x >>> i), z + A_i
     else:       x, y, z = x - (y >>> i), y + (x >>> i), z - A_i

with ``A = 8192, 4836, 2555, 1297, 651, 326, 163, 81`` (the right-hand sides
use the values before the iteration). The loop angle uses N = 6, and the sum
error ``eS`` of the loop block is z read as a signed 16-bit number. The last
iteration step (326, 0.03 rad) is well below the tone noise of a loop block
(about 650, 0.06 rad).

The tone magnitude uses the sub-block sums ``RS`` and ``QS`` (sums of RB and
QB over the 8 loop blocks of the sub-block) with N = 8,
``x = sat(RS >>> 4, -32767, 32767)`` and ``y = sat(QS >>> 4, -32767, 32767)``,
and ``tr_tone_mag = min(x_final, 65535)``. The CORDIC gain (1.6467) is not
removed. The blind dispersion scan adds these magnitudes over its dwell. The
magnitude is that of the summed tone, so it shrinks near the DGD values at
which the summed tone vanishes.

Determinant detector
--------------------

With a DGD of tau symbols between the two principal states, the summed tone
is proportional to ``cos(pi*tau)`` for every state of polarization and
vanishes at tau = 0.5, 1.5 and 2.5. The tone matrix of the two polarizations
is similar to the diagonal matrix of the tones of the two principal states, so
its determinant is their product. The determinant does not depend on DGD or
on the state of polarization, and its angle is twice the timing phase. It
repeats every half symbol, and the equalizer absorbs the half symbol on which
the loop settles.

The detector uses the same 8-bit interpolants v, the same alternating sign
``s_j = (-1)^j`` and the same straddling pair as the summed tone. With
``x_j = vxi_j + i*vxq_j``, ``y_j = vyi_j + i*vyq_j`` and conj the complex
conjugate, NCO block c yields eight real sums:

::

   RXX_c = sum over j = 0 .. 2P+1 of s_j * |x_j|^2
   RYY_c = sum over j = 0 .. 2P+1 of s_j * |y_j|^2
   RXY_c = sum over j = 0 .. 2P+1 of s_j * x_j * conj(y_j)            (complex)
   QXX_c = sum over j = -1 .. 2P of s_j * Re(x_j * conj(x_(j+1)))
   QYY_c = sum over j = -1 .. 2P of s_j * Re(y_j * conj(y_(j+1)))
   QXY_c = sum over j = -1 .. 2P of s_j * (x_j * conj(y_(j+1)) + x_(j+1) * conj(y_j))   (complex)

``RXX_c + RYY_c = R_c`` and ``QXX_c + QYY_c = Q_c``. The metro unit forms QXY as
``-x_-1 * conj(y_0) + sum over j = 0 .. 2P+1 of s_j * x_j * conj(y_(j+1) - y_(j-1))``
with ``y_(2P+2) = 0``, which is the same value with half the multipliers.

The campus build forms every part from the lagged mates of its own detector (Campus clock tone).
With ``mrx_k = mrxi_k + i*mrxq_k`` and ``mry_k``, ``mqx_k`` and ``mqy_k`` likewise, and with
``r_k = (-1)^(k+L)``:

::

   RXX_c = sum over k = 0 .. 2P+1 of r_k * Re(x_k * conj(mrx_k))
   RYY_c = sum over k = 0 .. 2P+1 of r_k * Re(y_k * conj(mry_k))
   QXX_c = sum over k = 0 .. 2P+1 of -r_k * Re(x_k * conj(mqx_k))
   QYY_c = sum over k = 0 .. 2P+1 of -r_k * Re(y_k * conj(mqy_k))
   RXY_c = sum over k = 0 .. 2P+1 of r_k * (x_k * conj(mry_k) + mrx_k * conj(y_k))     (complex)
   QXY_c = sum over k = 0 .. 2P+1 of -r_k * (x_k * conj(mqy_k) + mqx_k * conj(y_k))    (complex)

so that ``RXX_c + RYY_c`` and ``QXX_c + QYY_c`` are the campus R_c and Q_c. The cross parts
add both orders of each pair, which keeps the power and the lag matrices hermitian at every lag,
so the determinant is the product of the lagged tones of the two principal states. With cross
parts on unlagged pairs instead, their tone vanishes near 1,000 ps/nm like the summed tone, and
the determinant reduces to ``Txx * Tyy``, which vanishes with the summed tone when the principal
states lie near 45 degrees. At L = 0 the campus RXY is twice the metro RXY and the campus QXY
equals the metro QXY.

The loop block sums RXX, RYY, RXY, QXX, QYY and QXY are the sums over the NB blocks of the loop
block, each part 28-bit signed and exact.

The eight values ``V_0`` to ``V_7`` are, in this order, RXX, RYY, ``RXY.re``,
``RXY.im``, QXX, QYY, ``QXY.re >>> 1`` and ``QXY.im >>> 1``, with ``RXY.re >>> 1`` and
``RXY.im >>> 1`` in place of ``RXY.re`` and ``RXY.im`` in campus. The shift s is
the smallest value in 0 to 17 such that every ``V_k >>> s`` lies in
[-1024, 1023], and ``n_k = V_k >>> s``. The tone matrix entries are
``Txx = n_0 + i*n_4``, ``Tyy = n_1 + i*n_5``, ``Txy = RXY + i*QXY/2`` and
``Tyx = conj(RXY) + i*conj(QXY)/2``, so that

::

   a = n_2 - n_7      b = n_3 + n_6           (Txy = a + i*b)
   c = n_2 + n_7      d = n_6 - n_3           (Tyx = c + i*d)
   D_re = n_0*n_1 - n_4*n_5 - a*c + b*d
   D_im = n_0*n_5 + n_4*n_1 - a*d - b*c

D_re and D_im are exact (25-bit signed). The determinant error ``eD`` of the
loop block is the angle z of the CORDIC above with N = 6, ``x = D_re >>> 11``
and ``y = D_im >>> 11``, read as a signed 16-bit number (campus negates D first
at an odd lag, see Campus clock tone). It is in units of
2^-16 turn of the determinant, and one turn of the determinant is half a
symbol. The trace ``t = (n_0 + n_1) + i*(n_4 + n_5)`` is the summed tone in
the same scale.

The determinant of a single loop block multiplies the noise of its entries,
so at a given Es/N0 eD is noisier than eS. In runs of a bit-accurate model of
this section at P = 8 with DP-QPSK, eD alone does not hold lock at 7.3 dB, and
at 12 dB its jitter is about 0.010 symbol rms against 0.006 for the summed
tone. The determinant therefore steers the loop only where the summed tone is
lost.

Detector selection
------------------

A mode bit chooses the error that steers the loop (0 sum, 1 determinant). It
is decided once per selection window of 32 loop blocks (window K holds loop
blocks 32K to 32K + 31) from how steadily the trace and the determinant turn
from one loop block to the next. With ``|w|' = w`` for w >= 0 and ``-1 - w``
for w < 0, ``|v|_1 = |v.re|' + |v.im|'`` for a complex v, and per loop block

::

   u = (D_re >>> 13) + i*(D_im >>> 13)          (12-bit parts)
   pD = u * conj(u_prev)                         (u_prev of the previous loop block)
   pT = t * conj(t_prev)                         (t_prev likewise)

where ``u_prev`` and ``t_prev`` are zero for loop block 0, the window sums are

::

   CD = sum of pD          AD = sum of |pD|_1
   CT = sum of pT          AT = sum of |pT|_1

(exact, 32-bit signed). The coherence ``|CD|_1 / AD`` is near 1 when the
determinant turns at a steady rate and falls toward 0 for noise, and likewise
``|CT|_1 / AT`` for the trace. Taking the product with the previous loop block
makes the measure independent of a frequency error, which matters because in
sum mode the loop wanders freely while the summed tone is lost. The window
votes

::

   vote_det = (2 * |CD|_1 >= AD) and (8 * |CT|_1 < 3 * AT)
   vote_sum = (2 * |CT|_1 >= AT)

and a 2-bit counter m (0 to 3) and the mode bit are updated with every window:

::

   if vote_det:                   m = min(m + 1, 3)
   else if vote_sum or mode = 0:  m = max(m - 1, 0)
   if m = 3: mode = 1
   if m = 0: mode = 0

In sum mode every window without a determinant vote counts down, so noise
alone does not reach the determinant. In determinant mode only a coherent
trace counts down, so the mode holds through a loss of signal and returns to
the sum once the summed tone is back. The counter and the mode bit are cleared
by reset only.

The coherence figures below are medians (5th and 95th percentiles in
parentheses) over the 252 windows of four runs of the same model at P = 8,
DP-QPSK at +200 ppm, each with its own start phase and state of polarization.

.. list-table::
   :header-rows: 1

   * - Case
     - ``|CT|_1 / AT``
     - ``|CD|_1 / AD``
   * - tau = 0, 12 dB
     - 0.83 (0.78, 0.87)
     - 0.59 (0.36, 0.72)
   * - tau = 0, 7.3 dB
     - 0.72 (0.62, 0.80)
     - 0.29 (0.08, 0.52)
   * - tau = 0.5, 12 dB
     - 0.18 (0.05, 0.39)
     - 0.60 (0.39, 0.78)
   * - tau = 2.5, 12 dB
     - 0.18 (0.05, 0.39)
     - 0.60 (0.40, 0.76)
   * - noise alone
     - 0.18 (0.05, 0.40)
     - 0.22 (0.05, 0.46)

With tau = 0.5 or 2.5 at 12 dB, +200 and -200 ppm and four start phases and
states of polarization each (16 runs per P), the same model locks after
12,104 to 24,392 symbols at P = 8 with a jitter of 0.008 to 0.011 symbol rms,
and after 16,192 to 63,936 symbols at P = 64 with 0.012 to 0.017. At P = 64 the
lock bit fell once after its first rise in 3 of the 16 runs, in determinant
mode, before the loop settled. These runs were made on a model without the half-turn limit of X
and without the lock rule of P = 64 (see Loop filter and Lock indicator), and they have not been
repeated with them.

The mode and the errors travel separately. The loop CORDIC takes, in every
cycle, the sum tone when the mode bit is 0 and the determinant when it is 1,
and the loop filter sees the mode along with the resulting error. The
determinant of loop block B reaches the CORDIC three cycles after its sum tone
(see Loop timing), so at a switch the errors of up to three loop blocks are
used twice or not at all. The mode bit decided with the window whose last NCO
block is ``c_end`` applies to every first step from cycle ``c_end + T + 7`` on.

Loop filter
-----------

The loop filter keeps an unwrapped phase error X (signed, 2^-16 turn, range
[-32768, 32768]), an integrator I and an output u (both signed 24-bit in units
of 2^-32 input sample per interpolant), the lock bit and the error sum A of the
lock indicator. All except A are 0 after reset. It runs once per loop block, in
two steps.

The first step takes the phase error e of the loop block (eS in sum mode,
eD in determinant mode) and records the mode:

::

   if lock:  X = e
   else:     X = sat(X + d, -32768, 32768),  d = (e - X) mod 2^16 read as signed 16-bit

While the loop is not locked, X follows the tone across the wrap at half a turn
and then holds at the limit until the error comes back to the same sign. A
frequency offset during pull-in therefore drives the integrator steadily
instead of through a sawtooth. Without it, a start half a symbol off at P = 64
can make the loop run away to a false frequency. Once locked, X is the wrapped
error and a noise burst cannot move the timing by a whole symbol.

X is limited to half a turn because the integrator ramps in proportion to X
and the loop only sees the result one loop delay later. With a limit of one
turn, a single noisy error near half a turn followed by a small one adds a
whole turn to X. With that limit at P = 64 the integrator ran 60 to 70 ppm
past the offset within the loop delay, the loop slipped a symbol, and the lock
bit rose as the phase passed zero and fell again while the integrator came
back. With the limit of half a turn such an outlier moves X to the limit for
a loop block or two at most. The lock indicator is updated in the same step
(see Lock indicator).

The second step, one cycle later, is the proportional-integral update with
the gain shifts kp_s and ki_s chosen in the cycle of the first step:

::

   g   = X * 256      (sum mode of the first step)
   g   = X * 128      (determinant mode of the first step)
   inc = g >>> ki_s
   prp = g >>> kp_s
   u   = sat(I + inc + prp, -2^22, 2^22 - 1)
   I   = sat(I + inc,       -2^22, 2^22 - 1)

Both right-hand sides use the integrator before the update. eD counts the
timing phase twice, so its gain is halved to keep the loop bandwidth. X, the
unwrapping and the lock indicator work on e as it comes, so in determinant mode
they see the phase of the determinant. In any cycle in
which ``seq_tr_en`` is low, X, I, u and the lock bit are set to zero and A to
262,144 (B, C and H as given under Lock indicator), and a step falling in that cycle is dropped (a dropped first step
also drops its second step). The NCO then runs at the nominal spacing.
``tr_sts_freq`` is I. At lock ``-I * 2^-32`` is the offset of the symbol clock
from the nominal rate of two input samples per symbol (positive when the input
carries more than P symbols per cycle), so +200 ppm reads about -859,000.

The loop pulls in with wider acquisition gains and tracks with the programmed
ones. The choice is made from the lock bit as it was before the first step of
the same loop block and from ``ctl_tr_kp`` and ``ctl_tr_ki`` in the cycle of
the first step:

::

   if P <= 32 and not lock:  kp_s = max(ctl_tr_kp - 1, 0),  ki_s = max(ctl_tr_ki - 2, 0)
   else:                     kp_s = ctl_tr_kp,              ki_s = ctl_tr_ki

The acquisition gains double the loop bandwidth and keep the damping. Reset
and ``seq_tr_en`` low clear the lock bit, so every pull-in starts with the
acquisition gains. The loop block whose error sets the lock bit is still
updated with them, and the tracking gains apply from the next loop block on.
If the lock bit falls, the acquisition gains return from the next loop block,
so a relock also runs wide. At P = 64 the gains never change, because the loop
delay of 17 loop blocks leaves no phase margin for the wider loop (see the
stability figures below).

The recommended gains are ``ctl_tr_kp = 3`` and ``ctl_tr_ki = 9``, a
proportional gain of 2^5 and an integral gain of 2^-1 in units of 2^-32 per
2^-16 turn per loop block (damping about 0.7). During acquisition at P up to
32 they become kp = 2 and ki = 7.

Pull-in is measured by ``make tr-pullin-sweep`` on the ``Tr`` class of the reference model, driven
by the source of the unit tests: root-raised-cosine DP-QPSK (roll-off 0.2), an 8-bit ADC at a lane
rms of 32 codes and an Es/N0 of 7.3 dB per polarization. Each of the 120 seed indices of
``tests/cases/tr_pullin_seeds.txt`` runs the twelve cases of the last phase of ``tr_p64`` (offsets of
+200, -200 and 0 ppm, start phases of 0, 1/4, 1/2 and 3/4 symbol) with the same noise seeds, so
indices 0 to 8 are the runs of ``make test-tr-p64-long``. Lock is counted in symbols from reset to
the rise of ``tr_sts_lock``, and every run is held for 2^16 symbols after it. The sweep fails on a
run that loses lock or does not lock within 2^15 symbols. ``TR_PULLIN_P`` selects another P, and
``JOBS`` the number of worker processes.

.. list-table::
   :header-rows: 1

   * - P
     - runs
     - median lock
     - 90th percentile
     - 99th percentile
     - slowest
     - runs over 2^14 symbols
     - runs that lost lock
   * - 8
     - 1,440
     - 4,024
     - 5,944
     - 8,760
     - 13,688
     - 0
     - 0
   * - 64
     - 1,440
     - 9,280
     - 11,712
     - 15,936
     - 26,496
     - 10
     - 0

The sweep passes at both P. No run loses lock after the rise, which the frequency condition of the
lock indicator holds back until the loop has settled (see Lock indicator). Without that condition
the same sweep gave medians of 3,960 and 9,152 symbols, slowest runs of 10,936 and 19,456, and 6
runs over 2^14 at P = 64, with two losses of lock at P = 8 and three at P = 64. The slow runs
start a quarter, half or 3/4 symbol off at +-200 ppm, where the tone sits near the unstable point
of the detector and noise decides the direction of the first slip. At P = 64 the loop runs on the
tracking gains throughout, and 10 of the 1,440 runs (0.7 %) exceed the 2^14 symbols of the
acquisition budget, the slowest (seed index 65, +200 ppm, start 1/2) with 26,496. Seed indices 0
to 8, the runs of ``make test-tr-p64-long``, lock within 16,128 symbols. Seed index 65 locked
after 11,264 symbols without the frequency condition. A held rise leaves the loop unlocked, and so
unwrapping X, where a locked loop would have settled. In a trial with a drift limit of 70,000,
seed index 48 (+200 ppm, start 3/4) was held back at 10,200 symbols with the integrator 18 ppm
off, slipped again while unlocked and locked after 32,256 symbols. Faster pull-in at P = 64 needs a
shorter loop delay or a loop that compensates for it. With the frequency condition in place, a rise
after the first small A at P = 64 instead of the fourth gave a median of 9,024 and still 10 runs
over 2^14, and ki_s = ctl_tr_ki + 1 until lock at P = 64 (the integral gain halved during pull-in)
gave a median of 13,312 and 150 runs over 2^14, so neither is used. A predictor that subtracts
the phase steps of the last 16 loop blocks from the error, tried in a copy of the timing model
with the acquisition gains at P = 64, did not lower the number of slow runs, because the
integrator then overshoots by about 50% after a start off by a quarter symbol or more.

kp = 2 (ki = 9) pulls in faster at P = 8 but drops lock at P = 64, where the
loop delay is 17 loop blocks, and raises the jitter at 7.3 dB. ki = 10 and
ki = 8 (kp = 3) are slower in the worst case at 7.3 dB.

Per loop block the proportional path moves the sampling phase by
``2^-(kp+2)`` of the error and the integral path adds ``2^-(ki+2)`` of it to
the phase step. With the recommended gains the open loop crosses unity gain
at 0.035 rad per loop block. The loop delay of D loop blocks costs D times
that in phase. The phase margin is 63 degrees at P = 8 (D = 2) and 33 degrees
at P = 64 (D = 17), with gain margins of 30 dB and 8.4 dB. kp = 2 leaves
23 degrees and 3.1 dB at P = 64. Without the third sum level (D = 16) the
margin at P = 64 would be 35 degrees and the tracking jitter at 7.3 dB 0.0156
instead of 0.0160 symbol rms (mean of 72 model runs).

Lock indicator
--------------

The lock indicator compares a running mean of the error magnitude with two
fixed thresholds. Each first step forms the magnitude

::

   m = e           if e >= 0
   m = -1 - e      if e < 0           (0 to 32767)
   A = A - floor(A / 16) + m          (unsigned, 19 bits)

so that A is about 16 times the mean of ``|e|`` over the last 16 loop blocks
(1,024 symbols). A never exceeds 2^19 - 1 and is 262,144 after reset and while
``seq_tr_en`` is low, which is 16 times the mean magnitude of an error spread
evenly over the turn. At P up to 32 ``tr_sts_lock`` falls with the error whose new A is
196,608 or more (a mean of 12,288, 0.1875 turn), and it rises with the error whose
new A is below 98,304 (a mean of 6,144, 0.094 turn) while the loop is steady (see below). At P = 64
it falls with the error whose new A is 229,376 or more (a mean of 14,336, 0.219 turn), and it
rises with the fourth error in a row whose new A is below 98,304, again only while the loop is
steady. The count of such errors is cleared by reset, by ``seq_tr_en`` low and by every error whose
new A is 98,304 or more, and it keeps counting while the lock bit is set.
Otherwise the lock bit keeps its value. The step uses the lock bit from before
the error for the choice of X.

The frequency condition is kept by the second step. It updates two leaky sums B and C of the
phase error X (as the first step of the same loop block left it) and a count H of second steps
since X was last at its limit:

::

   x = X                         (sum mode of the first step)
   x = X >>> 1                   (determinant mode of the first step)
   C = C - floor(C / 16) + floor(B / 16)
   B = B - floor(B / 16) + x
   H = 0                         if X = 32768 or X = -32768
   H = min(H + 1, 48)            otherwise

C takes B from before the same step. B and C are signed 21-bit and H is 6 bits. After reset and
in every cycle with ``seq_tr_en`` low, B and C are 0 and H is 48, because the NCO word has not
stepped before the first second step. The loop is steady when
``-98,304 < B - C < 98,304`` and H = 48. A first step sees B, C and H as they were before any second
step of the same cycle, which matters at P = 64, where the second step of one loop block and the
first step of the next share a cycle. The frequency condition only holds back the rise. The fall
depends on A alone.

B is 16 times a mean of x over about 16 loop blocks, and C is the same mean taken about 16 loop
blocks earlier, so a phase error that drifts by s per loop block gives ``B - C`` of about 256 * s.
The limit is therefore a drift of 384 (2^-16 turn) per loop block, a frequency error of about
92 ppm, because 1 ppm moves the phase by 4.2 per loop block. In determinant mode x is halved
for the same reason as the loop gain. Over the 1,440 runs of ``make tr-pullin-sweep`` at P = 64,
counted from 2^13 symbols after the rise to the end of the hold, the largest magnitude of ``B - C``
was 77,086 (76,183 at P = 8), so the condition does not hold back a settled loop. The sweep prints
this figure for each P.

H covers a slip. While X is held at its limit the proportional path keeps u 2^20 (about 244 ppm)
away from I. When X leaves the limit, u steps back by up to that much, but the errors of the next
loop delay still show the timing under the old u, which drifted slowly. A and ``B - C`` can then
both be small while the integrator is more than 100 ppm from the offset. The 48 loop blocks cover
the loop delay at P = 64 (17 loop blocks) and twice the length of the means. The same value is
used at every P.

The thresholds follow from the tone phase error of a loop block, measured with
the reference model on DP-QPSK with the loop locked (and with noise alone for
the unlocked case):

.. list-table::
   :header-rows: 1

   * - Es/N0 (dB)
     - rms of e
     - mean of ``|e|``
     - A / 16, mean
     - A / 16, standard deviation
     - A / 16, extremes seen
   * - 7.3
     - 5,720
     - 3,740
     - 3,616
     - 703
     - highest 6,728
   * - 5
     - 8,330
     - 5,540
     - 5,357
     - 1,038
     - highest 9,225
   * - noise alone
     - 19,300
     - 16,380
     - 16,385
     - 1,907
     - lowest 9,333

The error statistics at P = 8 and P = 64 agree within 2%, and the A columns
are for P = 8. A rule that counts consecutive small errors would rarely fire at
7.3 dB, where only 69% of the errors are inside 1/16 turn.

Without the frequency condition the lock bit could rise before the integrator had settled,
because a phase that passes zero slowly also gives small errors for a while, and the integrator
hardly moves while the errors are small. ``make tr-pullin-sweep`` then found five runs that lost
lock after the rise. In each, the phase passed zero while the integrator was far from the offset,
A stayed below 98,304 long enough for the rise, and the overshoot or slip that followed raised A to
the fall threshold:

.. list-table::
   :header-rows: 1

   * - P
     - seed index
     - offset (ppm)
     - start (symbol)
     - lock (symbols)
     - integrator at lock (ppm)
     - cycles without lock after it
   * - 8
     - 56
     - 0
     - 1/2
     - 2,808
     - +139.8
     - 320
   * - 8
     - 73
     - 0
     - 1/2
     - 3,000
     - -128.5
     - 232
   * - 64
     - 85
     - -200
     - 1/4
     - 3,456
     - -63.6
     - 81
   * - 64
     - 96
     - -200
     - 1/4
     - 3,520
     - -50.9
     - 80
   * - 64
     - 105
     - +200
     - 1/2
     - 11,584
     - +271.8
     - 65

The two runs at P = 8 drifted at 120 to 140 ppm through zero and are held back by ``B - C``. In the
three runs at P = 64, X had been at its limit until 18 to 22 loop blocks before the rise, and the
errors of those blocks still showed the slow drift under the proportional step. In trials of the
model at P = 64, ``B - C`` alone (with limits of 50,000 and 70,000) let all three rise early and lose
lock, as well as a fourth run (seed index 48, +200 ppm, start 3/4), while H alone removed every loss
of lock there. A bound on the change of the integrator over a window cannot separate these cases, because
in seed index 85 the integrator moved by 6 ppm over the 16 loop blocks before the rise, no more
than it wanders in tracking.

At P = 64 the lock bit rises with the fourth error in a row whose new A is below 98,304, which
filters a dip of up to three loop blocks and delays the first lock by three loop blocks (192
symbols) in an ordinary pull-in. Its fall threshold is higher than at P up to 32, so that the
overshoot after a mild early rise does not clear it. In a sweep that drew the source samples of a
block in another order than the testbench, one run (0 ppm, start 3/4) rose with the integrator
61 ppm off and A then peaked at 198,825 while the loop settled without a slip, and it lost lock
with the threshold of 196,608. Noise alone, whose A averages 262,144, still clears the lock bit
within about 30 loop blocks. A rise after eight errors in a row instead delayed a run of
``make test-tr-p64-long`` (-200 ppm, start 1/4, seed index 2) from 14,720 to 16,896 symbols, past
2^14, so the rule takes four errors.

Loop timing
-----------

The detector adds its products in a tree of registered levels. Level 1 adds
groups of 8 products and level 2 groups of 8 level-1 sums. At P = 64 (in
general for P above 32) a third level adds groups of 3 level-2 sums, so that
the final stage, which adds the remaining sums to the loop block accumulator,
holds at most 6 operands at every P. The third level adds one cycle to the
loop. The first-step offset T is 15 cycles for P up to 32 and 16 cycles at
P = 64. T applies to the sum error. The determinant error of the same loop
block reaches the loop filter three cycles later, in cycle ``c_end + T + 3``,
because the normalization, the products and their sum take a register stage
each. In determinant mode the loop delay is therefore three cycles longer than
in the table below.

For loop block B with last NCO block ``c_end = B*NB + NB - 1``, the first step
runs in cycle ``c_end + T`` and the second in cycle ``c_end + T + 1``.
``seq_tr_en`` is sampled in both cycles. ``ctl_tr_kp`` and ``ctl_tr_ki`` are
registered inside the unit, so the second step uses the values present in the
cycle of the first step. The value of u after the loop filter activity of
cycle t (update, clear or hold) is the one used by NCO block t, both for
``f_t`` and for the step to ``phase_(t+1)``.

The loop delay is therefore T + 1 cycles from the last NCO block of a loop
block to the first NCO block that uses its update. Counted from the detector
input, the interpolants of block ``c_end`` enter the detector in cycle
``c_end + 7``, the NCO loads the new word in cycle ``c_end + T + 2`` and places
block ``c_end + T + 1`` with it in cycle ``c_end + T + 3``, whose interpolants
reach the detector in cycle ``c_end + T + 8``.

.. list-table::
   :header-rows: 1

   * - P
     - T (cycles)
     - loop delay (cycles)
     - loop delay (symbols)
     - loop delay (loop blocks)
   * - 8
     - 15
     - 16
     - 128
     - 2
   * - 16
     - 15
     - 16
     - 256
     - 4
   * - 32
     - 15
     - 16
     - 512
     - 8
   * - 64
     - 16
     - 17
     - 1,088
     - 17

A tone magnitude for sub-block S is output with ``tr_tone_valid`` high in
cycle ``c_last + T + 3``, where ``c_last`` is the last NCO block of the
sub-block.

``tr_sts_lock`` shows the lock bit of the first step from cycle
``c_end + T + 1``, and ``tr_sts_freq`` shows the integrator of the second step
from cycle ``c_end + T + 2``. A clear in cycle t shows on both from cycle
t + 1.

Elastic buffer
--------------

The elastic buffer is a register array of 2W - 1 symbol entries (17 at P = 8,
129 at P = 64), each holding the two interpolants of all four lanes (80 bits).
Its fill F is 0 after reset. NCO block c reaches the buffer in cycle c + 8:

::

   emit = (F >= W)
   if emit:  output entries 0 .. W-1 as a beat, move entries W .. 2W-2 down by W, F = F - W
   append the n_c symbols of block c at entries F .. F + n_c - 1, F = F + n_c

A beat decided for block c appears on ``tr_*`` with ``tr_valid`` high in cycle
c + 9. ``tr_index`` is 0 for the first beat after reset and grows by W per
beat, modulo 2^32. Symbol i after reset (counting every emitted symbol of
NCO blocks 0, 1, 2 and so on in order) is lane ``i - tr_index`` of the beat
that carries it.

Before an append F is at most 2W - 1 without an output (F was below W and
n_c <= W) and at most F itself with one, so the fill never exceeds 2W - 1 and
the appended symbols always fit. A beat is output only with W symbols
present, so the buffer never underflows. The write position is the
post-output fill, so each output lane reads a fixed entry and only the write
side needs a shifter, one barrel shift of the block's W symbol slots by F.
Because P - 1 to P + 1 symbols arrive per cycle and W leave per beat, the
beat rate is between (P - 1)/W and 1 per cycle.

Latency and pipeline
--------------------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Block c state
   * - c
     - input block c at the ports
   * - c + 2
     - NCO phase register holds phase_c
   * - c + 7
     - interpolants of block c registered (detector input)
   * - c + 8
     - elastic buffer write of block c
   * - c + 9
     - earliest beat holding symbols of block c
   * - c_end + T
     - loop filter first step (phase error of the loop block ending with block c_end)
   * - c_end + T + 1
     - loop filter second step, u used by NCO block c_end + T + 1

Reset
-----

``rst_n`` clears the NCO phase, the loop filter, the lock bit and its count, the detector
mode and its counter, the tone accumulators, the elastic buffer fill, the pipeline valid flags and the index
counter, clears B and C, and sets A to 262,144 and H to 48. Beats restart at index 0 with the samples of input block 0 (the first
cycle after reset). The first beat is output in cycle 11, because the buffer
holds W symbols only after blocks 0 and 1. The inputs are taken in every cycle
from cycle 0 on, and the NCO advances in every cycle whether or not
``tr_in_valid`` is high.

The input sample registers behind the first stage, the elastic buffer
entries and the beat data register have no reset. The first input stage is
reset to zero and the later ones are filled from it before block 0 needs
them, so block -1 reads as zeros as stated above. A buffer entry is read only
after a symbol has been written to it. ``tr_xi`` to ``tr_yq`` are unknown until
the first beat (cycle 11) and then hold the last beat between beats. Every
other output is defined from cycle 0.

Verification
------------

The unit tests drive root-raised-cosine QPSK (roll-off 0.2, both
polarizations, about 24 dB SNR per sample) sampled at two samples per symbol
with a sampling offset, and compare in every cycle ``tr_valid``, every beat
(index and all samples), ``tr_tone_valid`` and ``tr_tone_mag``,
``tr_sts_lock`` and ``tr_sts_freq`` against the ``Tr`` class of the reference
model, stepped through DPI-C. Each test runs twelve phases, and every phase except the second starts
with a reset in mid-traffic. The first five are +200 ppm, the loop held by
``seq_tr_en`` for 100 cycles and released, -200 ppm, 0 ppm with kp = 2 and
ki = 8 followed by 2% of input cycles with ``tr_in_valid`` low, and +150 ppm
with a second reset during pull-in. Three more phases run at the DP-QPSK
operating point (Es/N0 of 7.3 dB per polarization, 8-bit ADC codes at a lane
rms of 32 codes) at 0, +200 and -200 ppm. Each of these eight phases must reach
lock within 2^14 symbols and keep it, read the offset from ``tr_sts_freq`` within 25 ppm, show P + 1 blocks at a positive
offset and P - 1 blocks at a negative one, and show no block of the opposite
kind while locked. At +-200 ppm and 7.3 dB the offset read at the rise of the
lock bit must be within 40 ppm. The ninth phase feeds noise alone (Es/N0 of
-60 dB) for 2^15 symbols, and the lock bit must stay low. The tenth phase runs
2^16 symbols at 7.3 dB at +200, -200 and 0 ppm. It must hold lock and reports
the rms jitter of the on-time instant about its mean over the second half of
each run, computed from the NCO phase of the model, which matches the design in
every cycle. The eleventh phase locks at +100 ppm and about 24 dB SNR per
sample, replaces the signal by noise alone until the lock bit falls, restores
the signal without a reset and must lock again within 2^14 symbols and keep
lock for 2^12 symbols, so that the return to the acquisition gains is
compared with the model. A last phase resets
the unit 24 times at 7.3 dB, for start phases of 0, 1/4, 1/2 and 3/4 symbol,
offsets of +200, -200 and 0 ppm and two noise seeds. Every run must lock
within 2^14 symbols and keep lock for the following 2^12 symbols, and the
slowest lock is reported. The option ``+pullin_seeds=<n>`` runs n noise seeds
(12n resets) instead. ``make test-tr-p64-long`` runs ``tr_p64`` with nine seeds
(108 resets). It is not part of ``make test``, because its simulation takes
about 12 minutes on the shared machine against 8 minutes for the CI run.

The unit tests carry no DGD, and the detector stays in sum mode in every
phase. Determinant mode is exercised at the top level, where
``top_dgd_0p5`` and ``top_dgd_2p5`` lock only through it. In campus, ``top_campus_cd_dgd_m1000``,
``top_campus_cd_dgd_p1000`` and their variants with other seeds (``make test-campus``) add
2.5 symbols of DGD with a random state of polarization to DP-QPSK at 12 dB and +-1,000 ps/nm
(L = 15), and require the closed-loop model to have steered timing by the determinant. Timing
locked on the determinant in all seven runs (seeds 28 to 32). On RTL without the skew rules of
frame sync and the sequencer for campus, four of them acquired with every LLR beat equal to the
model and three stopped in frame sync after CMA. With those rules and the campus dispersion start
and rebuild all seven acquire (see the verification document, Campus results).

The bound checker ``sbr_tr_chk`` asserts that every block holds P - 1 to
P + 1 symbols, that every NCO symbol reaches the elastic buffer, that the fill
equals the symbols written less those emitted, that the buffer neither
overflows nor underflows, that a beat follows every output decision, that
``tr_index`` advances by exactly W per beat, that the lock bit rises only with A
below 98,304 and falls only with A of 196,608 or more (229,376 at P = 64), that A is 262,144
with the lock bit low after a cycle with ``seq_tr_en`` low, and that the loop
filter uses ``ctl_tr_kp`` and ``ctl_tr_ki`` unchanged while the lock bit is set.

The rows of ``tr_p8`` and ``tr_p64`` are from runs with the frequency condition of the lock
indicator (``bash dv/scripts/run_unit.sh tr_p8``, ``tr_p64``). It delayed the rise at 7.3 dB and
+200 ppm at P = 8 (from 3,256 to 5,560 symbols) and at -200 ppm at P = 64 (from 9,536 to 11,328),
and the first phase at P = 64 (from 7,296 to 8,448). The row of ``tr_p16`` is from RTL without
the condition and has not been repeated with it.

.. list-table::
   :header-rows: 1

   * - Test
     - P
     - lock (symbols) at +200, +200 after hold, -200, 0, +150 ppm
     - lock (symbols) at 7.3 dB, 0, +200, -200 ppm
     - jitter (symbol rms) at 7.3 dB, +200, -200, 0 ppm
     - slowest of the 24 pull-ins (symbols)
     - Result
   * - ``tr_p8``
     - 8
     - 3,064 / 3,472 / 4,664 / 1,848 / 2,808
     - 3,704 / 5,560 / 5,880
     - 0.0097 / 0.0120 / 0.0076
     - 6,392
     - passes
   * - ``tr_p16``
     - 16
     - 3,184 / 2,912 / 5,232 / 2,288 / 3,568
     - 3,696 / 3,440 / 3,440
     - 0.0104 / 0.0104 / 0.0079
     - 7,984
     - passes
   * - ``tr_p64``
     - 64
     - 8,448 / 7,488 / 8,896 / 8,704 / 8,896
     - 9,728 / 9,664 / 11,328
     - 0.0178 / 0.0159 / 0.0119
     - 11,776
     - passes

``tr_p64`` builds the same testbench without C++ optimization, which keeps
its build to about three minutes. Its 0 ppm phase uses kp = 2, which is close
to the stability limit at P = 64.

``make test-tr-p64-long`` passes with the frequency condition of the lock indicator. Its 108
resets lock after a median of 9,344 symbols (slowest 16,128, against 9,280 and 16,000 without the
condition), none over 2^14 symbols and none with a loss of lock, the same as seed indices 0 to 8 of
``make tr-pullin-sweep``. The slowest run is 256 symbols inside the limit, so the acquisition
margin at P = 64 is small. Over all its seeds the sweep gives 0.7 %
of runs over 2^14 symbols and no loss of lock (Loop filter).

``tr_campus_p8`` builds the campus unit at P = 8 and drives it with framed DP-QPSK from the
top-level channel model (roll-off 0.2, 8-bit ADC at a lane rms of 32 codes) with dispersion and
a clock offset. Each case starts with a reset while ``seq_tr_en`` is low and ``ctl_cd_target``
holds the channel dispersion, and releases the loop four cycles later. The ``Tr`` class of the
reference model in its campus form runs in step with the unit, and every beat, tone, lock bit
and frequency word is compared with it in every cycle. The final sum of the detector tree
(``R_c`` and ``Q_c`` of each block before the turn, three cycles after the detector input) is
compared in block order with the sums of the class, and D_re and D_im of every loop block (before
the negation at an odd lag) in loop block order with the determinant of the class. Each case must lock within 2^14 symbols, keep lock for 2^12 more
symbols and read the offset from ``tr_sts_freq`` within 25 ppm, with the block kinds checked as
in ``tr_p8``. A further phase writes 0 to ``ctl_cd_target`` while the loop runs at 15, checks
that the lag stays and lock holds, and that the lag is 0 four cycles after ``seq_tr_en`` falls.
The last phase runs -1,000 ps/nm with the lag 0 and only reports the tone. The tone column is the
mean of ``tr_tone_mag`` while locked, and over the whole run in the last row.

.. list-table::
   :header-rows: 1

   * - Dispersion (ps/nm)
     - Offset (ppm)
     - Es/N0 (dB)
     - L
     - Lock (symbols)
     - Offset read (ppm)
     - Tone
   * - 0
     - +200
     - 12
     - 0
     - 3,888
     - 199.7
     - 40,166
   * - +500
     - -200
     - 12
     - 8
     - 3,504
     - -194.3
     - 38,264
   * - -500
     - +100
     - 12
     - 8
     - 2,672
     - 94.9
     - 41,506
   * - +1,000
     - +200
     - 12
     - 15
     - 3,952
     - 197.9
     - 41,648
   * - -1,000
     - -200
     - 12
     - 15
     - 3,568
     - -194.2
     - 44,445
   * - +1,000
     - 0
     - 7.3
     - 15
     - 1,904
     - 8.0
     - 44,625
   * - -1,000
     - +200
     - 7.3
     - 15
     - 5,104
     - 206.0
     - 35,570
   * - -1,000
     - -200
     - 12
     - 0
     - no lock in 2^14 symbols
     -
     - 5,547

The test passes. It compares 8,146 beats, the detector sums of 9,157 blocks and the determinants
of 1,139 loop blocks, and the class formed 3,045 blocks at L = 0, 1,784 at L = 8 and 4,352 at
L = 15. It runs one seed per case, so the lock times are single runs and not a distribution.
``tr_campus_p16`` runs the same testbench at P = 16. It passes, compares 4,324 beats, the sums of
4,589 blocks and the determinants of 1,137 loop blocks, and locks after 2,016 to 5,216 symbols
with the offset read within 11.7 ppm. The
campus detector at P = 64 has been linted but not simulated at unit level.

Campus clock tone
-----------------

Campus has no bulk dispersion compensator in front of the detector. Dispersion turns the phase of
the band-edge products across the excess band, and with a roll-off of 0.2 the tone of the detector
above vanishes near 992 ps/nm, inside the campus range of +-1,000 ps/nm. The campus build
(``VARIANT`` = 1) therefore pairs each detector sample with one L half-symbol samples earlier,
where L matches the group-delay difference of the two band edges one symbol rate apart. The metro
build uses the detector above unchanged and ignores ``ctl_cd_target``.

Lag
~~~

The lag is taken from the dispersion setting D (``ctl_cd_target``, two's complement, ps/nm):

::

   a   = |D|                                   (0 to 32768)
   L   = min((a * 62 + 2048) >> 12, 15)        (0 to 15)

which is ``round(0.01512 * |D|)`` with the constant 62 / 4096. L is 0 up to 33 ps/nm, 8 at 500 ps/nm
and 15 from 958 ps/nm on. The sign of D is not used. A lag of L restores the upper band-edge
products for one sign of dispersion and the lower ones for the other, and the detector takes the
real part of the products, which contains both.

The unit registers ``a`` in every cycle, and the lag register is loaded from the registered value,
so the L loaded in cycle t is the one of ``ctl_cd_target`` in cycle t - 1. Both registers are 0
after reset. The lag register loads L in every cycle in which ``seq_tr_en`` is low and holds while
``seq_tr_en`` is high. A value loaded in cycle t is used from cycle t + 1. A new dispersion setting
therefore takes effect at the next acquisition, because a lag change turns the tone and would slip
a locked loop.

Detector
~~~~~~~~

Let u be the stream of detector samples ``v = y >>> 2`` in the order the NCO emits them, only the
2n_c valid interpolants of every block, with u zero before block 0. For NCO block c, lane k
(k = 0 to 2P + 1) holds ``v_k`` (zero for k >= 2n_c), and ``u_(k-m)`` is the stream sample m
positions before lane k, which lies in an earlier block when m > k (``u_(k+1)`` is lane k + 1).
With ``<a, b> = a_xi*b_xi + a_xq*b_xq + a_yi*b_yi + a_yq*b_yq`` and L the lag register in the
cycle in which the interpolants of block c are the detector input (cycle c + 7), each lane is
paired with two mates:

::

   L = 0:   mr_k = u_k                      mq_k = u_(k-1)
   L > 0:   mr_k = u_(k-L) - u_(k-L-2)      mq_k = u_(k-L-1) - u_(k-L+1)

   R_c = sum over k = 0 .. 2P+1 of (-1)^(k+L)   * <v_k, mr_k>
   Q_c = sum over k = 0 .. 2P+1 of (-1)^(k+L+1) * <v_k, mq_k>

The mates are differences of 8-bit samples (9 bits) and never exceed that width. Every block
holds an even number of samples, so the sign follows the stream position of each pair. For
L = 0 the sums are exactly R_c and Q_c of the detector above, with the pair across the block
boundary as the k = 0 term of Q_c.

The lagged tone refers to the middle of each sample pair, so its phase is turned by L quarter
turns of the symbol-rate tone against the unlagged tone. The loop therefore takes the sums of
block c turned back by ``rho = L mod 4`` quarter turns, with the same L as the sums:

.. list-table::
   :header-rows: 1

   * - rho
     - R'_c
     - Q'_c
   * - 0
     - R_c
     - Q_c
   * - 1
     - -Q_c
     - R_c
   * - 2
     - -R_c
     - -Q_c
   * - 3
     - Q_c
     - -R_c

Loop tone, sub-block sums, normalization, angle, magnitude, lock indicator and loop timing
follow from R'_c and Q'_c as in metro, and T and the loop delay are the same as in metro. The
turn leaves the magnitude of each block's tone unchanged, so a sub-block at a single lag gives
the same tone magnitude as without it. The turn is a swap of the two final sums and the sign of
the loop block accumulator add, so it adds no cycle.

Each lagged tone of the polarization tone matrix is turned by rho quarter turns as well, so the
determinant is turned by rho half turns. When the lag register used for the last NCO block of the
loop block is odd, the determinant is negated before its angle is taken, with
``x = (-D_re) >>> 11`` and ``y = (-D_im) >>> 11`` in the CORDIC of the determinant error. The
parts of the matrix, D_re and D_im themselves, the trace and the turn tests of the mode vote
(u, pD and pT) are not changed, because a constant turn cancels in the product of a value with
its predecessor. The negation lies between the determinant register and the CORDIC and adds no
cycle.

For L > 0 each sum joins two lags half a symbol apart, whose tones are in opposite phase. The
lagged tone carries only one band-edge term and has half the size of the tone without
dispersion, and the second lag restores the size and lowers the phase error of a loop block by
about 3 dB. A mate difference is formed ahead of the multiplier, so the detector keeps one
multiplier per product.

A delay line holds the 17 latest stream samples of each of the four lanes (8 bits each, 544
flip-flops). It is zero after reset and advances once per NCO block by the 2n_c samples of the
block. At P = 8 a block of 14 samples keeps the three latest samples of the block before in the
line. The samples ``u_(j-L)`` for j = -2 to 2P + 2 are taken from the line and the block lanes
through one barrel shift by L, and the mates of every lane are differences of two of them. The
shift, the difference and the products fit in the product stage, so no cycle is added. The
cross parts of the determinant take 16 products per lane from the same mates, eight for RXY and
eight for QXY. Each is registered on its own and enters the determinant sum tree as one term,
because an add behind the shift, the difference and the multiply does not fit the stage. At
P = 64 these are 2,080 products and 35,360 flip-flops.

With the turn, the lock point lies at the unlagged reference at every lag, and the dispersion
start of the campus equalizer relies on it. The loop gains and the lock thresholds are the same
as in metro.
