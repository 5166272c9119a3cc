Carrier phase recovery (sbr_cpr)
================================

The unit estimates the carrier phase by a two-stage blind phase search over 32-symbol windows,
unwraps the estimates across windows with a quadrant counter, and removes the phase from the
symbols. Both polarizations carry the phase of one laser, so the search adds the metrics of the X
and Y windows and finds one phase for both, which halves the estimation noise. The fixed phase
difference between the two equalizer outputs is taken out by a slowly tracked offset of Y in
coarse steps, and the decision-directed equalizer removes the remainder. Each window is derotated with the estimate of the window before it, so the
latency does not depend on how the beats fall into windows. For the equalizer adaptation it returns,
for every symbol, the nearest constellation point rotated back into the equalizer output frame.
Once the frame grid is known, pilots reveal quadrant errors (cycle slips), which are corrected
after several consecutive pilots agree.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Description
   * - ``foe_valid``, ``foe_index``, ``foe_xi`` .. ``foe_yq``
     - 1, 32, W x 12 each
     - Input beats, frequency offset removed
   * - ``foe_phase``
     - W x 16
     - Phase the frequency offset unit removed from each lane
   * - ``grid_*``
     - see the common definitions
     - Frame grid and ambiguity state
   * - ``cmt_valid``, ``cmt_now``, ``cmt_frame``, ``cmt_mod``
     - 1, 1, 16, 1
     - Commit bus (modulation only is used)
   * - ``cpr_cmt_ack``
     - 1
     - Pulse when a scheduled modulation change takes effect
   * - ``seq_cpr_en``
     - 1
     - Level, enables estimation, unwrap and slip correction
   * - ``ctl_cpr_slip_n``
     - 3
     - Consecutive agreeing pilots that declare a slip (values below 3 act as 3)
   * - ``cpr_valid``, ``cpr_index``, ``cpr_xi`` .. ``cpr_yq``
     - 1, 32, W x 12 each
     - Output beats, carrier phase removed
   * - ``cpr_fb_valid``, ``cpr_fb_index``, ``cpr_fb_xi`` .. ``cpr_fb_yq``
     - 1, 32, W x 12 each
     - Decisions in the equalizer output frame
   * - ``cpr_phase_valid``, ``cpr_phase_x``, ``cpr_phase_y``
     - 1, 16, 16
     - Window phase reports for fine frequency tracking (both carry the shared estimate)
   * - ``cpr_sts_lock``
     - 1
     - Phase lock
   * - ``cpr_sts_slip_count``
     - 16
     - Declared slips on both polarizations, saturating
   * - ``cpr_evt_slip``
     - 1
     - Pulse for every cycle with at least one declared slip

Cycle numbers count from the cycle in which an input beat is presented (cycle 0). A register
written at the end of cycle t shows its new value in cycle t + 1. Phases are 16-bit, 2^16 per turn.

Latency
-------

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - ``foe_*`` to ``cpr_fb_*``
     - 19
   * - ``eq_*`` (input of the frequency offset unit) to ``cpr_fb_*``
     - 26
   * - ``foe_*`` to ``cpr_*``
     - 20 + H, with H = 256 / P + 4 (H is 36, 20, 12 and 8 and the latency 56, 40, 32 and 28
       at P = 8, 16, 32 and 64)
   * - Beat holding the last symbol of a window to its ``cpr_phase_valid``
     - 13

Both output streams carry the input valid pattern and index unchanged. The ``cpr_*`` stream waits
H cycles longer in a hold buffer, so that a cycle slip found from later pilots can still be undone
on it (see Pilots and cycle slips). The decisions for adaptation leave before that buffer.

Windows
-------

Window w holds the symbols with index 32w to 32w + 31 (index bits [31:5] equal w). A beat of W
symbols can finish up to E = P/32 + 1 windows (one at P = 8 and 16, two at P = 32, three at P = 64).
Symbols of a window that spans several beats are collected in a buffer. A window is estimated only
if all of its 32 symbols arrived after the last reset, so the first window after a reset in the
middle of a window is skipped.

Each symbol carries the modulation that is active for its lane (see Commit). For the search the
components are reduced to u = y >>> 2 (10-bit, arithmetic shift).

Phase search
------------

A coarse test phase t (16-bit) rotates a symbol with 9-bit constants
c = round(255 cos(2 pi t / 2^16)) and s = round(255 sin(2 pi t / 2^16))::

    rI = (uI * c + uQ * s + 64) >>> 7
    rQ = (uQ * c - uI * s + 64) >>> 7

which is close to half the symbol rotated by -t. The error of a component r is
``e = min(abs(abs(r) - L), 255)`` with L = 181 for QPSK and, for 16QAM, L = 243 if
``abs(r) >= 162`` and L = 81 otherwise. The symbol distance is eI^2 + eQ^2, and the window metric is the sum over the 32
symbols (22 bits, no overflow).

Let Mx(t) and My(t) be the metrics of the X and Y windows at coarse phase t, and K (5 bits, 32
coarse steps per turn) the offset of Y (see Polarization offset) that the unit holds in the cycle
in which the beat that completes the window is presented. The coarse phases are
tc(c) = 1024 (2c - 7) for c = 0 to 7
(odd multiples of pi/32 in the range +-7 pi/32). The coarse stage forms the joint metric J(c)
(23 bits)::

    J(c) = Mx(tc(c)) + My(tc((c + K) mod 8))

and keeps the c with the smallest J, the lowest c on a tie. Y is thus searched K coarse
steps (K pi/16) further on than X. Only the low three bits of K take part in the search, because
the metrics repeat every quarter turn. Let cy = (c + K) mod 8 and the quadrant of Y
k = floor((c + K) / 8) mod 4, which are the low three bits and the top two bits of the 5-bit sum
c + K.

The search also keeps the coarse winner of each polarization alone, cx for the smallest
Mx(tc(c)) and cy0 for the smallest My(tc(c)), each the lowest c on a tie. They do not take part in
the estimate and serve only the offset.

The fine stage does not rotate the symbols again. It takes the rotated components (rI, rQ) of X
at tc(c) and of Y at tc(cy) and turns them by the offsets d = 128 (2j - 7) for j = 0 to 7, with
constants a = round(256 cos(2 pi d / 2^16)) and b = round(256 sin(2 pi d / 2^16))::

    fI = (rI * a + rQ * b + 128) >>> 8
    fQ = (rQ * a - rI * b + 128) >>> 8

The errors and the metric of (fI, fQ) are formed as in the coarse stage for each polarization.
The stage adds the X and Y metrics of each j and keeps the j with the smallest sum, the lowest j on
a tie. The shared estimate is the index n = 8c + j and the Y estimate is n_y = 8cy + j, each from
0 to 63, which stands for the phase theta(n) = 128 (2n - 63), an odd multiple of 128 between
-8,064 and 8,064. The Y phase theta(n_y) lies k quarter turns below theta(n) + 2048 K, so Y takes
k quarter turns more (see Unwrap), and the Y phase is theta(n) + 2048 K (mod 2^16) in every case.

.. list-table:: Search constants, coarse (amplitude 255) and fine (amplitude 256)
   :header-rows: 1

   * - Stage
     - Index
     - Test phase or offset / 128
     - (c, s) or (a, b)
   * - Coarse
     - c = 0, 7
     - -56, 56
     - (197, -162), (197, 162)
   * - Coarse
     - c = 1, 6
     - -40, 40
     - (225, -120), (225, 120)
   * - Coarse
     - c = 2, 5
     - -24, 24
     - (244, -74), (244, 74)
   * - Coarse
     - c = 3, 4
     - -8, 8
     - (254, -25), (254, 25)
   * - Fine
     - j = 0, 7
     - -7, 7
     - (255, -22), (255, 22)
   * - Fine
     - j = 1, 6
     - -5, 5
     - (256, -16), (256, 16)
   * - Fine
     - j = 2, 5
     - -3, 3
     - (256, -9), (256, 9)
   * - Fine
     - j = 3, 4
     - -1, 1
     - (256, -3), (256, 3)

Unwrap
------

The unit keeps one quadrant counter Qu (2 bits) and the previous shared estimate n_prev.
Windows are unwrapped in index order. For a window with estimate n, and a previous estimate on
record::

    d = n - n_prev
    Qu = Qu - 1   if d > 32        (the estimate moved by more than pi/4)
    Qu = Qu + 1   if d < -32

A window without a previous estimate (the first after reset or after ``seq_cpr_en`` rose) leaves Qu
unchanged. The unit also keeps a correction counter Qc (2 bits) per polarization, which quadrant
loads and slip corrections change. The quadrant counter is shared, but the corrections are not,
because frame sync finds a separate quadrant for each output and a slip can turn one output alone.

The estimates are held in a history of 8 entries per polarization, addressed by w mod 8, each holding
a valid flag, an index and a quadrant. For window w the X entry holds (n, Qu(w)) and the Y entry
(n_y, Qu(w) + k), where Qu(w) is the counter after window w and k the quadrant of Y from the
search. The total phase of a polarization in window w is::

    Phi(w) = theta(index) + 16384 (quadrant + Qc)    (mod 2^16)

with the entry of that polarization and Qc taken at the time Phi is used (see below).

The history is written in cycle 12 after the beat that completes the window, and ``seq_cpr_en`` is
sampled for that window in the same cycle. It is reset to invalid.
A completed window without an estimate (a partial first window) writes invalid entries and
leaves Qu, n_prev and the offset as they are, and it is neither judged for lock nor reported. A window
completed while ``seq_cpr_en`` is low also writes invalid entries. In every cycle in which
``seq_cpr_en`` is low, Qu, Qc and the offset state are set to 0 and the previous estimate is
forgotten, and a quadrant load or a slip correction falling in such a cycle is lost.

Polarization offset
-------------------

The equalizer leaves its two outputs with a phase difference that the blind modulus algorithm
does not control, and the singularity recovery sets a new one. The offset K follows that
difference in coarse steps. Each window that writes valid entries adds its residual e (-4 to 3)
to a 10-bit signed accumulator A and counts the window::

    e = ((cy0 - cx - K + 4) mod 8) - 4

At the 64th window the unit sets K = (K + ((A + 32) >>> 6)) mod 32, which moves K by the mean
residual rounded half up, and clears A and the count. The update happens in cycle 12 after the
beat that completes the 64th window, with the history write, and windows of the same beat are
taken in index order. Every window of a beat is measured against the K held before that cycle, so
windows of later beats that were searched before the move are measured against the new value,
while a window of the same beat that follows the 64th is measured against K before the move and
is the first of the next 64. A beat finishes at most three windows, so at most one of them is the
64th. At P = 8 and 16 a beat finishes one window and the distinction does not arise. Windows
completed by beats presented from cycle 13 on are searched with the new K.

K is held over a whole turn, so that a move between 7 and 8 (or between 31 and 0) turns Y by
pi/16 like any other move. Held modulo 8, such a move would also turn Y by a quarter turn, which
after the quadrant load of the frame grid reads as a slip on Y.

Once the decision-directed equalizer runs, it turns the Y output onto the phase that the unit
uses for Y, so the residual settles near zero and K stays fixed. A change of K moves the Y phase
by pi/16 in one window, which the equalizer follows within its adaptation time.

Derotation
----------

Symbol i of window w is derotated with the entry of its polarization for window w - 1, read in
cycle 13 after its own beat, with Qc taken in that same cycle. For a valid entry with index n and
quadrant Q the phase is Phi = theta(n) + 16384 (Q + Qc), otherwise Phi = 0. The rotation factor
(C, S) is exact in the quadrant: with (K_c, K_s) = (round(2047 cos), round(2047 sin)) of theta(n)
and q = Q + Qc::

    q = 0: (C, S) = (K_c, K_s)       q = 1: (C, S) = (-K_s, K_c)
    q = 2: (C, S) = (-K_c, -K_s)     q = 3: (C, S) = (K_s, -K_c)

and (C, S) = (2047, 0) for an invalid entry. The derotated symbol is the shared complex multiply
``v = cmul(y, C - j S)`` with shift 11, round half up and symmetric saturation to +-2047. It is
ready in cycle 18 and becomes ``cpr`` after the hold buffer.

.. list-table:: Derotation constants (K_c, K_s) for theta > 0, amplitude 2047
   :header-rows: 1

   * - theta / 128
     - (K_c, K_s)
     - theta / 128
     - (K_c, K_s)
     - theta / 128
     - (K_c, K_s)
     - theta / 128
     - (K_c, K_s)
   * - 1
     - (2047, 25)
     - 17
     - (2003, 424)
     - 33
     - (1881, 807)
     - 49
     - (1688, 1158)
   * - 3
     - (2046, 75)
     - 19
     - (1992, 473)
     - 35
     - (1861, 852)
     - 51
     - (1659, 1199)
   * - 5
     - (2043, 126)
     - 21
     - (1979, 522)
     - 37
     - (1840, 898)
     - 53
     - (1629, 1239)
   * - 7
     - (2039, 176)
     - 23
     - (1966, 570)
     - 39
     - (1817, 943)
     - 55
     - (1598, 1279)
   * - 9
     - (2035, 226)
     - 25
     - (1951, 618)
     - 41
     - (1793, 987)
     - 57
     - (1566, 1318)
   * - 11
     - (2028, 275)
     - 27
     - (1936, 666)
     - 43
     - (1769, 1031)
     - 59
     - (1533, 1356)
   * - 13
     - (2021, 325)
     - 29
     - (1919, 713)
     - 45
     - (1743, 1074)
     - 61
     - (1500, 1393)
   * - 15
     - (2012, 375)
     - 31
     - (1901, 760)
     - 47
     - (1716, 1116)
     - 63
     - (1465, 1430)

A negative theta uses (K_c, -K_s) of -theta.

Decisions for adaptation
------------------------

The decision on each component v of the derotated symbol is sign(v) times the level, where the
level is 362 for QPSK, and for 16QAM 486 if ``abs(v) >= 324`` and 162 otherwise (sign(0) is +).
The decision (dI, dQ) is rotated back by
phi_b = Phi + foe_phase (16-bit, wrapping), where Phi is the phase used for the symbol above. With
(cb, sb) from the shared table (``sbr_sincos`` of phi_b)::

    fbI = (dI * cb - dQ * sb + 1024) >>> 11
    fbQ = (dI * sb + dQ * cb + 1024) >>> 11

These values never reach the saturation limit. The result is exactly what the shared complex
multiply would give, but it is formed from precomputed level products to save latency.

Window phase reports
--------------------

In cycle 13 after the beat that completes window w, the unit reports the unwrapped shared
estimate theta(n) + 16384 Qu(w) (mod 2^16) on both ``cpr_phase_x`` and ``cpr_phase_y`` with
``cpr_phase_valid``. The report leaves out Qc and the offset, because quadrant loads, slip
corrections and offset moves are not carrier motion, so a difference of two reports is the phase
change between them. Only windows with w mod R = 0 are reported (R = 1 at P = 8 and 16, R = 2 at
P = 32, R = 4 at P = 64), and only when the window has an estimate and ``seq_cpr_en`` is high, so
that there is at most one report per cycle and reports are 32R symbols apart.

Lock
----

A window with an estimate and a previous estimate is judged. Any other window, such as the first
estimated window after reset or after ``seq_cpr_en`` rose, is neither good nor bad and leaves both
counts as they are. A judged window is good when the unwrapped step of the shared estimate lies
within +-8 (+-pi/16), where the unwrapped step is d - 64 if the window decremented Qu, d + 64 if it
incremented Qu, and d otherwise. The unit counts
consecutive good windows and consecutive bad windows. ``cpr_sts_lock`` rises after 16 consecutive
good windows and falls after 8 consecutive bad windows. It is cleared by reset and while
``seq_cpr_en`` is low, and it changes in cycle 13 after the beat that completes the deciding window.

Quadrant load
-------------

The frame synchronizer measures the quadrant of the ``cpr_*`` stream against the known training
sequence and publishes it as ``grid_quad_x`` and ``grid_quad_y``: the ``cpr_*`` X symbols equal the
expected symbols (mapped through swap and conjugation) times j^grid_quad_x. On ``grid_load`` in
cycle c, the unit adds grid_quad_x and grid_quad_y to Qc of X and Y. The change shows from cycle
c + 1, so every beat presented in cycle c - 12 or later is derotated with the new quadrant. The frame synchronizer should therefore treat the quadrant
as resolved from the first frame that starts after grid_load. A quadrant of 0 leaves the stream
unchanged, so a repeated grid is harmless.

Pilots and cycle slips
----------------------

While ``grid_valid`` is high in cycle 0, the unit marks the pilots of the beat. For symbol i,
offset = i - grid_start (mod 2^32), the position p = offset[11:0] and the frame number
f = grid_frame + offset[27:12]. The symbol is pilot k = (p - 64) / 32 when p >= 64 and p mod 32 = 0.
The expected symbol of the X output is the transmitted pilot k of polarization Y if grid_swap is
set and of X otherwise. Its bits (b0, b1) come from the pilot sequence of the frame format, its Q
sign is inverted if grid_conj is set, and for k < 24 both signs are inverted if codeword bit c[k] of
frame number f is one. The Y output is treated the same way with the polarizations exchanged.

The quadrant of a point is 0 for (I >= 0, Q >= 0), 1 for (I < 0, Q >= 0), 2 for (I < 0, Q < 0)
and 3 for (I >= 0, Q < 0). For each pilot whose derotation used a valid entry the unit computes, in
cycle 19::

    o = (quadrant(v) - quadrant(expected) - (Qc_now - Qc_read)) mod 4

where v is the derotated pilot, Qc_read is the Qc used to derotate it and Qc_now is the current Qc,
including slips declared earlier in the same cycle. The difference discounts corrections made while
the pilot was in flight. Pilots of a polarization are handled in index order with a run counter and
a run offset:

* o = 0 clears the run.
* A non-zero o equal to the run offset with a run in progress increments the run.
* Any other non-zero o starts a run of 1 with that offset.

When a run starts, the unit notes the window of its first pilot, s = ((index of the pilot) >> 5)
mod 256. When the run reaches N = max(``ctl_cpr_slip_n``, 3), a slip is declared: Qc = Qc + o, the
run is cleared, ``cpr_sts_slip_count`` is incremented (saturating at 65,535) and ``cpr_evt_slip``
pulses in cycle 20. The corrected Qc shows from cycle 20, so later beats include it.
At most one slip per polarization can be declared in a cycle. When both polarizations declare in
the same cycle, as after a wrong step of the shared quadrant counter, the count rises by two
(saturating at 65,535) and ``cpr_evt_slip`` pulses once. A pilot is compared only when
``seq_cpr_en`` is high in its cycle 19, and every cycle with ``seq_cpr_en`` low clears the runs.
The quadrants of the derotated pilots are taken in cycle 18 and compared one cycle later, because
the pilot lanes are selected from the whole beat.

A slip moves the phase of whole windows, because every window is derotated with the estimate of
the window before it. The symbols from window s on that were derotated before the declaration are
turned back in the hold buffer. Each polarization counts its declared slips in a 2-bit generation
G and keeps the last two slips as records (G after the slip, s, o). A beat takes G of each
polarization at its history read in cycle 13. In cycle 19 + H the beat leaves the buffer, and for
each lane with window w = (index >> 5) mod 256 the unit sums the offsets o of the kept records
whose generation is 1 or 2 ahead of the beat's (mod 4) and for which (w - s) mod 256 < 128. The
symbol is multiplied by j^-sum (exact, by exchanging and negating components) and shows on
``cpr_*`` in cycle 20 + H. Records declared in cycle 18 + H or earlier are seen.

A beat presented up to H - 1 cycles before the beat that holds the deciding pilot is therefore still
corrected, and a beat presented H cycles or more before it leaves the buffer uncorrected. A run of N
pilots ends at most 32N - 1 symbols after the first symbol of window s. These symbols fill at most
V = floor((32N + P - 1) / (P + 1)) beats after the beat that holds that first symbol, so the slip
is undone on the whole of window s when at most H - 1 - V invalid cycles fall between the two
beats. The table gives that count. A run with more invalid cycles leaves the first beats of
window s turned on the ``cpr_*`` stream.

.. list-table:: Largest number of invalid cycles between the first beat of window s and the beat
   of the deciding pilot
   :header-rows: 1

   * - N
     - P = 8 (H - 1 = 35)
     - P = 16 (19)
     - P = 32 (11)
     - P = 64 (7)
   * - 3
     - 24
     - 13
     - 8
     - 5
   * - 4
     - 20
     - 11
     - 7
     - 5
   * - 5
     - 17
     - 9
     - 6
     - 4
   * - 6
     - 13
     - 7
     - 5
     - 4
   * - 7
     - 10
     - 5
     - 4
     - 3

Only the last two slips of a polarization are kept, so when three slips of a polarization are
declared while a beat waits, the first record is gone and the third is three generations ahead,
and only the second is undone on that beat.

The decisions for adaptation are not corrected and need not be, since they are rotated back by the
same phase that was used to make them.

Commit
------

The unit holds an active modulation (QPSK after reset) and one pending change. ``cmt_now`` in cycle
t makes ``cmt_mod`` the active modulation for every beat presented in cycle t + 1 or later and drops
any pending change. ``cmt_valid`` records (``cmt_frame``, ``cmt_mod``) as pending. With a pending
change and a valid grid, the unit computes the switch index i_sw = grid_start + 4096 *
sext(cmt_frame - grid_frame) (mod 2^32). A beat presented in cycle b can switch only when, in cycle
b - 1, a change was pending, ``grid_valid`` was high and none of ``cmt_valid``, ``cmt_now`` and
``grid_load`` was high. i_sw is then formed from ``grid_start`` and ``grid_frame`` of cycle b - 1
and the pending frame of that cycle, so a ``cmt_valid`` in cycle t can switch beats presented in
cycle t + 2 or later. Lane m of such a beat uses the pending modulation if (index + m - i_sw), read
as a signed 32-bit number, is zero or positive, and the active one otherwise. At the first beat that
has such a lane, presented in cycle b, the pending value becomes active for beats from cycle b + 1
on and ``cpr_cmt_ack`` is high in cycle b + 1 only. A ``cmt_valid`` in the switching cycle records
the new change as pending. A ``cmt_now`` in the switching cycle leaves the beat's lanes as computed,
sets the active modulation to ``cmt_mod`` and suppresses the acknowledge. ``cmt_now`` never pulses
the acknowledge.

Reset and enable
----------------

Reset sets the state of the unit to the values in the table. The window buffer, the hold buffer
and the delay line data have no reset and hold unknown values after it.

.. list-table:: State after reset
   :header-rows: 1

   * - State
     - Value
   * - History entries of both polarizations
     - invalid
   * - Quadrant counter Qu, previous estimate
     - 0, none on record
   * - Correction counters Qc of X and Y
     - 0
   * - Offset K, its accumulator A and its window count
     - 0, 0, 0
   * - Good and bad window counts, ``cpr_sts_lock``
     - 0, 0, low
   * - Pilot runs and run offsets of X and Y
     - 0
   * - Slip generations G and slip records
     - 0, invalid
   * - ``cpr_sts_slip_count``, ``cpr_evt_slip``
     - 0, low
   * - Window fill flags
     - empty
   * - Active modulation, pending change, ``cpr_cmt_ack``
     - QPSK, none, low
   * - Valid flags of the pipeline, the hold buffer and ``cpr_phase_valid``
     - low

A reset in mid-traffic therefore starts the search with K = 0 and learns the offset again from
the first 64 windows that write valid entries.

A window that uses window buffer contents from before the reset is
a partial window, which gets no estimate, and hold buffer and delay line data leave the unit only
with their reset valid flags. The index and symbol outputs of the ``cpr_*`` and ``cpr_fb_*``
streams are therefore unknown until their first valid beat after reset, and every other output is
defined from the first cycle after reset.
While ``seq_cpr_en`` is low the unit still derotates by the entries it has, which become invalid as
new windows complete, so after about eight windows the output is the input scaled by 2047/2048.

Verification
------------

The unit tests ``cpr_p8`` and ``cpr_p64`` run the same testbench at P = 8 and P = 64. The ``Cpr``
class of the reference model, stepped through DPI-C, gives every ``cpr_*``, ``cpr_fb_*`` and window
report bit-exactly, as well as lock, slip count, slip event and commit acknowledge in every cycle.
The stimulus is a framed DP-QPSK and DP-16QAM stream with the pilots and frame-number coding of the
frame format, one Wiener phase walk for both polarizations on top of a fixed phase difference of
2.3 rad between them, AWGN, random valid gaps and random ``foe_phase``. It covers blind operation before the
grid, a quadrant load from the grid, a swapped and conjugated link, quarter-turn and half-turn
slips on either polarization at a window boundary (with N = 3 and N = 5), a 4 MHz residual offset
that steps the quadrant counter, a scheduled switch to 16QAM, ``seq_cpr_en`` low and a reset in
mid-traffic. Three cases then drift the phase difference of Y to X by two coarse steps over 8,192
symbols after a quadrant load, so that K moves between 7 and 8, and require no symbol error and no
slip: first from 6.9 steps, then after a swap of the link in mid-traffic and after a conjugation
in mid-traffic. For each of these the grid is withdrawn, K is learnt again over 700 cycles and
the grid is loaded with the quadrants seen on the output. Further cases turn both outputs by a
quarter turn in the same window (two slips declared in one cycle, a count of two and one event
cycle), run N = 7 slips with the invalid cycles placed so that the beat of the deciding pilot
comes H - 1 cycles after the first beat of window s (no symbol error) and H cycles after it
(exactly the symbols of window s in that first beat stay turned), and reset the unit in
mid-traffic with K and the window count away from zero, after which K, A and the count must read
zero. K, A and the window count are also compared with the model after every clock edge, because
a difference in A shows on the outputs only when it changes a later move. At P = 32 and above the
test requires at least one window that follows an offset move in its own beat. The saturation of
the slip count is not reached by any test.

``cpr_p8``, ``cpr_p64`` and ``cpr_loop_p8`` pass with every window of a beat measured against the
offset held before it (``make test``). ``cpr_p64`` has 7 windows that follow an offset move in
their own beat, and it fails on the offset state when the model takes the offset as updated by an
earlier window of the same beat. At Es/N0 of about 20 dB (QPSK) and 29 dB (16QAM) the output had no
symbol error after the quadrant load, including across every slip. The test ``cpr_loop_p8`` runs
this unit in closed loop with the frequency offset unit (see its section) and compares it with the
same class in every cycle.
