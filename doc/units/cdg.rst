Dispersion coefficient generator (sbr_cdg)
==========================================

The generator computes the 256 frequency-domain coefficients of the bulk dispersion compensator
for a setting ``D`` in ps/nm, writes them into the compensator's idle coefficient bank and asks for a
bank swap. Setting changes are made in bounded steps with one bank fill and one swap per step. The
blind dispersion scan uses the same fill and swap path to try a range of candidates and keeps the
one with the strongest clock tone. The unit exists in the metro variant only.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``ctl_cd_target``
     - in
     - 16
     - Dispersion setting to reach, signed ps/nm
   * - ``ctl_cd_step_max``
     - in
     - 16
     - Largest step, signed ps/nm. Zero or negative means a single step. The control unit drives 0
       while its sequencer is in state CD.
   * - ``ctl_cd_step_gap``
     - in
     - 16
     - Least number of cycles from a swap acknowledge to the next swap request
   * - ``ctl_scan_start``, ``ctl_scan_stop``, ``ctl_scan_step``
     - in
     - 16 each
     - Scan range and step, signed ps/nm
   * - ``ctl_scan_dwell``
     - in
     - 16
     - Metric window per scan candidate in cycles
   * - ``seq_cd_load``
     - in
     - 1
     - One-cycle pulse, move to ``ctl_cd_target``
   * - ``seq_scan_go``
     - in
     - 1
     - One-cycle pulse, run the scan
   * - ``tr_tone_valid``, ``tr_tone_mag``
     - in
     - 1, 16
     - Clock-tone magnitude from timing recovery (unsigned), valid for one cycle per update
   * - ``cdc_active_bank``
     - in
     - 1
     - Bank in use by the compensator (not used by the generator)
   * - ``cdc_swap_ack``
     - in
     - 1
     - One-cycle pulse, the requested swap has taken effect and the old bank is idle
   * - ``cdg_wr_en``, ``cdg_wr_addr``
     - out
     - 1, 8
     - Coefficient write to the idle bank, address is the FFT bin ``k``
   * - ``cdg_wr_re``, ``cdg_wr_im``
     - out
     - 12 each
     - Coefficient, two's complement, amplitude 2,047
   * - ``cdg_swap_req``
     - out
     - 1
     - One-cycle pulse, swap the banks at the next block boundary
   * - ``cdg_sts_cd_current``
     - out
     - 16
     - Setting of the bank in use, updated on each swap acknowledge, 0 after reset
   * - ``cdg_sts_busy``
     - out
     - 1
     - A load or scan is in progress
   * - ``cdg_sts_scan_busy``
     - out
     - 1
     - A scan is in progress
   * - ``cdg_sts_scan_done``
     - out
     - 1
     - The last scan has finished, held until the next scan starts or reset
   * - ``cdg_sts_scan_best``
     - out
     - 16
     - Best candidate so far during a scan, the result after it, 0 after reset

Coefficients
------------

Inside the signal band the coefficient of bin ``k`` is the inverse of the channel's fibre
response, ``H_k = exp(+j*pi*lambda^2*D*f_k^2/c)``, with ``lambda`` = 1,550 nm, ``c`` = 299,792,458
m/s, ``f_k = k'*fs/256``, ``fs`` = 61.44 GHz and ``k' = k`` for ``k < 128``, ``k - 256`` otherwise.
Outside the band the phase continues along the tangent of the parabola at the band edge, so the
group delay stays at its band-edge value. The phase in turns is ``D*A*c(k')`` with

.. code-block:: text

   c(k') = k'^2                   for |k'| <= E
   c(k') = 2*E*|k'| - E^2         for |k'| >  E
   E     = 88

and ``A = lambda^2*fs^2/(2*c*65536)`` per ps/nm (with 1 ps/nm = 10^-3 s/m), so ``A`` =
2.3079967e-7.

The band edge ``E`` covers the transmitter's root-raised-cosine spectrum (edge at 0.6 times the
symbol rate, 76.8 bins) moved by a carrier frequency offset of up to 2.5 GHz (10.4 bins). A
full-band parabola gives group delays of up to 75 samples at 5,000 ps/nm, more than the 64 samples
of overlap on each side of a compensator block, and the response then wraps into the kept results.
With the tangent the largest group delay is ``2*E*D*A*256`` samples, 52 samples at 5,000 ps/nm.

The phase is kept in 32-bit accumulators with a weight of 2^-32 turn, and all phase arithmetic is
modulo 2^32. For a setting ``D`` (16-bit signed) the generator forms

.. code-block:: text

   CQ = 64964331                          round(A * 2^48)
   G  = (D * CQ + 2^15) >> 16             arithmetic shift, G*c(k') is the phase of bin k'

and then runs the recurrence over ``i`` = 0 to 255 (``k' = i - 128``), one bin per cycle:

.. code-block:: text

   phi   = 14784*G                        c(-128) = 2*88*128 - 88^2
   delta = -176*G                         slope below the band, -2*E*G
   repeat for i = 0 .. 255:
     issue bin k = (i - 128) mod 256 with phase phi
     phi   = phi + delta
     delta = delta + 2*G                  if 40 <= i <= 214
             delta + G                    if i = 39 or i = 215
             delta                        otherwise

which gives ``phi = G*c(k') mod 2^32`` for every bin without a multiply per bin. The step of ``G``
at ``i`` = 39 and 215 joins the slopes ``-176*G`` and ``176*G`` of the two lines to the slopes
``(2k' + 1)*G`` of the parabola. The bins are written in the order 128, 129, ..., 255, 0, 1, ...,
127. The top 16 bits of ``phi`` address the common sine and cosine table, so the written
coefficient is

.. code-block:: text

   cdg_wr_re = table cosine at (phi[31:22] + 0.5) * 2*pi/1024, amplitude 2047
   cdg_wr_im = table sine at the same angle

exactly as the table primitive defines it (quarter-wave entries ``round(2047*sin(2*pi*(i + 0.5)/
1024))``). For ``D`` = 0 every bin is ``(2047, 6)``, the first table entry.

Compared with the float law ``exp(+j*2*pi*D*A*c(k'))``, the phase of each written coefficient is
within 1/2048 turn plus 2^-18 turn (the rounding of ``CQ`` and ``G``), and ``|H_written -
2047*exp(+j*2*pi*D*A*c(k'))|`` is at most 7.5 for every ``D`` with ``|D|`` up to 32,767. The
signal quality that the compensator reaches with these coefficients is listed under Unit tests in
the document of the bulk dispersion compensator.

Steps
-----

A ``seq_cd_load`` pulse in an idle cycle latches ``ctl_cd_target`` and starts a load, and
``cdg_sts_busy`` is high from the next cycle, which is cycle 0 of the first step. When
``seq_cd_load`` and ``seq_scan_go`` arrive in the same idle cycle the load starts and the scan
request is ignored. Each step computes the next setting from the current one, reading
``ctl_cd_step_max`` live:

.. code-block:: text

   diff = target - current                       17-bit signed
   next = target                                 if step_max <= 0 or |diff| <= step_max
          current + step_max                     if diff > step_max
          current - step_max                     if diff < -step_max

A load always makes at least one step, so a load of the current setting refills the idle bank and
swaps to it. This is how the first load after reset makes the compensator's bank valid. A step then
takes these cycles, counted from the cycle in which the step is planned:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Action
   * - 0
     - ``next`` is computed
   * - 1
     - ``next * CQ`` is registered
   * - 2
     - ``G`` is registered
   * - 3
     - ``phi``, ``delta`` and ``2G`` are loaded
   * - 4 to 259
     - one phase per cycle
   * - 6 to 261
     - ``cdg_wr_en`` high, one bin per cycle
   * - 261 or later
     - the first cycle ``t`` with ``t - a >= ctl_cd_step_gap``, where ``a`` is the cycle of the
       previous ``cdc_swap_ack`` (the gap is read live, and after reset no ack counts as long
       ago)
   * - ``t + 1``
     - ``cdg_swap_req`` high for one cycle

The generator then waits for ``cdc_swap_ack``. In the cycle after the acknowledge
``cdg_sts_cd_current`` shows ``next``. If ``next`` equals the target (a ``seq_cd_load`` in the
acknowledge cycle counts with its new target) the load ends and ``cdg_sts_busy`` falls in that
cycle. Otherwise the next step is planned in that cycle. The first
step of a load is planned in the cycle after ``seq_cd_load``.

No write is made between a swap request and its acknowledge, and a request follows exactly 256
writes, one to each bin. A ``seq_cd_load`` during a load replaces the target from the next cycle,
and the stepping continues toward it after the step in progress. A ``seq_cd_load`` in cycle 0 of a
step therefore does not change that step's ``next``, which is computed from the old target. A
``seq_cd_load`` during a scan is ignored, and so is a ``seq_scan_go`` while the unit is busy.

Scan
----

A ``seq_scan_go`` pulse in an idle cycle starts a scan. From the next cycle, which is cycle 0 of
the first candidate's step, ``cdg_sts_scan_busy`` and ``cdg_sts_busy`` are high,
``cdg_sts_scan_done`` falls, and the candidate is set to ``ctl_scan_start``. For each candidate the
generator fills the idle bank with it in a single step (the step size is not applied), requests the
swap under the same gap rule and waits for the acknowledge. The metric window of the candidate
opens a settle time of ``SD`` cycles after the acknowledge (see Settle time), so that it holds only
tone updates computed from compensator output made with the candidate's bank. With the
acknowledge in cycle ``a``, the window is cycles ``a + SD`` to ``a + SD + ctl_scan_dwell - 1`` and
the candidate is judged in cycle ``a + SD + ctl_scan_dwell``. The metric is the sum of
``tr_tone_mag`` over the cycles of the window in which ``tr_tone_valid`` is high (32 bits,
saturating). A candidate becomes the best one when its metric is greater than that of every earlier
candidate, so the first candidate always counts and ties keep the earlier one. A new best candidate
is shown on ``cdg_sts_scan_best`` from the cycle after its judgement, so until the first candidate
is judged the output still holds the result of the previous scan (0 after reset). The first
candidate is always tried, even when it lies beyond ``ctl_scan_stop``.

The next candidate is the current one plus ``ctl_scan_step`` (17-bit signed arithmetic). It is
planned in the cycle after the acknowledge of the current one, so its fill of the idle bank runs
during the settle time and the window. Its swap request also waits for the judgement: the request
cycle ``t + 1`` of the step table needs, besides the gap, that the current candidate was judged
before cycle ``t``. A request therefore follows the previous acknowledge by max(263, ``SD +
ctl_scan_dwell`` + 2) cycles. The scan ends when the next value lies beyond ``ctl_scan_stop`` in
the direction of the step (above it for a positive step, below it for a negative one) or when the
step is zero. All scan registers are read once, at ``seq_scan_go``. After the last window the best
candidate, which ``cdg_sts_scan_best`` already shows, is planned in the cycle after the judgement
and loaded in a single step, and ``cdg_sts_scan_done`` rises and both busy flags fall in the cycle
after that last acknowledge.

Settle time
~~~~~~~~~~~

The compensator output feeds timing recovery directly, so the output word of the compensator in
cycle ``x`` is input block ``x`` of timing recovery. ``SD`` is the number of cycles from the
acknowledge to the first cycle from which every tone update reads only input blocks that the
compensator made with the new bank.

In the compensator (its document, Coefficient banks and Valid) the toggle closes cycle ``c_s =
a - Tc - 40``, with ``Tc = 64/P`` cycles per block. The first block fed with the new bank is block
``(c_s + 1 - K)/Tc``, and its first output word leaves in cycle ``c_s + 1 - K + LAT = a + F`` with
``F = LAT - K + 1 - Tc - 40``, the figure that the compensator's document gives from the
acknowledge to the first valid word after reset. Every output word before cycle ``a + F`` belongs
to a block of the previous bank and every word from cycle ``a + F`` on to a block of the new one
(``cdc_bank`` shows the tag), until the next toggle.

In timing recovery NCO block ``c`` interpolates samples ``2Pc - 2`` to ``2Pc + 2P + 5``, so it
reads input blocks ``c - 1`` to ``c + 1``. Its detector also takes the last interpolant of NCO
block ``c - 1`` (the straddling pair), which lies in input blocks ``c - 1`` and ``c``. The tone
update of a sub-block leaves in cycle ``u = c_last + Ttr + 3``, where ``c_last`` is its last NCO
block and ``Ttr`` the first-step offset (timing recovery document, Loop timing), and the sub-block
spans the ``8*NB`` NCO blocks up to ``c_last``. The update in cycle ``u`` therefore reads input
blocks ``u - Ttr - 3 - 8*NB`` to ``u - Ttr - 2``, and it is computed from new-bank words only when
``u - Ttr - 3 - 8*NB >= a + F``, that is from cycle ``a + SD`` on, with

.. code-block:: text

   SD = F + Ttr + 3 + 8*NB

.. list-table::
   :header-rows: 1

   * - P
     - ``F`` (cycles)
     - ``Ttr`` (cycles)
     - ``8*NB`` (cycles)
     - ``SD`` (cycles)
   * - 8
     - 56
     - 15
     - 64
     - 138
   * - 16
     - 51
     - 15
     - 32
     - 101
   * - 32
     - 48
     - 15
     - 16
     - 82
   * - 64
     - 47
     - 16
     - 8
     - 74

An update in cycle ``a + SD - 1`` would read the input word of cycle ``a + F - 1``, which belongs
to the last block of the previous bank. Sub-blocks are counted from the reset of timing recovery
and not from the swap, so ``SD`` is the smallest constant that is exact for every phase of the
sub-blocks against the acknowledge. The end of the window needs no margin, because the next swap
is requested only after the judgement. Because the window counts cycles, it holds
``ctl_scan_dwell/(8*NB)`` updates when the dwell is a multiple of ``8*NB``, 32 updates with the
reset dwell of 16384/P cycles at every P.

A testbench can check the rule cycle by cycle. For every cycle ``u`` of a window in which
``tr_tone_valid`` is high, ``cdc_bank`` in cycles ``u - Ttr - 3 - 8*NB`` to ``u - Ttr - 2`` must be
the bank that the candidate's swap made active, and every block on those words must have been fed
after that swap's toggle. The bound checker asserts that no tone update is added to the metric
earlier than ``SD`` cycles after the acknowledge.

Scan budget
~~~~~~~~~~~

The table gives the scan with the reset registers (59 candidates from -5,000 to 4,860 ps/nm, a
window of 2^14 symbols, a gap of 256 cycles) against the compensator's swap timing, as the model
check ``cdg_scan_budget`` of ``make test`` measures it with ``seq_scan_go`` in cycle 10 (the figures
are printed with ``MODEL_DEBUG`` set). The cycles of a candidate run from one acknowledge to the
next. Request is the lead of the next swap request after the acknowledge, which covers the fill
(the plan, the product and the 256 writes, 263 cycles), the settle time and the window. Swap is
the wait from the request to the acknowledge. The scan runs from ``seq_scan_go`` to the last
acknowledge.

.. list-table::
   :header-rows: 1

   * - P
     - Settle
     - Window and judgement
     - Request
     - Swap
     - Cycles per candidate
     - Scan (cycles)
     - Scan (symbols)
   * - 8
     - 138
     - 2,049
     - 2,188
     - 52
     - 2,240
     - 132,738
     - 1,061,904
   * - 64
     - 74
     - 257
     - 332
     - 41
     - 373
     - 22,572
     - 1,444,608

With the fill placed after the judgement instead, a candidate would take 2,504 cycles at P = 8 and
634 at P = 64, and the scan 1,184,400 and 2,413,440 symbols. At P = 64 the scan alone would then
exceed the 2^21 symbols of the acquisition budget.

The settle time lengthens the scan at P = 64 by 4,075 cycles (260,800 symbols) against the window
that opened in the cycle after the acknowledge. With that earlier window the scan runs of
``target4_p64`` (DP-QPSK at 12 dB, reset registers, seeds 1 and 2 of each scan point and seed 3 at
-3,700 ps/nm) reached their first frame within 1,400,384 symbols, so with the settle time they are
expected within 1,661,184 symbols, 435,968 below 2^21. This figure is derived, not measured.

The P = 64 runs without the settle time chose -3,640, 1,290 and 4,860 ps/nm for the channels at
-3,700, 1,200 and 4,900 ps/nm, the second nearest candidate at 1,200 ps/nm, while the first third
of each window at P = 64 still measured the previous candidate. The runs with the settle time are
given in the verification document (Results with the settle time of the scan window). The model
check ``scan_closed_loop_p64`` of ``make test`` scans eight candidates 170
ps/nm apart around -3,700, 1,200 and 4,900 ps/nm at P = 64 on a noiseless channel. With the settle
time it chooses the nearest candidate each time (-3,720, 1,180 and 4,880 ps/nm), and each of the 256
tone updates counted in the eight windows of a run reads only words of its candidate's bank.

At P = 8 the scan runs of ``target4`` (DP-QPSK at 12 dB, reset registers, one seed per point) with
the settle time reached their first frame after 1,204,288 symbols at -3,700 ps/nm, 1,201,528 at
1,200 ps/nm and 1,202,896 at 4,900 ps/nm. The scan chose -3,810, 1,290 and 4,860 ps/nm, the
second nearest candidate at -3,700 and 1,200 ps/nm, where the window that opened after the
acknowledge had chosen -3,640, 1,120 and 4,860 ps/nm. Every window counted 32 tone updates, none of
them from a block of another bank, and the first update of a window came 189 or 197 cycles after
the acknowledge.

Reset
-----

Reset returns the unit to idle with ``cdg_sts_cd_current`` = 0, no scan result and no swap pending.
A fill interrupted by reset leaves the idle bank partly written. The bank contents are undefined
after reset until a load completes, so the sequencer must issue ``seq_cd_load`` before traffic is
used. The gap counter starts saturated, so the first request after reset is not delayed.

The unit holds no register array, and every register except the table pipeline is reset.
``cdg_wr_re`` and ``cdg_wr_im`` are defined only while ``cdg_wr_en`` is high, and every other
output is defined from the first cycle after reset.
