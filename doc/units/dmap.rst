Soft demapper (sbr_dmap)
========================

The demapper turns the data symbols of every frame into 6-bit max-log LLRs scaled by the
reciprocal noise variance of each polarization, drops training and pilots, and packs the LLRs of
each frame into ``P``-slot beats on an AXI4-Stream port without TREADY. The frame position of
every lane comes from the frame grid and the lane's index tag. A frame is emitted whole or not
at all, except that a reset ends the frame in progress early (see Reset).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``fs_valid``, ``fs_index``
     - in
     - 1, 32
     - Input beat valid and index of lane 0
   * - ``fs_xi``, ``fs_xq``, ``fs_yi``, ``fs_yq``
     - in
     - 12W each
     - ``W`` symbols per polarization, 512 is unit amplitude
   * - ``grid_valid``, ``grid_start``, ``grid_frame``
     - in
     - 1, 32, 16
     - Frame grid
   * - ``cmt_valid``, ``cmt_now``, ``cmt_frame``, ``cmt_mod``
     - in
     - 1, 1, 16, 1
     - Commit bus (the unit reads the modulation only)
   * - ``dmap_cmt_ack``
     - out
     - 1
     - One-cycle pulse when a pending modulation becomes active
   * - ``m_axis_tdata``
     - out
     - 48P
     - ``P`` slots of 48 bits
   * - ``m_axis_tvalid``, ``m_axis_tlast``
     - out
     - 1, 1
     - Beat valid, last beat of a frame
   * - ``m_axis_tuser``
     - out
     - 10
     - Bit 0 first beat of a frame, bit 1 modulation (1 for 16QAM), bits 9:2 filled slots
   * - ``dmap_sts_nvar_x``, ``dmap_sts_nvar_y``
     - out
     - 16, 16
     - Noise variance of the last estimated frame, 32768 is unit energy

All outputs are registers.

Frame positions
---------------

The unit works with a held copy of the grid. In a cycle in which the held copy is empty and
``grid_valid`` is high, the copy takes ``grid_start`` and ``grid_frame``, for beats from the next
cycle on. Beats that arrive while the copy is empty are dropped. For lane ``m`` of a beat tagged
``I`` the offset is ``I + m - start`` (mod 2^32), the position is offset[11:0] and the frame
number is ``frame + offset[27:12]`` (mod 2^16). Positions 0 to 63 are training, positions that
are multiples of 32 from 64 on are pilots, and every other position is data. Data position ``p``
has the data index

    ``D = p - 63 - floor(p / 32)``

which runs from 0 (position 65) to 3,905 (position 4095).

A beat holds the first symbol of a frame when one of its lanes has position 0. At that lane the
unit decides the frame:

* If ``grid_valid`` is high in that cycle, the frame is emitted.
* If it is low, the frame is not emitted and the held copy is released, so the next grid is taken
  as above. A frame that already started is always completed with the held copy.

Data lanes of a beat always belong to one frame, the frame in progress at lane 0, because the
training run is longer than a beat (``W`` is at most 65).

Modulation and commit
---------------------

The active modulation is QPSK after reset. ``cmt_now`` in cycle ``t`` loads ``cmt_mod`` into the
active modulation and the modulation of the frame in progress and drops a pending commit, so every
beat presented on the input port in cycle ``t`` or later uses ``cmt_mod`` until the next change.
``cmt_valid`` in cycle ``t`` stores ``cmt_frame`` and ``cmt_mod`` as pending, replacing an older
pending value, and it is compared at the first symbol of every frame in a beat presented in cycle
``t`` or later.

At the first symbol of every frame (emitted or not, while the copy is held) the frame number
``F`` is compared with the pending frame ``C``. When a value is pending and ``F - C`` (mod 2^16)
is less than 2^15, the pending modulation becomes active and the pending value is cleared. A
commit whose frame has already passed thus takes effect at the next frame start. The frame takes
the active modulation after this step and keeps it to its end. When the beat holding the frame's
first symbol is on the input port in cycle ``N``, ``dmap_cmt_ack`` is high in cycle ``N + 2`` only.
A ``cmt_now`` in cycle ``N + 1`` leaves that switch and its acknowledge in place, and the frame then
takes ``cmt_mod``.

Noise variance
--------------

For every emitted frame and each polarization the unit sums over the frame's 3,906 data symbols
the squared distance to the nearest point of the frame's constellation. Per component ``v`` the
nearest level is

* QPSK: +362 if ``v >= 0``, else -362,
* 16QAM: +486 if ``v > 324``, +162 if ``0 <= v <= 324``, -162 if ``-324 <= v < 0``, -486 if
  ``v < -324``,

and the error magnitude is ``e = min(|v - level|, 511)``. The frame sum ``S`` of ``e_I^2 +
e_Q^2`` is at most 2,039,833,026 and fits 32 bits. The estimate is

    ``nvar = min(65535, floor(floor(S / 4096) * 34362 / 2^18))``,

the mean squared distance per symbol in units of 1/32768 of unit energy (8 input LSB squared).
``dmap_sts_nvar_x`` and ``dmap_sts_nvar_y`` take it 15 cycles after the cycle in which the beat
holding the frame's last data symbol is on the input port. They read 0 after reset.

Gains
-----

Each estimate gives three gains in 16 fraction bits, computed with unsigned integer arithmetic
and no divider (all shifts truncate):

#. ``n = max(nvar, 32)`` and ``e = floor(log2 n)`` (5 to 15).
#. ``mq = n * 2^(15 - e)`` (16 bits, top bit set) and ``i = floor(mq / 512) mod 64``.
#. ``t = T[i]`` with ``T[i] = round(65536 / (129 + 2i))`` (257 to 508).
#. ``c = 2^25 - mq * t`` and ``r = min(65535, floor(t * c / 2^18))``, about ``2^15 / (n / 2^e)``.
#. ``Gq = min(2^20 - 1, floor(362 r / 2^(e - 1)))``, ``Gm = min(2^20 - 1, floor(162 r / 2^(e
   - 1)))`` and ``Om = min(2^26 - 1, 162 Gm)``.

``Gq`` is ``362 / n`` and ``Gm`` is ``162 / n`` times 2^16. The saturations never act for ``n``
in range. Before the first estimate after reset the gains are those of ``nvar`` = 3277
(Es/N0 of 10 dB), ``Gq`` = 7239, ``Gm`` = 3239 and ``Om`` = 524718.

The LLRs of an emitted frame use the gains of the estimate made two emitted frames before it:
the latest estimate is set aside when an emitted frame ends, and the set-aside gains become the
frame's gains when the next emitted frame starts. The first two emitted frames after reset use
the gains of 3277. Frames that are not emitted change nothing.

LLRs
----

For each data lane of an emitted frame and each component ``v`` (12-bit, I gives bits b0 and b2,
Q gives b1 and b3) with the frame's gain ``G`` (``Gq`` for QPSK, ``Gm`` for 16QAM) and ``z = v *
G``:

===================== ================================================================
LLR                   value ``u`` before rounding
===================== ================================================================
QPSK b0, b1           ``z``
16QAM b0, b1          ``z`` if ``|v| <= 324``, ``2z - 2Om`` if ``v > 324``, ``2z + 2Om``
                      if ``v < -324``
16QAM b2, b3          ``|z| - 2Om``
===================== ================================================================

With unit energy at magnitude 512 these are the max-log LLRs times 2, so one LSB is half a
natural unit. The output is ``L = clamp(floor((u + 2^15) / 2^16), -31, +31)``. When ``L`` is 0 it
becomes +1 if the hard decision is 0 and -1 if it is 1, where the hard decision of b0 and b1 is
``v < 0`` and that of b2 and b3 is ``|v| <= 324``. ``L`` is positive when the bit is more likely 0
and its sign always matches the hard decision. Following the 16QAM map of the frame format, bit
b2 (b3) is 0 on the outer level 3 and 1 on the inner level 1, so a positive b2 or b3 LLR points
to the outer level.

Packing
-------

A slot holds one data symbol of both polarizations: the X LLR of bit ``k`` at ``[6k +: 6]`` and
the Y LLR at ``[24 + 6k +: 6]``. QPSK slots carry b0 and b1 and zeros in b2 and b3. Data index
``D`` of a frame goes to slot ``D mod P`` of the frame's beat ``floor(D / P)``, so a frame takes
``ceil(3906 / P)`` beats (489, 245, 123 and 62 for ``P`` = 8, 16, 32, 64). All beats hold ``P``
slots except the last, which holds ``(3905 mod P) + 1`` = 2 slots and zeros above. ``tuser[0]``
marks beat 0, ``m_axis_tlast`` the last beat, ``tuser[1]`` is the frame's modulation and
``tuser[9:2]`` the number of filled slots. Empty cycles carry zeros on every output.

The unit places the lanes of each input beat with a shift, not a crossbar. Within one beat the
data index of a data lane ``m`` is ``D0 + m - g_m``, where ``g_m`` (0 to 3) counts the multiples of
32 passed between lane 0 and lane ``m``, so a 4-to-1 selection closes the pilot gaps and a shift
by ``D0 mod P`` places the result across at most two output beats. The beats wait in a buffer of
8 beat registers and leave one per cycle in order.

Buffer bound. The input must not run ahead of the line: in any ``n`` cycles it carries at most
``P (1 + 2*10^-4) n + B`` symbols, where ``B`` (at most ``2W``) is what the elastic buffer can hold
above its average. At most 31 of every 32 symbols are data, so the beats completed in ``n``
cycles number at most ``0.969 (1.0002 n + B / P) + 1`` for the full beats, plus one partial last
beat per frame, which is at most ``n / 63 + 1``. The output takes one complete beat per cycle, so
the backlog of complete beats is at most ``0.969 B / P + 3``, which is 5 for every ``P``. With the
two beats being filled the 8 registers are never exceeded, and the bound checker asserts that at
most 6 complete beats wait. At ``P`` = 64 even a valid beat on every cycle cannot overflow,
because a beat holds at most 63 data symbols and a frame of 63 beats leaves in 62.

Timing
------

====================================================== ========= ===============================
Path                                                   Cycles    Symbols at P = 8, 16, 32, 64
====================================================== ========= ===============================
input beat to the output of a beat it completes        9         81, 153, 297, 585
beat with a frame's last data to its estimate          15        135, 255, 495, 975
beat with a frame's first symbol to ``dmap_cmt_ack``   2         18, 34, 66, 130
====================================================== ========= ===============================

An output beat leaves 9 cycles after the input beat that completes it, or later while earlier
complete beats wait. The unit has no feedback loop.

Reset
-----

Reset (``rst_n`` of the unit, which the datapath soft reset also drives) empties the buffer and the
pipeline, releases the held grid, makes QPSK active, drops a pending commit and loads the default
gains. ``m_axis_tvalid`` is low while reset is asserted. A frame whose first beat left the port
before the reset ends there without a beat with ``m_axis_tlast``, and its beats still in the buffer
or the pipeline are lost. The next beat on the port is the first beat of a frame, with
``m_axis_tuser[0]`` set, and the sink must discard the truncated frame when it sees it. The unit
accepts a beat in the first cycle after reset and emits nothing until it has seen the start of a
frame with a grid.
