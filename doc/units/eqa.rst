Equalizer adaptation (sbr_eqa)
==============================

The adaptation unit computes the equalizer taps by stochastic gradient descent on one error
per 8 symbols. It keeps the equalizer input of every symbol whose index is a multiple of 8
(the error symbols) until that symbol's error is known, multiplies the conjugated error by
the stored input samples, sums the products of all error symbols of one beat (a block) and
moves the taps by the sum scaled by a power of two set by the step size. Three error rules are available: the constant
modulus algorithm (CMA) and the radius-directed equalizer (RDE), both computed from the
equalizer output alone, and decision-directed LMS (DD), which uses the decisions that the
carrier-phase unit rotates back into the equalizer output frame. Every block that is used
produces a complete new tap set, which is sent to the equalizer with a one-cycle load pulse.
DD compares the decisions with the equalizer output scaled by a gain that the unit derives
from its own error power, so that the taps converge to an output without the gain bias of the
least-squares solution and the fixed decision levels of the later units fit it.

The unit keeps a snapshot of the last good tap set and restores it when the error power
shows divergence, and it re-initializes the Y filters orthogonal to the X filters when both
outputs carry the same source (a polarization singularity).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``tr_valid``, ``tr_index``, ``tr_xi`` .. ``tr_yq``
     - in
     - 1, 32, 20W each
     - Equalizer input beats, the same stream as the equalizer sees
   * - ``eq_valid``, ``eq_index``, ``eq_xi`` .. ``eq_yq``
     - in
     - 1, 32, 12W each
     - Equalizer output beats
   * - ``cpr_fb_valid``, ``cpr_fb_index``, ``cpr_fb_xi`` .. ``cpr_fb_yq``
     - in
     - 1, 32, 12W each
     - Decisions in the equalizer output frame, lane ``m`` for the symbol tagged
       ``cpr_fb_index + m``
   * - ``seq_eqa_mode``
     - in
     - 2
     - HOLD (0), CMA (1), RDE (2), DD (3)
   * - ``seq_eqa_init``
     - in
     - 1
     - One-cycle pulse, initialization to the start set
   * - ``seq_eqa_track``
     - in
     - 1
     - DD blocks take the tracking step
   * - ``ctl_eqa_div_thresh``
     - in
     - 16
     - Divergence threshold on ``eqa_sts_err_power``
   * - ``ctl_cd_target``
     - in
     - 16
     - CD_TARGET.TARGET, signed ps/nm, for the campus start set and rebuild (unused in metro)
   * - ``cdc_swap_ack``
     - in
     - 1
     - One-cycle pulse, a dispersion bank swap took effect
   * - ``grid_*``, ``cmt_*``
     - in
     -
     - Frame grid and commit bus (tap count, ``cmt_mu``, ``cmt_mu_track`` and modulation are
       read)
   * - ``eqa_cmt_ack``
     - out
     - 1
     - One-cycle pulse when pending settings become active
   * - ``eqa_taps``
     - out
     - 80 NTAPS
     - Current tap set, packed as the shared definitions state
   * - ``eqa_taps_load``
     - out
     - 1
     - One-cycle pulse, ``eqa_taps`` holds a new set
   * - ``eqa_sts_err_power``
     - out
     - 16
     - Mean error power of the last period
   * - ``eqa_sts_converged``
     - out
     - 1
     - Convergence flag
   * - ``eqa_sts_rollback_count``
     - out
     - 16
     - Rollbacks since reset, saturating
   * - ``eqa_evt_diverge``
     - out
     - 1
     - One-cycle pulse for every rollback
   * - ``eqa_sts_sing_count``
     - out
     - 16
     - Singularities since reset, saturating
   * - ``eqa_evt_sing``
     - out
     - 1
     - One-cycle pulse for every singularity
   * - ``fs_align_req``, ``fs_align_skew``
     - in
     - 1, 4
     - Tap shift request from frame sync and the skew ``d``, two's complement, or -8 to rebuild
       the Y filters
   * - ``eqa_align_ack``
     - out
     - 1
     - One-cycle pulse in the cycle of a tap shift
   * - ``eqa_align_index``
     - out
     - 32
     - Tag of the first beat filtered with the shifted taps, valid with ``eqa_align_ack``

Error symbols and slots
-----------------------

In a beat tagged ``I`` the error symbols are the lanes ``m`` with ``(I + m) mod 8 = 0``. They
are numbered as slots: slot ``j`` is lane ``m_j = m0 + 8j`` with ``m0 = (-I) mod 8``, and it
exists when ``m_j <= W - 1``. A beat has at most ``NE = P/8 + 1`` slots (2, 3, 5 and 9 for
``P`` = 8, 16, 32 and 64). The tag ``I`` is the same for the equalizer input beat, the
equalizer output beat and the decision beat of one block, so the three sides agree on the
slots.

Stored input
------------

The unit keeps its own copy of the equalizer sample window (the history of ``NTAPS - 2``
samples per lane, cleared by reset, and the window of the sample-window section of the
equalizer specification). For slot ``j`` of the input beat it stores, for each tap ``t`` and
each input polarization, the sample ``x[t]`` at window element ``2 m_j + NTAPS - 1 - t``, which
is the sample that tap ``t`` multiplies for that output symbol. A slot that does not exist
stores zero.

The stored input of a beat, its tag, and its two step sizes and modulation (see Configuration)
are written as one entry of a 64-entry circular store two cycles after the beat. The input store
is a ``sbr_ram_1r1w`` of ``32 + NE * 40 NTAPS`` bits. The equalizer output of the error
symbols, scaled by the gain (see Decision-directed gain), is written into a second
``sbr_ram_1r1w`` of ``32 + 48 NE`` bits at the same entry two cycles after the output beat.
Each side keeps its own entry counter that advances by one per beat
(input beats, equalizer output beats and decision beats), and reset clears all three. The
counters stay aligned because the equalizer and the units after it pass every beat in order,
so the carrier-phase unit must return exactly one decision beat for every equalizer output
beat, whatever the adaptation mode. The tags stored with each entry detect a broken
alignment: the affected blocks are skipped, and only a reset realigns the counters.

Error rules
-----------

For every slot ``j`` and output polarization the unit forms a conjugated error ``c``, a complex
pair of 16-bit integers. With ``y = yi + j yq`` the equalizer output of the symbol and ``d`` the
decision, the normalized error is ``e_n = c / 2048`` and its conjugate is the error of the
gradient.

CMA and RDE:

1. ``p = yi^2 + yq^2``
2. ``R`` is chosen as in the table below.
3. ``e = (p - R + 256) >> 9`` (arithmetic shift)
4. ``c_re = sat((e * yi + 64) >> 7)`` and ``c_im = sat((e * (-yq) + 64) >> 7)``, with
   symmetric saturation to -32767 .. +32767.

.. list-table:: Radius ``R``
   :header-rows: 1

   * - Mode
     - Modulation
     - ``R``
   * - CMA
     - QPSK
     - 262144
   * - CMA
     - 16QAM
     - 346030
   * - RDE
     - QPSK
     - 262144
   * - RDE
     - 16QAM
     - 52429 if ``p < 157287``, 262144 if ``157287 <= p < 367002``, 471859 otherwise

DD: ``c_re = 4 (gi - di)`` and ``c_im = 4 (dq - gq)``, where ``g = gi + j gq`` is the stored,
gain-scaled equalizer output of the symbol.

A slot that does not exist has ``c = 0``.

Gradient and tap update
-----------------------

Each tap ``t`` of each filter ``f`` has an accumulator ``A`` of 24 bits for the real part and
another for the imaginary part. The tap sent to the equalizer is ``A >> 14`` (arithmetic
shift). Filter xx pairs the X error with the X input, xy the X error with the Y input, yx the
Y error with the X input and yy the Y error with the Y input.

Each input beat stores the acquisition step ``mu`` (``cmt_mu``), the tracking step ``mu_track``
(``cmt_mu_track``) and the modulation that are active for it. A DD block is a tracking block
when ``seq_eqa_track`` is high in the cycle of its decision beat (cycle ``F`` below). A tracking
block of a QPSK beat uses ``s = mu_track``, and one of a 16QAM beat uses
``s = max(mu_track - l, min(mu, mu_track))``, with the lead ``l`` = 2 in metro and 1 in campus,
which is ``l`` shifts below ``mu_track`` but never below the smaller of the two steps. Every
other block, CMA and RDE included, uses ``s = mu``. The block then adds the level shift ``n`` of
its read cycle (see Input level), and the shift of the update is ``s + n`` limited to 0 .. 15,
written ``s`` below. A block whose step is already 0 keeps 0 when ``n`` = -1. For a block with
step shift ``s``:

1. ``U = sum over slots j of c_j * x_j[t]``, an exact complex product and sum
   (``U_re = sum(c_re x_re - c_im x_im)``, ``U_im = sum(c_re x_im + c_im x_re)``).
2. ``D = (U * 2^k + r) >> s`` per component, with ``k`` = 0 in metro and 1 in campus, ``r =
   2^(s - 1)`` for ``s > 0`` and ``r = 0`` for ``s = 0``, then clamped to -2^24 .. 2^24 - 1. The
   factor ``2^k`` follows the finer tap grid of campus (the equalizer specification), so that a
   step shift moves the equalizer gain by the same amount in both builds.
3. ``A_re = clamp(A_re - D_re)`` and ``A_im = clamp(A_im + D_im)``, clamped to
   -8372224 .. 8388607, so that a tap stays within -511 .. 511.

Input level
~~~~~~~~~~~

The gradient grows with the input power, so the unit measures the power of the equalizer input
and adds the level shift ``n`` to the step shift. ``n`` also sets the gain ``k / 256`` of the start
set that ``seq_eqa_init`` loads (see below). ``n`` is the base-2 logarithm of the power over
its nominal value, rounded to an integer and limited to -1 .. 2. Every input beat
contributes the squares of the eight samples of its symbol lane 0, the two samples of each of
``tr_xi``, ``tr_xq``, ``tr_yi`` and ``tr_yq``, so that ``q = sum of the eight squares``. A window
of ``2048 / P`` input beats (256 at ``P`` = 8, 32 at ``P`` = 64) sums ``q`` exactly into ``S``,
and the window whose last beat is presented in cycle ``B`` gives the mean square per component

``M = S >> (14 - log2(P))``

and the level shift ``n``, which takes effect in cycle ``B + 4`` and holds until the next window
sets it in the same way, four cycles after its own last beat.

.. list-table:: Level shift
   :header-rows: 1

   * - ``M``
     - ``n``
     - Input level in ADC codes RMS per component
     - Start gain ``k``
   * - below 11,585
     - -1
     - below 26.9
     - 362
   * - 11,585 to 23,169
     - 0
     - 26.9 to 38.1
     - 256
   * - 23,170 to 46,340
     - 1
     - 38.1 to 53.8
     - 181
   * - 46,341 or more
     - 2
     - 53.8 or more
     - 128

The thresholds are ``2^14`` times ``1 / sqrt(2)``, ``sqrt(2)`` and ``2 sqrt(2)``, rounded to the
nearest integer (from 11,585.24, 23,170.48 and 46,340.95), and ``2^14`` is the mean square of the
nominal 32 codes RMS in sample units. ``k`` is ``256 * 2^(-n/2)`` rounded to the nearest
integer, so that the start output amplitude stays within a factor of about 1.19 of its nominal
value from about 19 to 76 codes RMS. An unscaled start at 48 codes RMS drives the outputs at
about 1.5 times the amplitude that CMA settles on, and CMA spreads the filters while it pulls
them down. The next window starts with the beat after the last one.
Every input beat counts, in every mode and in HOLD, and reset restarts the window and sets ``n``
to 0. A window in which the eight samples of some beat are all zero leaves ``n`` unchanged. Such
beats come only before the signal reaches the equalizer input, and a window only partly filled
with signal would lower ``n`` at any input level. ``n`` thus stays 0 from reset until the first
window that holds only signal. At ``P`` = 8 a window lasts about 290 cycles.

First level
~~~~~~~~~~~

The sequencer pulses ``seq_eqa_init`` when it enters CMA after timing recovery has locked, which
can be before the first window that holds only signal has ended (up to two windows after the
signal reaches the equalizer input). That initialization takes the start set with ``n`` = 0, and
the blocks after it use the step shift of ``n`` = 0 until the window ends. At 48 codes RMS the
start outputs are then 1.5 times the amplitude that CMA settles on and the step is twice the one
that the level calls for. The first blocks spread the filters over the whole span, and CMA
settles with the two outputs on unrelated delays, often more symbols apart than frame sync
removes. The unit therefore initializes again once the level is known.

Let cycle ``L`` be the cycle in which ``n`` takes effect for the first window after reset that
sets it (``B + 4`` of that window). When ``seq_eqa_init`` was high in at least one cycle from
reset to ``L - 1``, cycle ``L`` is a level start. A level start is an initialization in every
respect: each rule of this specification that refers to ``seq_eqa_init`` in a cycle, high or
low, takes a level start in that cycle as ``seq_eqa_init`` high. The start set is therefore
loaded in cycle ``L + 1`` with the gain of the new ``n``, every block in flight is dropped, and
``G``, the snapshot, the error power period, ``cd_held``, a rebuild window and a tap shift
request behave as for ``seq_eqa_init`` in cycle ``L``. When ``seq_eqa_init`` is also high in cycle
``L``, the two are one initialization.

There is at most one level start after reset. There is none when no ``seq_eqa_init`` comes
before cycle ``L``, and later windows that change ``n`` start nothing. A level start has no
output of its own, and the sequencer does not see it.

Taps outside the active tap count (the rule of the equalizer specification) are held at
``A = 8192`` (tap zero) as the Configuration section describes.

Reset sets every accumulator to 8192 except the real parts of the centre taps of xx and yy,
which take ``256 * 2^14 + 8192 = 4202496`` in metro and ``511 * 2^14 + 8192 = 8380416`` in
campus (the spike that the equalizer also starts from). ``seq_eqa_init`` loads the start set
instead, scaled by the level shift ``n`` of its own cycle. Every part ``v`` of a start tap becomes

``g(v) = clamp((v * k + 128) >> 8, -511, 511)`` (arithmetic shift)

with the gain ``k`` of ``n`` (see Input level), and the accumulator takes ``g(v) * 2^14 + 8192``.
In metro the start set is the matched-filter set: the real part of tap ``t`` of xx and of yy
takes ``g(m(|t - (NTAPS - 1)/2|)) * 2^14 + 8192``, and every other accumulator, and every
accumulator of a tap outside the active count, takes 8192. The values ``m`` are the
root-raised-cosine pulse of the frame format (roll-off 0.2) at half-symbol offsets, scaled to a
sum of 256 (512 in campus) and rounded to integers. In campus the start set is the dispersion
start below, whose row 0 is the 31-tap matched filter.

.. list-table:: Matched-filter start ``m(d)`` by distance ``d`` from the centre tap
   :header-rows: 1

   * - ``NTAPS``
     - ``d`` = 0 .. 7
     - ``d`` = 8 .. 15
   * - 15
     - 139, 83, -7, -24, 6, 11, -5, -5
     -
   * - 31
     - 269, 160, -13, -47, 12, 22, -10, -10
     - 7, 3, -4, 0, 2, -2, 0, 2

The spike passes the noise of the whole sampled band, about 3 dB more than the signal band
holds at two samples per symbol. The taps that remove it lie in directions where the input
carries noise only, and LMS moves along them at a rate proportional to the noise power, which
takes several hundred thousand symbols at the operating SNR. The matched-filter start removes
that noise from the first block (13.8 dB after the start against 10.6 dB for the spike at an
Es/N0 of 13.9 dB, computed for the 15-tap set).

Dispersion start (campus)
~~~~~~~~~~~~~~~~~~~~~~~~~

In campus the equalizer removes the fibre dispersion itself (up to 1,000 ps/nm in magnitude), so
the start set contains the inverse dispersion of CD_TARGET as well as the matched filter. From
the matched-filter start at 1,000 ps/nm the CMA error power rests on a plateau for thousands of
blocks, and at ``P`` = 64 the convergence test takes the plateau for convergence.

The set is read from a table ``S`` by the index ``i`` and the sign ``s`` of a dispersion value
``cd`` (16-bit signed ps/nm, the sign convention of the coefficient generator of the metro
compensator, so that ``cd = D`` compensates a fibre of ``D`` ps/nm). With ``a = |cd|`` as a
17-bit magnitude (-32768 gives 32768)

``i = min((a + 16) >> 5, 31)``, and ``s = 1`` when ``cd < 0``,

which rounds ``a`` to a multiple of 32 ps/nm and clamps it at 992 ps/nm. For the start ``cd`` is
``ctl_cd_target`` and ``n`` the level shift, both in the cycle of ``seq_eqa_init``. For every tap
``t`` of xx and of yy, with ``d = |t - 15|`` and ``g`` the scaling of the start set above,

``A_re = g(S_re[i][d]) * 2^14 + 8192`` and ``A_im = g((-1)^s S_im[i][d]) * 2^14 + 8192``,

that is the table value conjugated when ``s = 1`` and then scaled. The order matters, because
``g`` rounds a tie upwards (at ``n`` = 2 every odd ``v`` is a tie), so ``g(-v)`` and ``-g(v)``
differ there. The constant table holds ``S`` scaled for every ``n``, with both signs of the
imaginary part, so that the path from ``ctl_cd_target`` and ``n`` to the accumulators has no
multiplier and fits the cycle. Every accumulator of xy and yx, and every
accumulator of a tap outside the active count, takes 8192. The timing and everything else about
the initialization are those of the matched-filter start. Reset keeps the spike.

Dispersion tables
~~~~~~~~~~~~~~~~~

The start table ``S`` and the rebuild kernel ``K`` (see Polarization singularity) hold 32 rows
(``i`` = 0 .. 31) each. A row of ``S`` has 16 complex entries (distance ``d`` = 0 .. 15 from the
centre tap) with 10-bit parts, 10,240 bits in all, and a row of ``K`` has 31 (``d`` = 0 .. 30)
with 12-bit parts, 23,808 bits in all. Both follow from

``v(D, w, n) = (1/256) sum over k = -127 .. 127 of w(k) exp(j 2 pi D A k^2) exp(j 2 pi k n / 256)``

with ``A = 2.3079967e-7`` (turns per ps/nm per bin squared, the ``A`` of the coefficient
generator) on the 256-point grid at 61.44 GS/s. Bin -128 is left out, so both tables are exactly
even in ``n`` and conjugate-symmetric in ``D``.

.. list-table:: Dispersion tables
   :header-rows: 1

   * - Table
     - Entry
     - Weight ``w(k)``
     - Rounding
   * - ``S``
     - ``S[i][d] = rnd(v(32 i, M, d))``
     - ``M(k) = sum over n = -15 .. 15 of m(|n|) exp(-j 2 pi k n / 256)``, the 31-tap matched
       filter
     - half away from zero, clamped to -511 .. 511
   * - ``K``
     - ``K[i][d] = rnd(2048 v(64 i, W, d))``
     - ``W(k)`` = 1 for ``|k| <= 80``, 0 otherwise
     - half away from zero, clamped to -2047 .. 2047

Row ``i`` of ``S`` is the matched filter with the inverse dispersion of ``32 i`` ps/nm, and row 0
equals the matched filter. Row ``i`` of ``K`` is the band-limited inverse dispersion of ``64 i``
ps/nm, twice the setting of the row, with unit gain at 2048. Both are constants in
``rtl/eqa/sbr_eqa_cd_tables.vh``, written by ``rtl/eqa/gen_cd_tables.py``, which stops with an
error when row 0 of ``S`` differs from the matched filter or an entry lies within 1e-6 of a
rounding tie. The reference model computes both from the formula.

The 31 entries of ``S`` keep the start set within the equalizer span and cost up to -33.8 dB of
truncation error against the ideal inverse dispersion (row 31). The kernel of 1,984 ps/nm spreads
over about 37 taps, and a row cut at ``d`` = 15 would leave -14.6 dB of ISI on the rebuilt Y
output at 1,000 ps/nm. With ``d`` up to 30 it is -29.9 dB.

Stability and misadjustment
~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the equalizer scaling (tap 256, or 512 in campus, is a gain of 1 from input samples scaled
to 128 per unit to output symbols of 512 per unit) the update is the LMS step
``h_n <- h_n - 2^-(s + 4) e_n conj(x_n)`` per error symbol in normalized units. Let ``R`` be the
correlation matrix of the ``2 NTAPS`` normalized input samples of one output and ``k`` the
slope of the error rule near its solution: 1 for DD, ``2 R_n`` for CMA and RDE with the
normalized radius ``R_n`` (2 for QPSK, 2.64 for 16QAM). A tap error ``v`` along an eigenvector
of ``R`` with eigenvalue ``lambda`` then follows

``v[n + 1] = v[n] - g v[n - L]``, with ``g = 2^-(s + 4) (W / 8) k lambda``,

where ``n`` counts blocks, ``W / 8`` is the mean number of errors per block and ``L`` is the
loop delay of the block's mode in cycles (table below). The recursion is stable for
``g < 2 sin(pi / (4 L + 2))`` and settles without ringing for ``g <= L^L / (L + 1)^(L + 1)``,
about ``1 / (e (L + 1))``. The design uses the second condition. At two samples per symbol the
signal fills about half of the sampled band, so the largest eigenvalue is about ``2 sx2`` with
``sx2`` the mean power of a normalized input sample. At the nominal input level of 32 ADC codes
RMS per component (128 in sample units) ``sx2 = 2`` and ``lambda = 4``, which gives the smallest
step shifts below. A stronger input needs one more shift for every doubling of its power and a
weaker one a shift less, which the level shift ``n`` gives (see Input level). From about 19 to
76 codes RMS, where ``n`` stops at -1 and 2, it keeps ``g`` within a factor of about 1.41 of its
value at the nominal level, and a ring-free setting has a margin of about 4 to the stability
limit. Without it the CMA loop of the metro build at ``P`` = 8 rang at 40 codes RMS and more,
where it often settled on two delays of one source or on outputs 4 to 6 symbols apart, and from
about 48 codes it diverged.

.. list-table:: Smallest step shift at the nominal input level
   :header-rows: 1

   * - ``P``
     - CMA, RDE (``L``, limit on ``g``)
     - DD (``L``, limit on ``g``)
     - Smallest ``s``
   * - 8
     - 29, 0.0125
     - 51, 0.0071
     - 6
   * - 16
     - 30, 0.0121
     - 52, 0.0070
     - 7
   * - 32
     - 31, 0.0117
     - 53, 0.0069
     - 8
   * - 64
     - 32, 0.0113
     - 54, 0.0068
     - 9

The smallest shift is ``6 + log2(P / 8)`` for every mode, and it is the reset value of the
acquisition step. At that step an acquisition takes the same number of blocks at every ``P``,
which is ``P / 8`` times more symbols at ``P`` = 64 than at ``P`` = 8, because the loop delay
spans ``P / 8`` times more error symbols.

The tracking step sets the steady-state misadjustment, the excess error power as a fraction of
the minimum. For DD it is about ``2^-(s + 4) NTAPS sx2`` and does not depend on ``P``. With 15
taps at the nominal level this is 2.9% (0.12 dB) at a step of 6, 0.7% (0.03 dB) at 8 and 0.2%
(0.01 dB) at 10.

The tracking step also sets how far the taps lag behind a rotating polarization. The signal
modes settle with a time constant ``tau`` of ``1 / g`` blocks, which is ``2^(s + 5)`` symbols
at the nominal level. A Jones rotation at ``w`` rad/s leaves the taps about ``w tau`` behind, and
the lag adds about ``(w tau)^2`` of the signal power to the error. At 50 krad/s and 30.72 GBd a
step of 10 lags by 0.053 rad (-25.5 dB), which is 7% of the minimum error power of DP-16QAM
near BER 1e-2 and costs about 0.3 dB. A step of 8 lags by 0.013 rad (-37.5 dB, 0.5%).

The 16QAM tracking step of 8 (from the reset ``mu_track`` of 10) keeps both terms near
0.03 dB. QPSK keeps the step of 10, because near its own BER 1e-2 point the minimum error power
is about 4.5 times larger, so the lag at 50 krad/s is 1.6% of it (0.07 dB), while a step of 8
would add 0.5% of misadjustment in a static channel. Neither step goes below the acquisition
step, which lies inside the bound at every ``P``.

With 31 taps the misadjustment doubles, to 1.5% at a step of 8, so campus 16QAM tracks one shift
below ``mu_track``, at 9 from the reset value. That halves the misadjustment and lags by
0.027 rad at 50 krad/s (-31.5 dB, about 2% of the DP-16QAM minimum error power). The directions
of the input that carry noise only relax at a rate proportional to the noise power, so the
excess left in them by the acquisition steps decays over several hundred thousand symbols at
either tracking step.

Block selection and timing
--------------------------

An equalizer output beat in cycle ``E`` is a CMA or RDE block when ``seq_eqa_mode`` is CMA or RDE
in cycle ``E``. A decision beat in cycle ``F`` is a DD block when ``seq_eqa_mode`` is DD in cycle
``F``. The stored input of a CMA or RDE block is read in cycle ``E + 5`` and that of a DD block in
cycle ``F + 1``. When both fall on one cycle the DD block is read and the CMA or RDE block is
dropped. A block is used only when the tag stored with its input equals its beat tag and,
for DD, the tag stored with the equalizer output also equals ``cpr_fb_index``. A block with a
mismatch is skipped without an update.

A flush is a cycle in which ``seq_eqa_init``, ``eqa_evt_diverge`` or ``eqa_evt_sing`` is high,
a kick cycle (see Separation of the outputs), or in campus a cycle of a rebuild window (see Polarization singularity). A flush drops every block whose beat cycle (``E`` or ``F``) is at or before the flush cycle and whose
load cycle is after it, so a beat presented in the flush cycle is never selected and a block
selected, read or updated in that cycle is dropped as well. A dropped block changes neither the
taps nor the error power, with one exception given under Error power and convergence.

A used block read in cycle ``r`` loads its new set in cycle ``r + 9 + LV``, with
``LV = ceil(log2(NE))`` (1, 2, 3 and 4 for ``P`` = 8, 16, 32 and 64): ``eqa_taps`` changes and
``eqa_taps_load`` is high in that cycle. ``seq_eqa_init`` in cycle ``t`` loads the
start set in cycle ``t + 1``, and the block that would have loaded in that cycle is
dropped.

The equalizer uses a set loaded in cycle ``t`` for every beat presented on ``tr_*`` in cycle
``t - 1`` or later. The loop delay below is counted from the cycle in which the error symbol is
presented to the equalizer to the first cycle whose input beat is filtered with the taps that
it updated. ``Leq`` is the equalizer latency (15 metro, 16 campus) and ``Lcpr`` the delay from
``eq_valid`` to ``cpr_fb_valid`` of the same beat, 26 cycles through the frequency offset and
carrier phase units.

* CMA and RDE: ``Leq + 13 + LV`` cycles.
* DD: ``Leq + Lcpr + 9 + LV`` cycles.

.. list-table:: Loop delay in cycles (and symbols at ``P`` per cycle), metro
   :header-rows: 1

   * - ``P``
     - CMA, RDE
     - DD
   * - 8
     - 29 (232)
     - 51 (408)
   * - 16
     - 30 (480)
     - 52 (832)
   * - 32
     - 31 (992)
     - 53 (1,696)
   * - 64
     - 32 (2,048)
     - 54 (3,456)

Campus adds one cycle (and ``P`` symbols) to every entry. The DD figures stay within 64 cycles
for ``Lcpr`` up to 35. The 64-entry stores hold every block for ``Lcpr`` up to 44, and a longer
delay shows up as tag mismatches.

Configuration
-------------

The tap count, both step sizes and the modulation follow the commit rules on the ``tr_index``
stream, exactly as in the equalizer: ``cmt_now`` in cycle ``t`` applies to beats presented in cycle
``t - 1`` or later, and a pending set applies from the first beat that starts in frame
``cmt_frame``. For a switching beat presented in cycle ``B`` the new values become active in cycle
``B + 3``, when ``eqa_cmt_ack`` is high for that one cycle (after ``cmt_now`` in cycle ``t`` they are
active from cycle ``t + 1``, without an acknowledge). The step sizes and modulation of the input
beat are stored with it and used by its block, so a block always uses the values of its own beat
(the step shift follows from them, the block's mode and ``seq_eqa_track``).

The tap count is not stored with the beat. In every cycle in which the active count excludes a
tap and no initialization, rollback or singularity writes the accumulators, both accumulators of
that tap in all four filters are set to 8192, overriding a block update. The outer taps of
``eqa_taps`` therefore read zero from the cycle after the new count becomes active, with no load
pulse, and the equalizer sees them at the next load (it masks them by its own count in any case).
An initialization and a rollback apply the active count in the same write, so a tap that is
inactive in that cycle is zero in the loaded set even when the snapshot holds a value for it.

Reset values are QPSK, ``NTAPS``, ``mu = 6 + log2(P / 8)`` (6, 7, 8 and 9 for ``P`` = 8, 16, 32 and
64) and ``mu_track`` = 10.

Decision-directed gain
----------------------

The unit holds a gain ``G`` of 15 bits with 14 fraction bits (16384 is 1.0). The equalizer
output of every slot of a beat presented in cycle ``E`` is scaled with the gain of cycle
``E + 1``, component by component, as ``(y * G + 8192) >> 14`` (arithmetic shift), and the
result is stored for the DD error. CMA and RDE use the unscaled output.

A least-squares equalizer converges to ``E[y | d] = a d`` with ``a = 1 - J`` below one, where ``J``
is the minimum error power relative to the symbol energy. Scaling the output by ``G = a`` before
the comparison moves the solution to ``a / G``, which is 1. The error that DD then measures is
the least-squares error itself, so ``eqa_sts_err_power`` (``16384 J``) gives ``G`` directly:

``G = 16384 - eqa_sts_err_power``, or 8192 when ``eqa_sts_err_power`` is 8192 or more.

``G`` is set to this value at the end of cycle ``q`` of every judged error power period of DD
blocks (see Error power and convergence), so that a CMA or RDE period, or a period dropped by a
flush, leaves it unchanged. Reset and ``seq_eqa_init`` set ``G`` to 16384. A rollback, a kick, a
tap shift and a singularity leave it unchanged.

Error power and convergence
---------------------------

The error power is measured over periods of a fixed number of symbols. A period holds
``NP = 8192 / P`` used blocks (1,024, 512, 256 and 128 for ``P`` = 8, 16, 32 and 64), and every
used block contributes ``v = z >> 6``, where ``z`` is the sum of the squares of ``c >> 4``
(arithmetic shift) over the real and imaginary parts of the X and Y errors of slots 0 to
``P / 8 - 1``. These slots exist in every beat because ``W = P + 1``, so a period always sums the
errors of 1,024 error symbols and the estimate has the same variance at every ``P``. Slot
``P / 8``, which exists only when ``m0 = 0``, is left out of the error power but not out of the
gradient. The ``NP``-th used block of a period closes it, and the period sum ``S`` sets

``eqa_sts_err_power = min(65535, S >> 5)``,

which is ``16384`` times the mean of ``|e_n|^2`` over the two polarizations. The next used block
starts a new period.

Every used block has an error type (CMA, RDE or DD), which is the value of ``seq_eqa_mode`` in
the cycle that makes it a block, cycle ``E`` of a CMA or RDE block and cycle ``F`` of a DD block
(see Block selection and timing). For a CMA or RDE block it is also the mode whose radius the
error uses. A used block whose type differs from that of the previous used block (since reset or
the last flush) discards the open period and starts a new one as its first block, and it never
closes a period. Every period therefore holds blocks of one type, the first period of a new type
ends ``NP`` blocks after the change, and the first DD period after blind blocks sets the
decision-directed gain.

In CMA and RDE nearly every beat is a used block, so a period lasts about 1,024 cycles at
``P`` = 8 and 128 cycles at ``P`` = 64. The convergence flag can rise at the end of the fourth
period after the start of an adaptation, about 4,120 cycles after it at ``P`` = 8 and 540 cycles
at ``P`` = 64.

The squares are added in groups of eight. Where a block has more than eight of them (``P`` = 32
and 64) the group sums are added in one more registered stage, so the error power takes
``LP`` more cycles, with ``LP`` = 0 for ``P`` = 8 and 16 and ``LP`` = 1 for ``P`` = 32 and 64.
With ``r`` the cycle in which the closing block's stored input is read, ``eqa_sts_err_power``
shows the new value from cycle ``r + 5 + LP`` and the period ends in cycle ``q = r + 6 + LP``,
the cycle in which it is judged. The convergence flag decided in cycle ``q`` shows from cycle
``q + 1``. A flush in cycles ``r`` to ``r + 4 + LP`` drops the closing block before it reaches the
error power. A flush in cycle ``r + 5 + LP`` drops it from the taps only: the new
``eqa_sts_err_power`` stays, but the period is not judged.

At the end of each period, with ``a`` the new value and ``b`` the value it replaced, the period is
stable when ``|a - b| <= b >> 2`` and ``a`` is at most the limit of the closing block's
modulation (the modulation stored with its input beat): 20,480 for QPSK and 12,288 for 16QAM. It
is a rise when ``a > b + (b >> 1)``. A stable count (saturating at 3) counts consecutive stable
periods, and every period that is not stable clears it. A plateau is a stable period that leaves
the count at 3. ``eqa_sts_converged`` is set at the end of a plateau when the latest separation
verdict (see Separation of the outputs) is separated, and cleared at the end of a rise. Periods
that are neither leave the flag as it is. A verdict that is not separated also clears the flag,
at the end of the cycle in which it replaces the latest verdict (``E + 7`` in the Verdict
section). This clear takes precedence over a set by a plateau judged in the same cycle, and that
period is then not good (see Snapshots and rollback). Because the count saturates, the flag
rises again at the first plateau after a separated verdict arrives.

The tolerance follows from the spread of the estimate. At ``P`` = 64 the error power of
consecutive periods moves by 10 to 20% while its mean is already near its final value (see the
P = 64 results of the verification document), partly because the acquisition step lets the CMA
loop ring with about one period per ring. A quarter of ``b`` accepts such periods, while a period
in which the power still falls or rises by more than a quarter is not stable. A period always
holds 1,024 error symbols, so the sample spread of the estimate is the same at every ``P``.

The limits keep a period that is still far from convergence, such as the first one after the
matched-filter start, from counting as stable. In closed-loop runs of the reference model with
the harness channel at ``P`` = 64 (four to eight seeds per point, run outside the make targets) the
converged CMA error power was about 2,300 to 3,100 for DP-QPSK at an Es/N0 of 7.3 dB and 5,000
to 7,000 for DP-16QAM at 13.9 dB, the BER 1e-2 points of the two modulations.

The first period after reset, a flush or a change of error type has no ``b``: it is never
stable and never a rise. That period and the two after it are never a rise, and from the fourth
period on a rise is judged as above. Reset clears the flag, the power, the stable count and the
period. A flush clears the flag, the stable count and the period sum and count, and
``eqa_sts_err_power`` keeps its value. A change of error type is not a flush. The flag and
``eqa_sts_err_power`` keep their values, and the stable count is cleared by the first period of
the new type because that period is not stable. HOLD leaves everything as it is.

Separation of the outputs
-------------------------

For DP-16QAM the CMA error power of two outputs that each carry an even mixture of both
transmitted polarizations lies on a plateau that the stability test accepts, and the
fourth-power frequency estimate of such a mixture averages towards zero. The CMA gradient along
the mixing angle vanishes at an even mixture, so the equalizer leaves it only at the rate of the
slow mixing mode, which at ``P`` = 64 takes more than the acquisition budget. The error power
can also rest on such a plateau while the outputs still carry much intersymbol interference
(campus at ``P`` = 64 near the dispersion limit), and outputs dominated by interference or noise
are nearly Gaussian. The unit therefore judges the outputs by their fourth moments and by their
cross and auto fourth-order cumulants, holds the convergence flag only on outputs judged
separated (see Error power and convergence) and turns the taps away from an even mixture when
CMA rests on a plateau close to one (a kick).

Verdict
~~~~~~~

The beats of the singularity window (slot 0 of every equalizer output beat presented while
``seq_eqa_mode`` is not HOLD, with ``a = y_x >> 4`` and ``b = y_y >> 4``) also form separation
windows of 256 beats. Each beat contributes ``u = a_re^2 + a_im^2``, ``v = b_re^2 + b_im^2``, the
squares ``u^2`` and ``v^2``, the product ``u v``, ``p = a conj(b)`` (``C`` of the singularity
section), ``w = p_re^2 - p_im^2`` and

``a b = (a_re b_re - a_im b_im) + j (a_re b_im + a_im b_re)``.

At the end of a window each of the eight sums is shifted right by 8 (arithmetic, each part of a
complex sum separately), which gives ``mu``, ``mv``, ``qx``, ``qy``, ``muv``, ``c``, ``mw`` and
``m``, and

``T = mu * mv``,

``K = muv - (c_re^2 + c_im^2 + m_re^2) - (m_im^2 + T)``,

``Kx = qx - 2 mu^2`` and ``Ky = qy - 2 mv^2``,

``r = mw - 2 (c_re^2 - c_im^2)``,

all exact. ``K`` is the cross cumulant ``E|x|^2|y|^2 - E|x|^2 E|y|^2 - |E x y*|^2 - |E x y|^2`` of
the two outputs, and ``Kx`` and ``Ky`` are the auto cumulants ``E|x|^4 - 2 (E|x|^2)^2`` of each
output, taken as circular. Gaussian noise adds to none of them, and sub-Gaussian sources make
them negative. The verdict holds three flags, separated, deep and odd, and separated also uses
the condition settled:

.. list-table:: Separation verdict
   :header-rows: 1

   * - Flag
     - Condition
     - Meaning
   * - settled
     - ``2 qx < 3 mu^2`` and ``2 qy < 3 mv^2``
     - fourth moment of each output below 1.5 times its squared power
   * - separated
     - settled and ``8 K >= Kx + Ky``
     - cross cumulant at most a quarter of the mean auto cumulant, a share of the other source
       of at most 0.11 (about -9.5 dB)
   * - deep
     - ``16 K < 5 (Kx + Ky)``, ``4 (Kx + Ky) + mu^2 + mv^2 < 0`` and
       ``2 (c_re^2 + c_im^2) <= T``
     - cross cumulant above 5/8 of the mean auto cumulant, a mixing angle within about 14 degrees
       of an even mixture, on outputs that are not dominated by interference or noise and do not
       carry one source
   * - odd
     - ``r >= 0``
     - the odd kick separates an even mixture better than the even kick

The ratio ``E|a|^4 / (E|a|^2)^2`` that ``qx / mu^2`` estimates is 1.32 for 16QAM, 1 for QPSK and
2 for a Gaussian output. Noise raises it, to 1.37 for 16QAM at an Es/N0 of 13.9 dB and 1.29 for
QPSK at 7.3 dB (the BER 1e-2 points), and intersymbol interference or a mixture of the two
sources raise it towards 2. Over 256 samples its standard deviation is about 0.03, so the ratio
of a converged output at the BER 1e-2 points lies more than four standard deviations below the
limit of 1.5, and an output that still carries much interference does not pass.

The ratio ``2 K / (Kx + Ky)`` is 0 for separated outputs and 1 for an even mixture whatever the
noise and the interference, because they scale all cumulants alike. For outputs that carry the
share ``s^2`` of the other source and ``c^2 = 1 - s^2`` of their own it is

``2 c^2 s^2 / (c^4 + s^4)``,

a quarter at ``s^2 = 0.11`` and 5/8 at ``s^2 = 0.26``. One pair of limits thus serves both
modulations at any SNR. The cumulants themselves shrink with noise and interference, and their
ratio is then ill-conditioned, so deep also asks for a mean auto cumulant ``(Kx + Ky) / 2``
below -1/8 of ``mu^2 + mv^2``, which for outputs of equal power is ``Kx / mu^2`` below -1/4. An
even mixture meets it with about -0.31 for DP-16QAM at 13.9 dB and -0.36 for DP-QPSK at 7.3 dB,
and an output still dominated by interference or noise is not kicked.

The last condition of deep withholds the flag from two outputs that carry one source (for
example ``y = j x`` after a singularity in CMA). Their ratio ``2 K / (Kx + Ky)`` is 1 as for an
even mixture, a kick of such a pair leaves it singular, and a kick would restart the singularity
window before it can end, so the pair is left to the singularity recovery.

``r`` estimates the real part of the cross cumulant ``E (x y*)^2 - 2 (E x y*)^2`` of the two
outputs, also taken as circular, to which Gaussian noise adds nothing. Let ``d`` be the phase
with which one source reaches output y relative to output x. For an even mixture of two sources
whose fourth moment ratio is ``2 + kappa`` (``kappa`` = -1 for QPSK and -0.68 for 16QAM), ``r``
is then about ``(kappa / 2) cos(2 d) T``. It is negative when ``d`` lies within 45 degrees of 0
or 180 degrees, where the even kick separates the outputs best, and positive within 45 degrees
of 90 or 270 degrees, where the odd kick does.

A new window starts after every 256 beats. The verdict of a window whose last beat was presented
in cycle ``E`` replaces the latest verdict at the end of cycle ``E + 7``, so a period judged in
cycle ``E + 8`` or later uses it. A flush in any cycle from ``E`` to ``E + 7`` discards it. A
flush also clears the latest verdict (none: no flag set) and restarts the window, which begins
with the first beat presented after the flush. Reset does the same.

Kick
~~~~

A period judged in cycle ``q`` kicks when it is a plateau, the flag is low before it, it counts
at least one CMA or RDE block, the deep flag is set, and it
neither rolls back (``a`` above ``ctl_eqa_div_thresh`` with a valid snapshot) nor ends in a cycle
in which a rollback is suppressed (``seq_eqa_init`` or a shift in cycle ``q``, or in campus a
rebuild window). Cycle ``q + 1`` is then the kick cycle. From the taps ``h = A >> 14`` of that
cycle, for every tap ``t`` and ``i`` = x, y (filters xx and yx form the pair for ``i`` = x, xy
and yy for ``i`` = y), with ``X = h_xi[t]`` and ``Y = h_yi[t]``:

.. list-table:: Kick of the taps
   :header-rows: 1

   * - Kick
     - New ``h_xi[t]``
     - New ``h_yi[t]``
   * - even
     - ``(X + Y) >> 1``
     - ``(Y - X) >> 1``
   * - odd
     - ``(X + j Y) >> 1``
     - ``(j X + Y) >> 1``

Every shift is arithmetic on each part, for example ``(X_re - Y_im) >> 1`` for the real part of
``X + j Y``. The taps of the kick cycle include the set of a block that loads in that cycle. The
new accumulators are ``h * 2^14 + 8192``, and 8192 for a tap outside the active count of the kick
cycle. The result stays within -511 .. 511.

The kick is odd when the odd flag of the latest verdict in cycle ``q`` is set, and even
otherwise. The even kick maps an even mixture with the phase ``d`` of the Verdict section to a
mixture with the share ``cos^2(d / 2)`` of one source, and the odd kick to ``(1 + sin d) / 2``.
The odd flag picks the one of the two that is further from an even mixture, so the kicked
outputs carry at least 0.85 of one source. Both halve the output power, which CMA restores
within a few periods.

In the kick cycle:

* The accumulators take the kicked set through the same path as a rollback, and the set is loaded
  in cycle ``q + 2``. ``seq_eqa_init`` in the kick cycle takes precedence. The other rules of this
  list still apply to that cycle.
* The cycle is a flush. The error power period, the stable count, the convergence flag, the
  separation window and verdict, and the singularity window restart as after a rollback.
* The snapshot becomes invalid from cycle ``q + 2``, and a snapshot due in the kick cycle or the
  cycle after is not taken.
* A singular verdict formed in cycle ``q`` is dropped, and no tap shift is made in the kick cycle.

A singular verdict formed in the kick cycle stands, and the Y filters are then rebuilt from the
kicked X taps in cycle ``q + 2``. In metro a singularity in cycle ``q`` stops neither the kick
nor a rollback of the period judged in that cycle, so either one then acts on the rebuilt Y
filters. The kick cycle never lies in a rebuild window, because the singularity and the code -8
shift that could start one in that cycle are dropped or wait.

No event or count is given for a kick. In the closed loop of the models on metro at ``P`` = 64
one kick of the chosen type separated the outputs in every run with a static rotation of
``t = pi/4`` or 2.333 rad (DP-QPSK at 7.3 dB, DP-16QAM at 13.9 and 27 dB, seeds 1 to 8, first
frame after 226,112 symbols at the latest), and runs without rotation were never kicked
(``bash dv/model/run_closed_loop.sh rotation 1 8``).

Snapshots and rollback
----------------------

The end of every period is judged in one cycle ``q`` with ``a`` the new error power:

* A good period is one after which ``eqa_sts_converged`` is high and ``a`` is at most
  ``ctl_eqa_div_thresh``. In cycle ``q + 1`` the accumulators (all 24 bits, as they are in that
  cycle) are copied into the snapshot, which becomes valid.
* A divergent period is one with ``a`` above ``ctl_eqa_div_thresh`` while a valid snapshot
  exists. ``ctl_eqa_div_thresh`` is sampled in cycle ``q - 1``, and a divergent period ending
  in the cycle of ``seq_eqa_init`` does not roll back. In cycle ``q + 1`` ``eqa_evt_diverge``
  pulses, ``eqa_sts_rollback_count`` increments at the end of the cycle, the accumulators take
  the snapshot, every block in flight is dropped, and the error power period, the stable count
  and the convergence flag restart as after ``seq_eqa_init``. The restored set is loaded in
  cycle ``q + 2``. The snapshot stays valid.

Without a valid snapshot a high error power does nothing, so an acquisition is never
interrupted. ``cdc_swap_ack`` and ``seq_eqa_init`` make the snapshot invalid in
the cycle after they are high and a snapshot due in the cycle of either pulse or the cycle
after it is not taken, because the old taps match a dispersion setting or a channel that no
longer holds. A bank swap also suppresses the snapshot of the first period end after the cycle
of ``cdc_swap_ack``. The acknowledge comes before the first output word of the new bank, and
that period still adapted to the old bank for most of its length, so the first snapshot after a
swap comes from a period that began after the acknowledge. Reset clears this hold, and
``seq_eqa_init`` leaves it. Reset clears the count and makes the snapshot invalid.

Divergence is judged from the error power alone. A test on the tap energy (a rollback when the
energy grew more than 6 dB over the snapshot) was built and removed again. When both inputs carry
one source, the input has a null direction and the taps drift along it without raising the error
power. The energy test then rolled back every period, and because every rollback is a flush that
restarts the singularity window, the window never completed and the singularity was never
declared. Taps that drift along a direction of little input power therefore roll back only once
the error power rises. ``top_divergence`` and ``top_divergence_window1`` force such a rise and
check the rollback.

Polarization singularity
------------------------

Every equalizer output beat presented while ``seq_eqa_mode`` is not HOLD contributes the X and
Y outputs of its slot 0 (``y_x`` and ``y_y``). With ``a = y_x >> 4`` and ``b = y_y >> 4``
(arithmetic shifts of each component), a window of 1,024 such beats forms the exact sums

* ``C_re = sum(a_re b_re + a_im b_im)`` and ``C_im = sum(a_im b_re - a_re b_im)``,
* ``Px = sum(a_re^2 + a_im^2)`` and ``Py = sum(b_re^2 + b_im^2)``.

At the end of the window ``c = C >> 10`` (each part, arithmetic), ``px = Px >> 10`` and
``py = Py >> 10``, and the outputs are singular when ``2 (c_re^2 + c_im^2) > px * py``, which is
a correlation magnitude above 0.707. A new window then starts.

The verdict for a window whose last beat was presented in cycle ``E`` is formed in cycle
``E + 7``. A flush in any cycle from ``E`` to ``E + 6`` discards it. A singular verdict is also
dropped, without an event or a count, when ``seq_eqa_init`` is high in cycle ``E + 7`` or a
period ending in that cycle rolls back or kicks. Otherwise ``eqa_evt_sing`` pulses in cycle ``E + 8``
and ``eqa_sts_sing_count`` increments at the end of that cycle. In metro the Y filters are
replaced in that cycle by the orthogonal set built from the X taps ``h = A >> 14`` of that cycle,
reversed in time about the X peak ``c``:

* ``h_yx[t] = -conj(h_xy[2c - t])``
* ``h_yy[t] = conj(h_xx[2c - t])``

with ``h = 0`` for ``2c - t`` outside 0 .. ``NTAPS - 1``. Each new accumulator is
``h * 2^14 + 8192``, and 8192 for a tap outside the active count.

The peak ``c`` during cycle ``k`` is the tap ``t`` of lowest index with the largest
``|h_xx_re[t]| + |h_xx_im[t]| + |h_xy_re[t]| + |h_xy_im[t]|`` among the X taps of cycle
``k - 3``, and ``(NTAPS - 1) / 2`` during cycles 0 to 2 after reset. The rebuilt Y output then
carries its symbols at the delay of the X output, whatever tap the X filters settled on. A
reversal about the centre tap would put it ``2 (c - (NTAPS - 1) / 2)`` half-symbol positions
from the X output on the other side, which is a skew of ``c - (NTAPS - 1) / 2`` symbols that a
tap shift would then have to remove. The rebuilt taps keep the orthogonality, because a
delay common to both Y filters leaves the Y output orthogonal to the X output. The X taps whose
mirror image falls outside the span are left out, so the orthogonality is exact only when those
taps are zero. Because ``c`` lags the taps by three cycles, an X set written in one of the three
cycles before the rebuild (by a rollback, a kick or a tap shift in cycle ``E + 7``) is reversed
about the peak of the set that it replaced.

The X filters keep their accumulators, and the block that would have loaded in cycle ``E + 9``
is dropped from all four filters. The flush drops every block in flight, the error power
period, the stable count and the convergence flag restart as after ``seq_eqa_init``, and the new
set is loaded in cycle ``E + 9``. When ``eqa_evt_diverge`` is high in cycle ``E + 7``, the set is built from the restored
X taps. When ``seq_eqa_init`` is high in cycle ``E + 8``, the event and the count still happen
but the accumulators take the start set. A flush in cycle ``f`` restarts the window, which then
begins with the first beat presented after cycle ``f``.

In campus the Y filters are rebuilt over ``LR`` cycles instead, as the next section describes.
The sequencer adapts blind after a singularity in state FS in both builds (see the control unit).

Rebuild in campus
~~~~~~~~~~~~~~~~~

The orthogonal set of metro is time reversed and conjugated, so it also conjugates the phase
response that both outputs share. It is exact for any polarization rotation and differential
group delay. In metro the compensator removes the dispersion ahead of the equalizer, and the
rebuilt Y output is close to the wanted one, but any dispersion left in the X taps is doubled in
Y. With 25, 50 and 100 ps/nm of residual the rebuilt Y output carries -20.9, -14.4 and -8.4 dB
of ISI, while the X output stays below -40 dB. After a completed load the residual is the error
of the compensator coefficients, and between the steps of a stepped load STEP_MAX bounds it.

In campus the equalizer removes the dispersion itself, and the same set would apply it a second
time (about 2,000 ps/nm of residual at 1,000 ps/nm). Campus therefore filters the time-reversed
and conjugated X taps with a kernel that applies twice the inverse dispersion, and the rebuilt Y
filters carry the inverse dispersion once, as the X filters do.

The dispersion value of the rebuild is ``cd_held``, a copy of ``ctl_cd_target`` taken in every
cycle in which ``seq_eqa_init`` is high (0 after reset), and ``i`` and ``s`` follow from it as
for the dispersion start. Let ``e`` be the event cycle (``E + 8`` for a detected singularity,
the shift cycle for the code -8). From the X taps ``h = A >> 14`` of cycle ``e`` (the restored
taps when ``eqa_evt_diverge`` is high in cycle ``e - 1``) the unit forms the sources

* ``g_yx[u] = -conj(h_xy[30 - u])``
* ``g_yy[u] = conj(h_xx[30 - u])``, ``u`` = 0 .. 30,

and with the kernel ``k(n) = K[i][|n|]``, conjugated when ``s = 1``, for every output tap
``t`` = 0 .. 30 of both filters ``f``

``V_f[t] = sum over u = 0 .. 30 of g_f[u] k(t - u)``, exact,

``h_f[t] = clamp((V_f[t] + 1024) >> 11, -511, 511)`` for each part (arithmetic shift).

The new accumulators are ``h * 2^14 + 8192``, and 8192 for a tap outside the active count of
the write cycle. The write applies that count to the X filters as well, so a count that changes
in the write cycle loads zero outer taps in all four filters. At ``cd_held`` = 0 the kernel is
a band-limited spike and the result is close to the metro set.

The computation takes ``LR`` = 128 cycles at every ``P``. Cycles ``e`` to ``e + LR`` form the
rebuild window, the Y accumulators are written in cycle ``e + LR`` and the set is loaded in
cycle ``e + LR + 1``. The window runs in every mode, HOLD included. Within it:

* Every cycle is a flush, so no block updates the taps, the error power, the stable count or the
  convergence flag. The error power period, the stable count and the convergence flag restart as
  after ``seq_eqa_init``, and the singularity window restarts with the first beat presented
  after cycle ``e + LR``.
* A period that ends in a window cycle, ``e`` included, is not judged. It takes no snapshot, does
  not roll back and leaves the flag and the stable count as they are. ``eqa_sts_err_power`` and
  ``G`` take its result as for any period end.
* The X filters keep their accumulators, except that the active tap count still zeroes the taps
  it excludes, and the Y filters keep theirs until the write in cycle ``e + LR``. No load is made
  in cycles ``e + 1`` to ``e + LR``. A rollback with ``eqa_evt_diverge`` in cycle ``e - 1`` loads
  its set in cycle ``e`` as usual, and the rebuild then starts from the restored X taps.
* A singular verdict formed in the window is dropped.
* The snapshot is invalid from cycle ``e + 1``, and no snapshot is taken.
* ``fs_align_req`` is not taken, so the earliest shift cycle after a window is ``e + LR + 1``.

``seq_eqa_init`` in any cycle of the window, ``e`` included, ends the window in that cycle.
Nothing is written in cycle ``e + LR``, the start set is loaded in the cycle after
``seq_eqa_init`` as usual, and from then on blocks, tap shifts and the correlation window behave
as after any initialization. The event and the count of cycle ``e`` stand. ``rst_n`` also ends
the window, and no write or load follows.

A tap shift request that frame sync raises during a window was formed on the old Y output. When
a window that a detected singularity started ends with its write and ``fs_align_req`` is high in
that cycle ``e + LR``, the next request taken is handled as one with ``d = 0``: it moves nothing
and starts no rebuild, but is acknowledged and flushes as a shift does. A window started by the
code -8 acknowledges its own request (see Alignment).

The engine (``sbr_eqa_rebuild``) computes eight complex products per filter and cycle, a 10-bit
source tap times a 12-bit kernel entry, and takes four cycles per output tap, so the 31 output
taps of both filters take 124 cycles. The X taps of cycle ``e`` are copied into the snapshot
register, which is invalid during the window anyway, and the results shift into its Y half, from
where the write of cycle ``e + LR`` takes them. Metro builds none of this.

Alignment
---------

When the two equalizer outputs settle on symbol delays that differ by ``d`` symbols, frame sync
requests a tap shift that brings both to one delay. ``d`` is the frame position of output Y minus
that of output X, so for a positive ``d`` the Y output (filters yx and yy) lags and the X output
(filters xx and xy) leads, and for a negative ``d`` the reverse. With ``R = (NTAPS - 1) / 4`` (3 in
metro, 7 in campus) the lagging output is advanced by ``a`` symbols and the leading output is
delayed by ``b`` symbols:

.. list-table:: Tap shift for a skew ``d``
   :header-rows: 1

   * - ``|d|``
     - ``a``
     - ``b``
   * - 1 to ``R``
     - ``|d|``
     - 0
   * - ``R + 1`` to 7
     - ``(|d| + 1) >> 1``
     - ``|d| >> 1``

Both filters of the lagging output move by ``2a`` half-symbol positions towards tap 0, and both
filters of the leading output by ``2b`` positions towards tap ``NTAPS - 1``. For each real and
imaginary accumulator

``A'[t] = A[t + 2a]`` for ``t + 2a <= NTAPS - 1``, and ``A'[t] = 8192`` otherwise (lagging output),

``A'[t] = A[t - 2b]`` for ``t >= 2b``, and ``A'[t] = 8192`` otherwise (leading output),

so a filter with a move of 0 keeps its accumulators. Because tap 0 takes the newest sample, the
advanced output carries every symbol ``a`` symbols earlier and the delayed one ``b`` symbols
later, so both end on one delay. The fixed centre-tap delay of the
equalizer is thus given up for the moved outputs, which is the purpose of the shift. Up to ``R``
the leading output keeps its delay, so an output that settled on the centre tap (as with a
differential group delay) stays there, and the lagging one takes the same delay. Two outputs
whose main taps both lie inside the span differ by at most ``(NTAPS - 1) / 2`` symbols, and a
skew above ``R`` means that their main taps lie on both sides of the centre. Halving the move
then takes both to the tap midway between them (``b`` is ``a`` or ``a - 1``), which lies inside
the span. In metro this covers every skew that the 15 taps can hold. In campus ``R`` is already 7,
the largest skew that the 4-bit field carries, so the leading output never moves. Frame sync
requests skews from 1 to 7 in magnitude and the code -8. A request with ``d = 0`` moves nothing
but is otherwise handled like a shift.

The code -8 means that frame sync found the same training on both outputs, so that both carry one
source, usually at two delays that the zero-lag detector of the singularity section cannot see.
The shift cycle then takes the singularity path instead of the shift: ``eqa_evt_sing`` pulses in
that cycle, ``eqa_sts_sing_count`` increments at its end and the Y filters are rebuilt from the
X taps of that cycle, exactly as for a detected singularity. The X filters keep their
accumulators. Everything else in the list below applies as for a shift, except the acknowledge
in campus.

In campus the shift cycle ``a`` of a code -8 starts a rebuild window, and ``eqa_align_ack`` is
high in cycle ``a + LR`` (the write cycle) instead of ``a``, with ``eqa_align_index`` taken from
the last beat presented before cycle ``a + LR``. That is the first beat filtered with the rebuilt
set, which is loaded in cycle ``a + LR + 1``. No acknowledge is given in cycles ``a`` to
``a + LR - 1``, and frame sync holds its request until the acknowledge. When ``seq_eqa_init``
ends the window, the acknowledge is given in the cycle of ``seq_eqa_init`` instead, and the start
set serves the request.

The shift is made in cycle ``a`` (the shift cycle) when ``fs_align_req`` is high and
``eqa_align_ack`` and ``seq_eqa_init`` are low in cycle ``a - 1``, and neither
``eqa_evt_diverge`` nor ``eqa_evt_sing`` is high in cycle ``a``, ``a`` is not a kick cycle, and in
campus ``a`` is not a cycle of a rebuild window. Otherwise the request waits, and
frame sync holds it until the acknowledge. ``fs_align_skew`` is sampled in cycle ``a - 1``. In the
shift cycle:

* ``eqa_align_ack`` is high (for a campus -8, see above), and the accumulators take the shifted set
  through the same path as a rollback. ``seq_eqa_init`` in the shift cycle takes precedence and
  loads the start set, and the acknowledge is still given.
* The cycle is a flush (see Block selection and timing). The error power period, the stable count
  and the convergence flag restart as after a rollback, and the singularity window restarts.
* A divergent period ending in the shift cycle does not roll back.
* The snapshot becomes invalid from cycle ``a + 1``, and a snapshot due in cycle ``a`` or ``a + 1``
  is not taken, because it would hold the old delay.

The shifted set is loaded in cycle ``a + 1``, so the equalizer filters every beat presented on
``tr_*`` in cycle ``a`` or later with it. ``eqa_align_index`` is ``tr_index + W`` of the last beat
presented on ``tr_*`` before cycle ``a`` (0 when no beat came since reset), which is the tag of
the first beat filtered with the shifted set. As with a rollback, the active tap count is applied
in the same write, so an inactive tap of the loaded set is already zero. A singularity in cycle ``a + 1`` builds the Y
filters from the shifted X taps.

Reset
-----

``rst_n`` sets the accumulators to the spike and ``G`` to 16384, clears the separation verdict,
the history, the entry counters, the period, the level window and ``n``, the record of an
initialization before the first level, the correlation window,
the snapshot valid bit, the swap hold, both counts and every valid bit, sets ``cd_held`` to 0,
ends a rebuild window and restores the reset settings. No load pulse is issued, because
the equalizer resets to the same spike. The first input beat after reset can be accepted in
the first cycle.

The two stores, the per-entry step sizes and modulation, the snapshot and the pipeline data
registers have no reset and hold unknown values after it. An entry is read only by the block
of the beat that wrote it after reset, the snapshot is used only while it is valid and every
pipeline value is qualified by a reset valid bit, so none of them reaches an output. Every
output is defined from the first cycle after reset.

Assertions
----------

The bound checker ``sbr_eqa_chk`` checks that ``eqa_taps_load`` follows a used block exactly
``9 + LV`` cycles later, an initialization (a level start included), rollback, kick or tap shift
one cycle later, a metro singularity one cycle later or a campus rebuild exactly ``LR + 1``
cycles after its ``eqa_evt_sing``, and never comes otherwise or in cycles ``e + 1`` to ``e + LR``
of a rebuild window. It also checks that every tap sent lies within -511 .. 511, that inactive
taps are zero, that ``eqa_cmt_ack`` is a single-cycle pulse, that ``eqa_evt_diverge`` and
``eqa_evt_sing`` mark exactly the rollbacks and singularities (detected or requested with -8),
and that a level start comes at most once after reset.
