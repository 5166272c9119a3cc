Frame sync (sbr_fs)
===================

Frame sync finds the training sequence of the frame format in the carrier-phase output, resolves
the ambiguities that blind equalization and carrier recovery leave (polarization swap,
conjugation and the quadrant of each polarization), reads the transmitter frame number from the
pilots and publishes the frame grid to every post-interpolator unit. Its own output is the
carrier-phase stream with swap and conjugation applied. It never rotates by a quadrant: the
carrier-phase unit owns the quadrant and loads the published one into its unwrap counter.

Each input polarization is searched and tracked on its own, so a skew between the polarizations
is seen as two different frame positions. A skew of up to 7 symbols is removed by the adaptation
unit, which shifts the taps of the equalizer outputs on request, and a larger one is reported
instead of published. When both inputs carry the same training, the two equalizer outputs carry
one source, and frame sync asks the adaptation unit to rebuild the Y filters (see Alignment of
the polarizations).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``cpr_valid``, ``cpr_index``
     - in
     - 1, 32
     - Input beat valid and index of lane 0
   * - ``cpr_xi``, ``cpr_xq``, ``cpr_yi``, ``cpr_yq``
     - in
     - 12W each
     - ``W`` symbols per polarization, 512 is unit amplitude
   * - ``seq_fs_en``
     - in
     - 1
     - Search and tracking enable from the sequencer
   * - ``ctl_fs_lock_n``, ``ctl_fs_unlock_n``
     - in
     - 4, 4
     - Frames to lock and failed checks to lose lock (0 acts as 1)
   * - ``fs_valid``, ``fs_index``
     - out
     - 1, 32
     - ``cpr_valid`` and ``cpr_index`` delayed by 2 cycles
   * - ``fs_xi``, ``fs_xq``, ``fs_yi``, ``fs_yq``
     - out
     - 12W each
     - Input symbols delayed by 2 cycles, swap and conjugation applied
   * - ``grid_valid``, ``grid_load``
     - out
     - 1, 1
     - A grid is published, one-cycle pulse when it is published
   * - ``grid_start``, ``grid_frame``
     - out
     - 32, 16
     - Index of the first symbol of a frame and that frame's number
   * - ``grid_swap``, ``grid_conj``, ``grid_quad_x``, ``grid_quad_y``
     - out
     - 1, 1, 2, 2
     - Ambiguity state (see Ambiguity state)
   * - ``fs_sts_lock``
     - out
     - 1
     - Both polarizations locked at one position with a consistent state
   * - ``fs_sts_frnum_ok``
     - out
     - 1
     - The last frame-number read matched
   * - ``fs_sts_check_fail``
     - out
     - 16
     - Failed frame-number checks since reset, saturating
   * - ``fs_sts_pol_skew``
     - out
     - 12
     - Frame position of input Y minus that of input X, two's complement
   * - ``fs_evt_lost``
     - out
     - 1
     - One-cycle pulse when the grid is withdrawn after loss of lock
   * - ``fs_align_req``, ``fs_align_skew``
     - out
     - 1, 4
     - Tap shift request to the adaptation unit and the skew ``d`` to remove, two's complement,
       or -8 when both inputs carry one training
   * - ``eqa_align_ack``
     - in
     - 1
     - One-cycle pulse, the adaptation unit has shifted the taps
   * - ``eqa_align_index``
     - in
     - 32
     - Tag of the first beat filtered with the shifted taps, valid with ``eqa_align_ack``

All outputs are registers. ``fs_sts_pol_skew`` and the alignment ports are additions to the port
list of the architecture. The parameter ``NTAPS`` is the equalizer tap count of the variant (15
in metro, 31 in campus). The largest skew that is removed, ``D``, is ``(NTAPS - 1) / 2``, the
largest that two equalizer outputs with their main taps inside the span can have, capped at 7,
the largest of the 4-bit field. ``D`` is 7 in both variants.

Ambiguity state
---------------

Write ``x_X(n)`` and ``x_Y(n)`` for the transmitted symbols and ``j`` for the imaginary unit.
After the equalizer and the carrier-phase unit each input polarization carries one transmitted
polarization, possibly conjugated and rotated by a multiple of a quarter turn.

``grid_swap`` is 1 when input X carries the transmitted Y training (and input Y the X
training). Frame sync then exchanges the polarizations, so ``fs_x*`` carries transmitted X.
``grid_conj`` is 1 when the inputs are conjugated, and frame sync negates the Q component of
both output polarizations.

The quadrant fields use the convention of the carrier-phase unit and refer to the input
polarizations, ahead of swap and conjugation. The expected symbol ``e_X`` of input X is
``x_Y`` when ``grid_swap`` is 1 and ``x_X`` otherwise, conjugated when ``grid_conj`` is 1, and
``e_Y`` is formed the same way from the other polarization. With ``cpr_x`` and ``cpr_y`` the
complex input symbols (I + jQ), the inputs then satisfy

    ``cpr_x = j^grid_quad_x * e_X`` and ``cpr_y = j^grid_quad_y * e_Y``.

The carrier-phase unit adds ``grid_quad_x`` and ``grid_quad_y`` to the quadrant counters of its
own X and Y, which removes the rotation. A quadrant of 0 means no rotation.

Correlator
----------

Every input symbol component ``r`` is first quantized to

    ``q = clamp((r + 32) >>> 6, -7, +7)``

(arithmetic shift, so QPSK components read 6, 16QAM outer 7 and inner 3). The unit keeps the
newest 63 quantized symbols of each polarization across beats. For lane ``m`` of a beat tagged
``I`` the candidate frame start is ``S = I + m - 63`` and the correlator uses the 64 symbols
``S`` to ``S + 63`` of the same input polarization.

The training symbol ``n`` of sequence ``s`` (0 for training X, 1 for training Y) has the bit
pair ``(b0, b1)`` of the frame format and taps ``a_n = 1 - 2 b0`` and ``b_n = 1 - 2 b1``. With
``qI``, ``qQ`` the quantized components of symbol ``S + n``, the four sums over ``n = 0..63`` are

    ``A = sum a_n qI``, ``B = sum b_n qQ``, ``C = sum a_n qQ``, ``D = sum b_n qI``

(exact, 10 bits) and give the correlation with the sequence (``c = 0``) and with its conjugate
(``c = 1``):

===== ============ ============
``c`` real part    imaginary
===== ============ ============
0     ``A + B``    ``C - D``
1     ``A - B``    ``C + D``
===== ============ ============

Because the taps are signs, the correlator is built from adders only, in groups of 16 taps, and
takes 6 pipeline stages from the input port. For ``c = 0`` the result is ``sum r conj(t)`` and for
``c = 1`` it is ``sum r t``, so a matching input
gives a peak of about 768 (QPSK training) or 896 (16QAM frame) along one axis. Each of the four
pairs ``(s, c)`` gets a metric ``M = max(|re|, |im|)`` and a quadrant

* ``k = 0`` if ``|re| >= |im|`` and ``re >= 0``, ``k = 2`` if ``|re| >= |im|`` and ``re < 0``,
* ``k = 1`` if ``|re| < |im|`` and ``im >= 0``, ``k = 3`` if ``|re| < |im|`` and ``im < 0``.

The lane's state ``(s, c, k)`` is that of the pair with the largest metric, taken in the order
(0,0), (0,1), (1,0), (1,1) with a later pair replacing an earlier one only when strictly larger.
The lane is a *hit* when that metric is at least 448. Lanes of the first
``NFILL = ceil(63 / W)`` valid beats after reset are never hits (7, 4, 2 and 1 beats for ``P`` =
8, 16, 32, 64), because the history still holds reset data.

A hit with state ``(s, c, k)`` on input polarization ``p`` means that input ``p`` carries
training ``s``, conjugated when ``c = 1``, and that the input equals ``j^k`` times the
transmitted (``c = 0``) or conjugated transmitted (``c = 1``) symbol.

Tracking and lock
-----------------

Each input polarization has a tracker with the state HUNT, VERIFY or LOCKED, a frame position
``pos`` (12 bits), a state ``(s, c, k)``, a count of good frames and a count of failed checks.
The tracker handles the correlator beats in order. For a beat the *check lane* is the lane whose
candidate start has ``S mod 4096 = pos`` (at most one per beat), and the *first hit* is the
lowest lane that is a hit. A check *passes* when the check lane is a hit with the tracker's
``(s, c)`` and, in VERIFY, also its ``k``.

* HUNT: on a first hit, ``pos`` and the state are taken from that lane and the good count is 1.
  The tracker goes to LOCKED if the count has reached ``ctl_fs_lock_n`` and to VERIFY
  otherwise. The rest of that beat is not checked.
* VERIFY: a passing check increments the good count, going to LOCKED when it reaches
  ``ctl_fs_lock_n``. A failing check returns to HUNT, and the hits of that beat are not
  searched again, so the hunt starts with the next beat.
* LOCKED: a passing check clears the failure count and takes ``k`` from the check lane. A failing
  check increments the failure count, and when it reaches ``ctl_fs_unlock_n`` the tracker
  returns to HUNT. The quadrant is not compared here, because the carrier-phase unit rotates the
  stream once the grid is published.

Lock thus takes ``ctl_fs_lock_n`` consecutive frames with the training at one position and one
state, and loss takes ``ctl_fs_unlock_n`` consecutive failed checks.

The tracker decision for an input beat on the input port in cycle ``u`` is made in cycle ``u + 7``
and shows in the tracker states from cycle ``u + 8``. The trackers are *held* in every cycle in
which ``seq_fs_en`` is low or a tap shift is pending (see Alignment of the polarizations). In a
held cycle both trackers go to HUNT with both counts cleared, whatever beat is being decided,
and ``pos`` and the state keep their values. A beat whose decision cycle ``u + 7`` is held
is therefore ignored.

*Frame lock* is the condition that both trackers are LOCKED at the same ``pos`` with different
``s`` and equal ``c``. ``fs_sts_lock`` is a register: in cycle ``q + 1`` it shows the frame lock of
the tracker states of cycle ``q``. Lock is completed by the check of the ``ctl_fs_lock_n``-th
frame, whose check lane holds the last training symbol (frame position 63). With that beat on the
input port in cycle ``u``, ``fs_sts_lock`` rises in cycle ``u + 9``. When the frame-number read of
that frame is good, the grid follows in cycle ``t + 7`` (see Grid), with ``t`` the cycle of the
beat holding position 800 of that frame.

``fs_sts_pol_skew`` is registered in the same way. In cycle ``q + 1`` it is ``pos_Y - pos_X``
(mod 4096) when both trackers are LOCKED at different positions with different ``s`` and equal
``c`` in cycle ``q``, and 0 otherwise. No grid is published then. A positive value means the Y
training arrives later than the X training.

Frame-number read
-----------------

The reader runs in every frame of the position ``pos_X`` of the X tracker and uses the tracker
states of the moment. For lane ``m`` of an input beat tagged ``I`` the position is
``p = (I + m - pos_X) mod 4096``, and ``p`` in 64..800 with ``p mod 32 = 0`` is pilot
``i = p / 32 - 2`` (0 to 23). For each input polarization the known pilot ``t = a + jb`` is that
of pilot sequence X when the tracker's ``s`` is 0 and Y when it is 1, and

    ``v_p = Re( j^(-k) * r * (c ? t : conj(t)) )``

with the full 12-bit input ``r`` and the tracker's ``c`` and ``k``. Codeword bit ``i`` is 1 when
``v_X + v_Y < 0``. After the beat holding position 800 the frame number ``F`` is bits 0 to 15 of
the codeword and the read is good when the CRC of ``F`` equals bits 16 to 23. The read is valid
only if ``pos_X`` was the same when position 64 passed. Its frame start is ``I - p0`` for the beat
holding position 800, with ``p0`` the position of its lane 0.

Grid
----

The grid is published by the first valid and good read whose decision cycle (``t + 6`` below)
has ``grid_valid`` low, frame lock and ``seq_fs_en`` high. With ``L`` the frame just read:

* ``grid_start`` = start of frame ``L`` + 4096, the first symbol of frame ``L + 1``,
* ``grid_frame`` = ``F + 1`` (mod 2^16),
* ``grid_swap`` = ``s`` of the X tracker, ``grid_conj`` = ``c`` of the X tracker,
* ``grid_quad_x`` = ``k`` of the X tracker, ``grid_quad_y`` = ``k`` of the Y tracker.

``grid_load`` is high for one cycle and ``grid_valid`` rises in the same cycle, the 7th cycle after
the cycle in which the beat holding position 800 of frame ``L`` is on the input port (``t + 7``).
The decision is made in cycle ``t + 6`` from the frame lock, the tracker states and ``seq_fs_en``
of that cycle. ``fs_sts_frnum_ok`` is set in cycle ``t + 7``, and ``fs_sts_check_fail`` is not
changed, because the publishing read is not a check. At the end of cycle ``t + 7`` every tracker
that is LOCKED (with ``seq_fs_en`` high) sets ``k`` to 0, so input beats presented from cycle
``t + 7`` on are read with ``k = 0``. No other tracker field changes. The grid is published in the middle
of frame ``L`` so that the carrier-phase unit brings the quadrant in before frame ``L + 1``. This
holds when the carrier-phase unit applies the loaded quadrant to its output within 3,200 symbols of
``grid_load`` (49 cycles at ``P`` = 64). The grid fields stay constant while ``grid_valid`` is
high.

Output beats leaving in cycle ``t + 8`` or later carry the new swap and conjugation, and earlier
ones the previous setting (none after reset). The setting changes only at a publication.

While the grid is published every frame is read. A read fails when it is invalid, its CRC is
wrong, or ``F`` differs from the predicted number ``grid_frame + (start - grid_start)[27:12]``.
A failure increments ``fs_sts_check_fail`` and clears ``fs_sts_frnum_ok`` in cycle ``t + 7``, and
a good read sets it. The grid keeps the predicted numbering in every case.

A read is a check when ``grid_valid`` is high in its decision cycle ``t + 6``. This includes the
reads made after loss of lock while the grid waits for its withdrawal, among them the read of the
frame in which a tracker left LOCKED, whatever the tracker states. A failure decided in the last
cycle with ``grid_valid`` high is still counted, and ``fs_sts_frnum_ok`` then falls with the grid
whatever the result.

Loss of lock
------------

Loss of lock is seen in the first cycle ``q`` in which ``grid_valid`` is high and either
``seq_fs_en`` is low or a tracker state is not LOCKED. A tracker decision made in cycle ``u + 7``
counts from cycle ``u + 8``, when it shows in the tracker state. The unit then waits for the first
input beat on the input port in cycle ``q`` or later that holds the first symbol of a frame by the
grid. If that beat is on the input port in cycle ``t``, ``grid_valid`` and ``fs_sts_frnum_ok``
fall in cycle ``t + 2`` and ``fs_evt_lost`` is high in that cycle. When ``seq_fs_en`` was low in
cycle ``q`` the grid is withdrawn silently, without ``fs_evt_lost``. What happens to
``seq_fs_en`` and the trackers after cycle ``q`` changes neither the wait nor the pulse.

A tracker decision shows 8 cycles after the beat that holds the last training symbol, so the grid
falls at the start of the frame after the frame with the last failed check. The wait ends with
the withdrawal. A new grid can then be published by a new lock and read, and only a loss of lock
seen while that grid is published withdraws it. A read that completed while the previous grid
was still waiting can publish, because publication is decided in cycle ``t + 6``.

Output path
-----------

``fs_*`` is the input beat two cycles later. When swap is set the output X components are the
input Y ones and the reverse. When conjugation is set the output Q components are negated, with
-2048 becoming +2047. The valid pattern and tag pass unchanged.

Latency
-------

================================== ========= ============================================
Path                               Cycles    Symbols at P = 8, 16, 32, 64
================================== ========= ============================================
``cpr_*`` to ``fs_*``              2         18, 34, 66, 130
input beat to tracker state        8         72, 136, 264, 520
input beat to ``fs_sts_lock``      9         81, 153, 297, 585
beat holding position 800 to grid  7         63, 119, 231, 455
first frame symbol to grid drop    2         18, 34, 66, 130
================================== ========= ============================================

The tracker states seen by the reader for an input beat in cycle ``t`` are those of cycle
``t + 1``, which reflect the correlator beats of cycles up to ``t - 7``.

Reset
-----

Reset clears the trackers to HUNT, the grid and its fields, the applied swap and conjugation,
the counters, the history fill count, the alignment request and the tracker hold. The symbol history, the correlator and reader data
pipelines and the output data registers have no reset. The history is masked by ``NFILL`` and
every pipeline value is qualified by a reset valid bit, so stale contents never make a hit or a
read. ``fs_index`` and ``fs_xi`` .. ``fs_yq`` are unknown until the first ``fs_valid`` after
reset, and every other output is defined from the first cycle after reset. The unit accepts a
beat in the first cycle after reset.

Alignment of the polarizations
------------------------------

The two equalizer outputs can converge to symbol delays that differ by a whole number of symbols
(for example with 40 ps of differential group delay, 1.23 symbols), and one frame start cannot
describe both. Frame sync then sees both trackers LOCKED on different trainings (different ``s``,
equal ``c``) at positions that differ by the skew ``d = pos_Y - pos_X``, taken as a 12-bit two's
complement number. A positive ``d`` means that equalizer output Y lags output X by ``d`` symbols.
For ``1 <= |d| <= D`` frame sync asks the adaptation unit to bring both outputs to one delay. Up
to ``(NTAPS - 1) / 4`` symbols the lagging output is advanced by ``|d|``, and above it the
lagging output is advanced and the leading one delayed by half the skew each (see the Alignment
section of the adaptation unit). Frame sync then searches both polarizations again and publishes
the grid as usual. A larger skew is only reported on ``fs_sts_pol_skew``.

The request and its acknowledge follow these rules:

1. ``fs_align_req`` rises in cycle ``q + 1`` when in cycle ``q`` ``grid_valid`` is low,
   ``seq_fs_en`` is high, no shift is pending, ``eqa_align_ack`` and ``fs_align_req`` are low and
   either both trackers are LOCKED with the same ``s`` (then ``fs_align_skew`` takes -8) or both
   are LOCKED with different ``s``, equal ``c`` and ``1 <= |d| <= D`` (then
   ``fs_align_skew`` takes bits 3 to 0 of ``d``). ``fs_align_skew`` is set in the same cycle, and
   both hold until the acknowledge.
2. The adaptation unit shifts the taps and pulses ``eqa_align_ack`` for one cycle, called cycle
   ``a``, with ``eqa_align_index`` valid in that cycle.
3. ``fs_align_req`` falls in cycle ``a + 1``.

An acknowledge makes a shift pending, whether or not a request is high. Frame sync stores
``eqa_align_index`` as the fence ``F``. Beats tagged below ``F`` were filtered with the old taps,
and the first beat filtered with the shifted taps is tagged ``F``. The shift is pending from cycle
``a`` until the first input beat after cycle ``a`` whose tag is at or above the fence
(``cpr_index - F`` mod 2^32 below 2^31). With that beat on the input port in cycle ``u``, the
trackers are held in cycles ``a`` to ``u + 6``, and the search resumes with that beat, whose
decision is made in cycle ``u + 7``. The trackers thus ignore the input beats of cycles ``a - 7``
to ``u - 1``, which still carry the old delay. ``fs_sts_pol_skew`` returns to 0 in cycle
``a + 2``. A further acknowledge while a shift is pending replaces the fence and restarts the
wait.

The frame-number reader and the grid logic are not changed by a shift. No grid is published while
the positions differ, and the first grid after a shift is published by the normal lock and read
on the aligned stream.

Both trackers LOCKED on the same training means that both equalizer outputs carry one transmitted
polarization, usually at two delays. The zero-lag correlation of the adaptation unit's singularity
detector does not see such a pair, and a tap shift would only align the two copies. Frame sync
therefore requests with the code -8, which lies outside the skew range of both variants, and the
adaptation unit rebuilds the Y filters orthogonal to the X filters in the shift cycle, as it does
for a singularity. The acknowledge, the fence and the tracker hold are those of a shift, so both
polarizations are searched again on the rebuilt stream. The new Y output generally settles at
another delay, which a later request removes as a skew.

Assertions
----------

The bound checker ``sbr_fs_chk`` checks the output latency and index of ``fs_*``, that the grid
rises only with ``grid_load`` and stays constant while published, that ``fs_evt_lost`` comes with
the grid falling, and that the grid and tracker states stay legal. For the alignment it checks
that ``fs_align_req`` stays high with a constant ``fs_align_skew`` until ``eqa_align_ack``, falls
in the cycle after the acknowledge, and requests only skews from 1 to ``D`` in magnitude or the
code -8.
