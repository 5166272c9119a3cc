Control unit (sbr_ctl)
======================

The control unit holds the register file behind the AXI4-Lite port, the
shadow and active copies of the traffic-affecting settings with the commit
scheduler, the acquisition sequencer, the datapath soft reset, the status
counters and monitors, and the interrupt logic. It runs on the core clock
and is reset by the synchronized ``rst_n`` only. Every other unit is reset by
``dp_rst_n``, which the control unit drives. The register map is given in
the Register map section of the interface specification.

The unit contains these modules:

===================== ==================================================
Module                Work
===================== ==================================================
``sbr_ctl``           top level, soft reset, wiring
``sbr_ctl_axil``      AXI4-Lite slave, one transfer per direction
``sbr_ctl_regs``      register storage, read decode, interrupts
``sbr_ctl_frame``     current frame number, outage frame count
``sbr_ctl_commit``    pending and active settings, commit bus
``sbr_ctl_seq``       acquisition sequencer
``sbr_ctl_mon``       no-data and loss-of-signal counters, SNR monitor,
                      low-SNR count
``sbr_ctl_snr``       noise variance to SNR conversion
===================== ==================================================

Ports
-----

The unit has the ports of the top level that are not datapath streams. The
configuration outputs (``ctl_*``) are register fields and listed in the
register map. The others are:

.. list-table::
   :header-rows: 1
   :widths: 30 8 50

   * - Port
     - Dir
     - Meaning
   * - ``s_axil_*``
     - in/out
     - AXI4-Lite slave, 12-bit address, 32-bit data
   * - ``irq``
     - out
     - interrupt, registered
   * - ``dp_rst_n``
     - out
     - reset of every other unit, a register output
   * - ``seq_cd_load``, ``seq_scan_go``, ``seq_eqa_init``, ``seq_foe_go``
     - out
     - one-cycle sequencer pulses
   * - ``seq_tr_en``, ``seq_eqa_mode``, ``seq_eqa_track``, ``seq_foe_fine_en``, ``seq_cpr_en``,
       ``seq_fs_en``
     - out
     - sequencer levels
   * - ``cmt_valid``, ``cmt_now``, ``cmt_frame``, ``cmt_mod``, ``cmt_ntaps``, ``cmt_mu``,
       ``cmt_mu_track``
     - out
     - commit bus
   * - ``eq_cmt_ack``, ``eqa_cmt_ack``, ``cpr_cmt_ack``, ``dmap_cmt_ack``
     - in
     - one-cycle pulses, the unit switched to the committed settings
   * - ``tr_valid``, ``tr_index``, ``grid_valid``, ``grid_start``, ``grid_frame``
     - in
     - beat tag at the equalizer input and the frame grid
   * - ``grid_swap``, ``grid_conj``, ``grid_quad_x``, ``grid_quad_y``
     - in
     - ambiguity state published with the grid, read into FS_STATUS
   * - ``*_sts_*``, ``fe_nodata``, ``cdc_swap_ack``
     - in
     - unit status, read into registers and by the sequencer
   * - ``*_evt_*``
     - in
     - one-cycle unit events

AXI4-Lite slave
---------------

The slave has a 12-bit address and 32-bit data. Read and write channels are
independent. It holds one write address, one write data word and one read
address, and each channel accepts its transfer independently of the others,
so AW and W may arrive in either order or together.

In the timing below, edge *n* is the rising clock edge at which a handshake
completes (valid and ready both high before it).

* AWREADY is high whenever no write address is held. WREADY is high whenever
  no write data word is held.
* A write executes in the cycle in which both the address and the data are
  held and BVALID is low. The register changes at the end of that cycle and
  BVALID rises with it. With AW and W at edge *n* and BVALID low, the
  register takes the new value at edge *n* + 1 and BVALID is high after
  edge *n* + 1. The held address and data are released at the same edge, so
  AWREADY and WREADY are high again after edge *n* + 1.
* ARREADY is high whenever no read address is held. A read executes in the
  cycle in which a read address is held and RVALID is low. RDATA is sampled
  from the registers in that cycle and RVALID rises at its end. With AR at
  edge *n* and RVALID low, RVALID is high after edge *n* + 1.
* BVALID and RVALID, with BRESP, RDATA and RRESP, are held until BREADY or
  RREADY. A new address can be accepted while a response waits, but its
  access executes only after the response is taken. Nothing waits on the
  other direction, so no order of requests deadlocks.

A read and a write that execute in the same cycle on the same register are
ordered write after read: the read returns the value before the write. A read
executing in a later cycle returns the new value. Only writes have side
effects.

While ``rst_n`` is low, AWREADY, WREADY and ARREADY are low and BVALID and
RVALID are low. With ``rst_n`` rising between two edges of ``clk``, edge 0 is
the third rising edge after it (two synchronizer stages, then the first edge
that samples the synchronized reset high). The readies are high after edge 0,
so edge 1, the fourth, is the first at which AW, W or AR can complete. An
assertion of ``rst_n`` in the middle of a transfer drops every held address,
data word and response. The master must treat transfers outstanding at reset
as lost.

Responses are OKAY or SLVERR. SLVERR is returned for an unmapped address, a
write to a read-only register, and a refused commit (see below). A write
with SLVERR changes nothing.

Register file
-------------

Every register is a flop reset by ``rst_n``. Configuration fields drive the
unit inputs straight from the flops, so a write reaches a unit at the end of
the write cycle. The exception is ``ctl_cd_step_max``, which the sequencer
forces to 0 in state CD (see Acquisition sequencer). W1P bits produce a
one-cycle pulse in the cycle after the write executes. A datapath soft reset
does not change the register file and the port remains open through it.

Datapath soft reset
-------------------

Writing 1 to CTRL.SOFT_RST drives ``dp_rst_n`` low for exactly 16 cycles
(``DP_RST_CYCLES``), starting at the end of the write cycle. A further write
of SOFT_RST while ``dp_rst_n`` is low restarts the 16 cycles. ``rst_n`` low
forces ``dp_rst_n`` low asynchronously, and ``dp_rst_n`` rises after edge 0
together with the AXI readies. STATUS.DP_RST is high while a soft reset is in
progress.

In the first cycle in which ``dp_rst_n`` is high, after ``rst_n`` or a soft
reset, ``cmt_now`` is high with the active settings on ``cmt_mod``,
``cmt_ntaps``, ``cmt_mu`` and ``cmt_mu_track``, so that units returning to their defaults
take the active settings back. The end of a soft reset (not of ``rst_n``)
sets IRQ_STATUS.DP_RST_DONE. A soft reset while the sequencer is running
restarts acquisition (cause 3). The sequencer stays in its restart gap until
``dp_rst_n`` is high.

Current frame
-------------

The unit tracks the transmitter frame number of the symbols entering the
equalizer. With ``grid_valid`` high, on every ``tr_valid`` beat it computes

* offset = ``tr_index`` - ``grid_start`` (mod 2^28, only bits [27:0] are used),
* frame = ``grid_frame`` + offset[27:12] (mod 2^16),
* position = offset[11:0].

The result is registered two cycles after the beat. The current frame is
*known* once such a result arrived while ``grid_valid`` stayed high, and it
stops being known when ``grid_valid`` falls (FRAME.KNOWN shows whether a
grid has been seen, not this state).

Without a grid, and once any grid has been seen since ``rst_n``, the unit
counts frames from the core clock starting from the last computed frame and
position. Every cycle the position grows by P. When it passes 4095 it wraps
(modulo 4096) and the frame number increments one cycle later. This is the
nominal rate of 4096/P cycles per frame. It continues through a soft reset.
FRAME.ESTIMATED is high while this count is running. FRAME reads the current
frame, computed or counted.

Commit
------

Software writes SHADOW and then COMMIT with a frame number F. The write
captures F and the SHADOW fields as the pending commit. The pending copy is
independent of SHADOW, so SHADOW may be rewritten while a commit is pending.
Every other register takes a write at once, whether or not a commit is
pending, because only the SHADOW fields are frame-aligned.

A commit write is decided in the cycle in which it executes:

* IMM = 0 while no commit is pending: accepted (OKAY).
* IMM = 0 while a commit is pending: SLVERR, nothing changes. The pending
  flag clears in the cycle after the last acknowledgement, so a commit write
  executing in that cycle of the last acknowledgement is still refused.
* IMM = 1 with ``grid_valid`` low: accepted. See immediate commits.
* IMM = 1 with ``grid_valid`` high: SLVERR, nothing changes. An immediate
  change under a running grid would corrupt frames.

The pending commit carries an effective frame E, initially F. It is sent on
the commit bus when it is pending and not yet sent, the current frame is
known, ``grid_valid`` is high, ``dp_rst_n`` is high and ``cmt_now`` is not
being issued. With C the current frame in the sending cycle and
d = E - C (mod 2^16), the commit is late if OVERDUE is set, or d[15] is 1
(E has started or lies behind), or d < ``COMMIT_LEAD_FRAMES`` (2). A late
commit gets E = C + ``COMMIT_LEAD_FRAMES``. F may therefore be at most
2^15 - 1 frames ahead of the current frame. The unit then drives
``cmt_valid`` high for one cycle with ``cmt_frame`` = E and the pending
settings, sets SENT and clears the acknowledgement flags. A late send sets
CMT_STATUS.LATE and IRQ_STATUS.CMT_LATE. LATE stays set until the next
commit is accepted.

Each of eq, eqa, cpr and dmap pulses its ``*_cmt_ack`` when it switches. The
unit collects the pulses that arrive while SENT is set. In the cycle in
which the fourth arrives, the commit completes: PENDING and SENT clear at
the end of that cycle, CMT_APPLIED takes E with VALID set and IMM clear,
the active settings (ACTIVE) take the pending ones, and
IRQ_STATUS.CMT_DONE is set.

When ``grid_valid`` falls or a datapath reset begins, SENT and the
acknowledgement flags clear. The commit stays pending and is sent again,
with the rule above, as soon as the conditions to send hold again. A unit
that had already switched receives the same settings again, which does not
change its output. Note that a resend is evaluated against E, so a commit
whose frame passed during the outage is sent as late.

Overdue commits. While the frame is counted from the clock (no grid), a
pending commit is compared every cycle with the counted frame. When
E - C (mod 2^16) is 0 or has bit 15 set, OVERDUE is set in CMT_STATUS and
IRQ_STATUS.CMT_OVERDUE is set. OVERDUE is sticky until the commit
completes or is replaced, and an overdue commit is always sent late at
the first known frame after relock. This keeps a commit from waiting
2^16 frames when the outage is longer than 2^15 frames. The clock count
drifts from the transmitter by the sampling offset (200 ppm is one frame in
5,000), which can make a commit whose frame falls at the end of a long
outage take effect at most that many frames early.

A commit accepted while no grid has been seen since ``rst_n`` is held
pending without overdue tracking until a grid appears.

Immediate commits. An accepted immediate commit drops any pending commit
(PENDING, SENT, LATE and OVERDUE clear), loads SHADOW into the active
settings, sets CMT_APPLIED to frame 0 with VALID and IMM set, sets
IRQ_STATUS.CMT_DONE and restarts acquisition from SETTLE (cause 2).
``cmt_now`` is high with the new settings in the second cycle after the
write cycle. If ``dp_rst_n`` is low then, the single ``cmt_now`` at the end
of the datapath reset carries them instead. This is how settings needed to gain lock
(16QAM, for example) are loaded while no grid exists.

Commit during soft reset. A commit write during a soft reset is decided by
the same rules. ``grid_valid`` is low then, so an immediate commit is
accepted. A normal commit stays pending until the grid returns.

``cmt_mod``, ``cmt_ntaps``, ``cmt_mu`` (SHADOW.MU_ACQ) and ``cmt_mu_track``
(SHADOW.MU_TRACK) are registers. They hold the values
of the last ``cmt_valid`` or ``cmt_now`` and are meaningful only in the
cycle of a pulse. ``cmt_valid`` and ``cmt_now`` are never high together, and
``cmt_valid`` is never high while ``grid_valid`` is low.

Acquisition sequencer
---------------------

The sequencer has the states below. STATUS[3:0] reads the state.

===== ======== =================================== ================================
Value State    Action on entry                     Leaves when
===== ======== =================================== ================================
0     IDLE     all outputs off                     ACQ_START, immediate commit
1     SETTLE   none                                settle time, see below
2     CD       ``seq_cd_load``, or ``seq_scan_go`` load: ``cdg_sts_busy`` low,
               with SCAN_EN                        scan: ``cdg_sts_scan_done``
3     TR       ``seq_tr_en`` rises                 ``tr_sts_lock``
4     CMA      ``seq_eqa_init``, mode CMA          ``eqa_sts_converged``
5     FOE      ``seq_foe_go``                      ``foe_sts_coarse_done``
6     CPR      ``seq_cpr_en``, ``seq_foe_fine_en`` ``cpr_sts_lock``
7     FS       ``seq_fs_en``, mode DD              ``fs_sts_lock``,
                                                   ``fs_sts_frnum_ok`` and
                                                   ``eqa_sts_converged``
8     RDE      mode RDE (16QAM, RDE_DWELL not 0)   RDE_DWELL
9     TRACK    mode DD, IRQ ACQ_LOCKED             faults only
===== ======== =================================== ================================

The campus variant goes from SETTLE to TR. From FS the sequencer goes to
RDE if the active modulation is 16QAM and RDE_DWELL is not 0, and to TRACK
otherwise. With the reset RDE_DWELL of 0, DD therefore follows CMA for 16QAM
as well (see Decision-directed start). An output that the adaptation does
not judge converged never enters TRACK. FS then times out and restarts from
CMA.
``seq_cd_load``, ``seq_scan_go``, ``seq_eqa_init`` and ``seq_foe_go`` are
one-cycle pulses in the first cycle of their state. In the metro variant
``seq_cd_load`` is also pulsed in the cycle after an accepted write to
CD_TARGET, when the state is TR or later, or CD without SCAN_EN. The
coefficient generator then steps from its current setting to the new target
while traffic continues, and a write during a load replaces the target of
that load. A write in IDLE or SETTLE only takes effect on entry to CD.

Loads in CD are not stepped. In the metro variant ``ctl_cd_step_max`` is 0
in every cycle in which the state is CD and carries CD_STEP.STEP_MAX in
every other cycle. The generator reads the step limit when it plans each
step, so the load on entry to CD, and a load started by a write in CD, go
to the target in a single step whatever STEP_MAX is. No traffic flows in
CD, and stepping would break the acquisition budget (a load to
±5,000 ps/nm at the reset STEP_MAX would take 100 steps). Loads started in
TR or later are stepped with STEP_MAX.

The levels are functions of the state rank R, which is the state value, or
the state value minus one during a restart gap:

=================== ===============================================
Output              Value
=================== ===============================================
``seq_tr_en``       R >= 3
``seq_eqa_mode``    HOLD for R < 4, CMA for 4 to 6, DD for 7 and 9, RDE for 8,
                    CMA for 7 while the blind flag is set
``seq_foe_fine_en`` R >= 6
``seq_cpr_en``      R >= 6
``seq_fs_en``       R >= 7
=================== ===============================================

Time unit. The sequencer times of SEQ_TO0 to SEQ_TO4 and EQA_CFG.DIV_WINDOW
count in units of 2,048 symbols, that is U = 2048 / P core clock cycles
(256 at P = 8, 128 at P = 16, 64 at P = 32 and 32 at P = 64). U is a power
of two, so a time T is compared as T x U cycles with a shift. The step timer
still counts cycles, and SEQ_MIN_DWELL, SEQ_RESTART_GAP and LOS_CFG stay in
cycles, as do the dispersion step gap and the scan dwell.

Blind flag. A singularity in FS (``eqa_evt_sing`` in a cycle in which the state is FS outside a
restart gap) sets the blind flag at the end of that cycle, and every later cycle in which
``eqa_sts_converged`` is high clears it at its end, unless a new singularity sets it in the
same cycle. A restart, a completed step and ACQ_STOP clear it in the cycle in which they take
effect. The singularity rebuilds the Y filters from the X filters, and in campus the rebuilt
output carries the dispersion a second time (see the adaptation unit). Decisions on such an
output are mostly wrong, and in the closed-loop runs of the reference model DD did not pull it
in within the FS time-out, while CMA mostly did within several thousand cycles. The flag is only
set in FS, because CMA is the mode of the earlier states and TRACK keeps DD to hold the published
grid.

Step-size gear. ``seq_eqa_track`` is low in every state but TRACK. In
TRACK it rises in the cycle after the first cycle in which the sequencer is
outside a restart gap, the step timer is at least max(16, TRACK_DWELL x U)
and ``eqa_sts_converged`` is high. It then stays high until the state
changes, and a restart or ACQ_STOP clears it in the cycle in which it takes
effect. While it is high the adaptation unit steps DD blocks with the
tracking step that it derives from MU_TRACK instead of MU_ACQ. With the
reset steps, DD at MU_ACQ settles its signal modes within about 256 cycles
at every ``P``, because it settles in a number of blocks rather than
symbols. TRACK_DWELL therefore resets to P / 2, which is 1,024 cycles at
every ``P``, and the gear shifts after about four time constants. A rollback
does not change the gear.

A dispersion load also takes the gear back. ``seq_eqa_track`` falls in the
cycle after every cycle in which ``cdg_sts_busy`` is high, and it rises
again only under the rule above with one more condition: with *b* the last
cycle in which ``cdg_sts_busy`` was high, the cycle *c* that meets the rule
must also have c - b > TRACK_DWELL x U. The gear then rises in cycle c + 1.
After reset no load counts as recent. Each bank swap of a stepped load
leaves ISI that DD at the tracking step (16 times slower than MU_ACQ with the
reset steps at P = 8, and 4 times for 16QAM) removes only over one to several
thousand cycles, longer than the spacing of the steps. The residual then grows
from step to step and causes errors at 16 dB, so the whole load and
TRACK_DWELL x U cycles after its last swap are adapted with MU_ACQ.

Step timing. A step timer counts the cycles in the state, 0 in its first
cycle. A step completes at the end of the first cycle in which the timer is
at least 16 (``SEQ_MIN_DWELL``, to ignore status left over from before the
entry pulse) and its condition holds, so a step whose condition holds on
entry lasts exactly 17 cycles. In RDE the condition is
timer >= RDE_DWELL x U, so RDE lasts RDE_DWELL x U + 1 cycles. In CD with SCAN_EN, the condition is that
``cdg_sts_scan_done`` has been seen high at a timer value of 2 or more. A step whose time-out field T is not zero times
out at the end of the first cycle in which the timer is at least T x U and
the step does not complete. A write that lowers T below the running timer
therefore times the step out in the first cycle in which the new value
applies. The CD step uses SCAN_TO with SCAN_EN and CD_TO otherwise.

Settle time. In SETTLE the condition is ``fe_nodata`` low and
timer >= SETTLE x U. The timer restarts from 0 after every cycle in which
``fe_nodata`` is high and the run of consecutive ``fe_nodata`` cycles ending
in that cycle is at least LOS_CFG cycles long (LOS_CFG not zero). The run is
counted in every state, and a run that began before SETTLE or in the restart
gap counts in full. A shorter run leaves the timer counting through it. A
front end that drops a valid now and then therefore still acquires, while
an outage holds the timer at 0 from the cycle after the first cycle in which
its run is at least LOS_CFG up to and including the first cycle with data.
With LOS_CFG = 100 and SETTLE = 1, for example, a run of 99 cycles does not change the timer, and
a run of 100 restarts it at the end of its last cycle. If ``fe_nodata`` then
stays low, SETTLE completes at the end of cycle U + 1 after the run (the
257th at P = 8).
With LOS_CFG = 0 (loss of signal disabled) no run restarts the timer, and
SETTLE completes at the end of the first cycle with ``fe_nodata`` low in
which the timer is at least max(16, SETTLE x U).

Restarts. A restart to state S enters S through a gap of 4 cycles
(``SEQ_RESTART_GAP``) in which the outputs follow rank S - 1, so every unit
of step S and later sees its enable fall. A fault taken in cycle f shows S
in STATUS from cycle f + 1. The gap is cycles f + 1 to f + 4, and cycle
f + 5 holds the entry pulse of S with the step timer at 0. While
``dp_rst_n`` is low the gap holds its last cycle, and it ends with the
first cycle in which ``dp_rst_n`` is high. Every
restart increments SEQ_INFO.RESTARTS, records the cause, the state at the
time and S, and sets IRQ_STATUS.ACQ_RESTART. A time-out also sets
IRQ_STATUS.ACQ_TIMEOUT. ACQ_STOP returns to IDLE at once without a gap and
records nothing.

================================== ================= ============
Fault                              Acts in states    Restart from
================================== ================= ============
ACQ_START (cause 1)                all               SETTLE
immediate commit (cause 2)         all               SETTLE
soft reset (cause 3)               all but IDLE      SETTLE
loss of signal (cause 7)           CD to TRACK       SETTLE
time-out in CD or TR (cause 4)     CD, TR            SETTLE
time-out in CMA                    CMA               TR
time-out in FOE                    FOE               CMA
time-out in CPR                    CPR               FOE
time-out in FS                     FS                CMA
loss of frame lock (cause 5)       RDE, TRACK        FOE
divergence not cured (cause 6)     FOE to TRACK      CMA
adaptation not converged (cause 9) TRACK             CMA
low SNR (cause 8)                  TRACK             CMA
================================== ================= ============

When several faults meet in one cycle, the first row of the table wins
and ACQ_STOP wins over all of them. A fault during a gap acts as in the
state shown. The low-SNR fault exists only while HEALTH.RESTART_EN is set
(see Low-SNR health condition).

Decision-directed start. RDE decides the radius of each output from its
own magnitude. At the operating point of 16QAM (Es/N0 13.9 dB for a BER of
1e-2) the magnitude spread puts about 16% of the outer-ring symbols below the
1.4 threshold and about 9% of the middle-ring symbols on each side of theirs.
The net pull lowers the gain, a lower gain moves more outer symbols inside,
and the loop runs away (to a gain of about 0.82 in the top-level run), after
which the carrier-phase search loses lock. DD after CMA has no such loop,
because the carrier phase locks on the CMA output first and DD decides on the
whole grid with the gain of the Decision-directed gain section of the
adaptation unit. RDE_DWELL therefore resets to 0, which leaves RDE out, and
RDE is kept for links with enough SNR margin. Acquisition to the first LLR
frame stays within the 2^18-symbol budget (see the results of the
verification document).

DD starts in FS rather than TRACK. The carrier phase is locked when FS is
entered, and the decisions return to the equalizer frame through the same
phase that produced them, so a quadrant that frame lock has not resolved yet,
or a slip of the unwrap, leaves the DD error unchanged. The time that frame
lock takes (three frames or more) is then spent converging DD and its gain.

Loss of signal is declared at the end of the first cycle in which the run
of consecutive ``fe_nodata`` cycles ending in that cycle is at least LOS_CFG
(not zero). A run declares once. A run that is already longer than a newly
written LOS_CFG declares in the first cycle in which the new value applies,
and a later write of a lower value during the same run declares nothing
more. In the next cycle the sequencer takes the fault. With loss of signal
declared in cycle d, IRQ_STATUS.LOS reads as set from cycle d + 2.
STATUS.LOS reads 1 from the cycle after the declaration through the first
cycle in which ``fe_nodata`` is low, and 0 from the next cycle.

Loss of frame lock is an ``fs_evt_lost`` pulse. A divergence is not cured
when an ``eqa_evt_diverge`` pulse follows the previous one by fewer than
EQA_CFG.DIV_WINDOW x U cycles (pulses in cycles c and c + d with
d < DIV_WINDOW x U). The record of the previous divergence is cleared by
every restart.

The not-converged fault watches ``eqa_sts_converged`` in TRACK. A run
counter counts the consecutive cycles in TRACK outside a restart gap in
which ``eqa_sts_converged`` is low. It clears at the end of every cycle in
which ``eqa_sts_converged`` is high, the state is not TRACK or a restart gap
runs. The fault is taken at the end of the first cycle in which the run,
counting that cycle, is at least SEQ_TO2.CMA_TO x U, so with
``eqa_sts_converged`` low in TRACK from cycle a on, the fault is in
cycle a + CMA_TO x U - 1. CMA_TO = 0 disables the fault as it disables the
CMA time-out. The fault is not a time-out and does not set
IRQ_STATUS.ACQ_TIMEOUT.

Counters and monitors
---------------------

CNT_NODATA counts cycles with ``fe_nodata`` high and saturates at
2^32 - 1. CNT_SWAP counts ``cdc_swap_ack`` pulses and saturates at 65535.
Both, and SEQ_INFO.RESTARTS, are cleared by CTRL.CNT_CLEAR, which also
pulses ``ctl_fe_ovr_clear`` for one cycle. The unit counters
(rollbacks, singularities, slips, check failures, overrange) are read
straight from the units.

MON_SNR converts each noise variance N (16 bits, unsigned, in units of
1/32768 of the unit symbol energy) into an SNR in units of 1/16 dB with a
signal reference of 2^15:

* N = 0 gives 0x7FFF.
* e is the position of the most significant 1 of N (0 to 15) and m is the
  four bits of N below it, zero-filled below bit 0, that is
  m = ((16 N) >> e) - 16.
* L = 16 e + m approximates 16 log2 N.
* x = 16 x 15 - L and SNR = (771 x + 128) >> 8 with an arithmetic shift,
  as a 16-bit two's complement value. 771/256 approximates 10 log10 2.

The result is within 0.5 dB of 10 log10(2^15 / N).

Over every N from 1 to 65535 the result lies between 0.021 dB below and 0.476 dB above
10 log10(2^15 / N), and it is never lower by more than the 1/32 dB of the final rounding.

Monitor accuracy
~~~~~~~~~~~~~~~~

MON_NVAR and MON_SNR report the SNR at the decision point, which sets the margin of the link. The
reference of a reading is the decision-point SNR of its frame and polarization. Over the 3,906
data symbols of the frame, the transmitted symbols are scaled by the real least-squares factor g
against the demapper input (g is 1 at unit energy). The reference is the unit symbol energy times
g^2, divided by the mean squared distance between the demapper input and the scaled symbols. The
receiver's own noise (ADC quantization, equalizer noise enhancement, residual phase error) is thus
part of the reference and not an error of the monitor. The decision-point SNR cannot be measured
at the ports, so the table also bounds a reading against the Es/N0 of the channel at the ADC ports.
Below that Es/N0 the bound allows the receiver loss (channel Es/N0 minus decision-point SNR)
together with the spread of a reading, and the loss is largest for DP-16QAM at 22 dB on the campus
build. Above it the bound allows the nearest-point bias and the spread of a reading at the bottom
of each range, together with a demapper input below the nominal level in the first frames read.
On the campus build at P = 64 that level is up to 10% low at DP-QPSK 7.3 dB in the fourth frame
after TRACK, which moves a reading by up to 0.9 dB (-20 log10 g, see below), and it settles over
the following frames. The port readings in the verification document cover both ends of each
range on the metro build at P = 8 and the campus build at P = 64 and lie within both bounds.

The estimate is the mean squared distance to the nearest constellation point over the same
symbols (see the demapper). One reading of one polarization therefore has a relative standard
deviation of 1.6% (0.07 dB), and the tolerance allows four standard deviations. The nearest-point
decision leaves out the part of the noise that crosses a decision boundary, so the SNR reads high
by a bias that depends on the modulation and the decision-point SNR (DP-QPSK +0.15 dB at 7.3 dB,
+0.01 dB at 10 dB and below 0.005 dB from 12 dB, DP-16QAM +0.27 dB at 13.9 dB, +0.13 dB at 15 dB,
+0.03 dB at 16.5 dB and below 0.01 dB from 18 dB). The truncations of the estimate cost less than
0.01 dB. Four standard deviations move one reading by up to 0.27 dB down or 0.29 dB up. The
distances are taken to the nominal levels, so the reading also moves by -20 log10 g, which the
tolerance does not allow for separately. MON_SNR adds the conversion error above, taken as -0.03
to +0.48 dB.

MON_FOE is the frequency word after fine tracking. At the reset shift of 6 an update is
``floor(4 e / 64)``, so the word stops moving while the residual is 0 to 63 LSB (0 to 115 kHz)
and it reads low by 55 kHz on average. Its noise comes from the phase of the 32-symbol windows
of the carrier phase unit, which is 0.064 rad rms for DP-QPSK at 7.3 dB when the two stages are
taken as an exhaustive search over the 64 fine test phases of a quadrant. Through the loop and
its delay of 6 reports this gives 109 kHz rms on the word (55 kHz at 12 dB, 59 kHz for DP-16QAM
at 13.9 dB), so four standard deviations and half the dead band stay within 0.5 MHz. The true offset is the carrier turn per received symbol, that is
the channel offset divided by ``1 + ppm x 10^-6`` when the transmitter clock is off by ``ppm``.

MON_TR is the timing loop integrator. With the reset gains (KP = 3, KI = 9), 128 interpolants per
loop block and the tone error of 5,720 rms per loop block at 7.3 dB, the integrator has a
standard deviation of 2.9 ppm, and the tolerance allows four standard deviations. The loop delay
is taken as 3 loop blocks. The tone error of DP-16QAM is not tabled and is taken as no larger than
that of DP-QPSK at 7.3 dB over the DP-16QAM range.

MON_CD.CURRENT is the dispersion setting of the compensator, not an estimate, so it must equal
the last value loaded. MON_CD.SCAN_BEST is the scan candidate with the strongest clock tone, so
with the reset scan range and step it must lie within one scan step (SCAN_STEP.STEP, 170 ps/nm)
of the channel dispersion. One step rather than half a step is allowed, because near the midpoint
of two candidates the tone noise of a window can favour the farther one. MON_EQA is an internal
error power with no channel counterpart.

The spreads and biases above come from ``make monitor-tolerance``
(``dv/float/monitor_tolerance.py``), a float64 calculation of the estimators as specified. Every tolerance holds in TRACK from the fourth frame after TRACK
is reached, on an AWGN channel with dispersion, frequency and sampling offset but no laser
linewidth, for one reading of one polarization.

.. list-table::
   :header-rows: 1
   :widths: 22 26 32 20

   * - Monitor
     - Range
     - Tolerance
     - Condition
   * - MON_NVAR, read as 10 log10(2^15 / N)
     - DP-QPSK 7.3 to 16 dB, DP-16QAM 13.9 to 22 dB
     - decision-point SNR plus the bias, -0.27 dB to +0.29 dB
     - one frame
   * - MON_SNR
     - as MON_NVAR
     - decision-point SNR plus the bias, -0.30 dB to +0.77 dB
     - one frame, equal to the conversion of MON_NVAR
   * - MON_NVAR at the ports, read as 10 log10(2^15 / N)
     - as MON_NVAR
     - from 3.3 dB below to 0.8 dB above the channel Es/N0
     - one frame, nominal input level of 32 ADC codes RMS per component
   * - MON_SNR at the ports
     - as MON_NVAR
     - from 3.4 dB below to 1.3 dB above the channel Es/N0
     - one frame, nominal input level of 32 ADC codes RMS per component
   * - MON_FOE
     - -2.5 to +2.5 GHz
     - true offset - 55 kHz, +-0.5 MHz
     - fine shift 6, Es/N0 as MON_NVAR
   * - MON_TR
     - -200 to +200 ppm
     - +-12 ppm
     - KP = 3, KI = 9, Es/N0 as MON_NVAR
   * - MON_CD.CURRENT
     - the dispersion range of the variant
     - exact
     - after the last step of a load
   * - MON_CD.SCAN_BEST
     - the reset scan range, -5,000 to +4,860 ps/nm
     - channel dispersion +-SCAN_STEP.STEP
     - after a scan with the reset range and step, DP-QPSK or DP-16QAM at or above its operating
       point

Low-SNR health condition
------------------------

In TRACK the unit watches MON_SNR once per frame. An adaptation state can
hold frame lock at a degraded SNR (for example a polarization rebuilt onto
the wrong dispersion), and no other fault in TRACK detects it. The condition
is set up in register HEALTH with a threshold SNR_MIN, a number of frames
FRAMES and the restart enable RESTART_EN.

Frame tick. A frame tick is a cycle at whose end the current-frame logic
(see Current frame) loads a frame number computed from the grid, with
``grid_valid`` high, that differs from the frame number it holds in that
cycle. FRAME reads the new number from the next cycle. The frame count from
the clock without a grid never gives a tick.

Low count. An 8-bit low count is kept for the condition. In a frame tick
in which the state is TRACK outside a restart gap, MON_SNR.X and
MON_SNR.Y, as a read of MON_SNR returns them in that cycle, are compared as
signed 16-bit values with SNR_MIN. If either is less than SNR_MIN, the count
increments at the end of the cycle, saturating at 255. Otherwise it clears.
The count holds in every other cycle in TRACK with ``grid_valid`` high, and
it clears at the end of every cycle in which the state is not TRACK, a
restart gap runs or ``grid_valid`` is low.

Event. With FRAMES not 0, the low-SNR event occurs in a frame tick that
leaves the count at FRAMES or more (the count after the tick, saturated at
255, is at least FRAMES). The count then clears at the end of the event
cycle instead. With the event in
cycle c, IRQ_STATUS.LOW_SNR reads as set from cycle c + 2, as
IRQ_STATUS.ACQ_RESTART does for a restart in cycle c. The bit is set by
every event, whether or not a restart is taken. FRAMES = 0 disables the
event while the count still runs, so after a write of FRAMES at most one
above the present count the event comes in the next frame tick with either
polarization below SNR_MIN.

With RESTART_EN set the event is also a sequencer fault in the event cycle
(cause 8, restart from CMA, see Restarts). The restart records SEQ_INFO,
increments SEQ_INFO.RESTARTS and sets IRQ_STATUS.ACQ_RESTART as every
restart does, and entering CMA pulses ``seq_eqa_init``, so the adaptation
starts again from its start set. With RESTART_EN clear only LOW_SNR is set,
and a low SNR that persists sets it again every FRAMES frames.

Interrupts
----------

Each IRQ_STATUS bit is set by its event and cleared by writing 1 to it. An
event in the same cycle as the clearing write wins. ``irq`` is registered and
is high in the cycle after any bit of IRQ_STATUS AND IRQ_ENABLE is set while
CTRL.IRQ_EN is set. Unit events (``eqa_evt_diverge``, ``eqa_evt_sing``,
``cpr_evt_slip``, ``fs_evt_lost``) are single-cycle pulses and set their bit
whatever the sequencer state.

Polarization skew. FS_STATUS.POL_SKEW reads ``fs_sts_pol_skew`` without
delay. IRQ_STATUS.POL_SKEW is set when ``fs_sts_pol_skew`` changes from zero
to a non-zero value. The change is detected against a registered copy and the
event is registered too, so with the first non-zero value in cycle c the bit
reads as set from cycle c + 2 and, if enabled, ``irq`` is high from cycle
c + 3. A skew that stays non-zero, or moves straight to another non-zero
value, sets the bit once. It is set again only after the value has been zero
for at least one cycle. The sequencer does not read the skew. A skew keeps
frame lock from being reached, so it shows there as an FS step that times
out.

Parameters
----------

=================== ======== =========================================
Name                Value    Meaning
=================== ======== =========================================
DP_RST_CYCLES       16       length of a datapath soft reset
COMMIT_LEAD_FRAMES  2        minimum lead of a commit (sbr_params.vh)
SEQ_MIN_DWELL       16       cycles before a step condition counts
SEQ_RESTART_GAP     4        cycles of the restart gap
MU_ACQ_RESET        6        acquisition step shift after reset at P = 8,
                             one more for every doubling of P
MU_TRACK_RESET      10       tracking step shift after reset
TIME_UNIT           2048 / P cycles per time unit (2,048 symbols)
=================== ======== =========================================

Verification
------------

The unit tests drive the AXI4-Lite port from a behavioural master with
random valid and ready timing, and drive the beat tags, the frame grid, the
four acknowledging units and the unit status seen by the sequencer. Every
output of the unit is compared in every cycle with ``CtlUnit``, the cycle
model of this unit in the reference model, through DPI-C. Read data is
compared in the cycles in which RVALID is high, the commit frame with
``cmt_valid`` and the commit settings with ``cmt_valid`` or ``cmt_now``. The
register table that the stimulus walks (offset, access type, reset value and
writable bits of every register for the build) comes from the ``Ctl`` class.

.. list-table::
   :header-rows: 1
   :widths: 16 60

   * - Test
     - Build and content
   * - ``ctl_p8``
     - metro, P = 8. Reset values and access types of every field, byte
       strobes, read-only and unmapped addresses, field-to-port mapping,
       read and write meeting on one register, requests queued behind a
       waiting response, interrupts and W1C, the cycle in which each unit
       event and the scan end set their bit (every interrupt enabled, so
       ``irq`` shows it), polarization skew readback
       and its interrupt timing and re-arming, the ambiguity state with
       and without a grid, the dispersion and scan status fields,
       counters and SNR, soft reset
       length and retrigger with traffic and an access in the first cycle
       after it, commits on time and late, second commit refused,
       immediate commits with and without a grid, outage and overdue,
       resend after a soft reset, commits during a soft reset, 25 random
       commits with random outages and soft resets, the sequencer order,
       levels, pulses, minimum dwell, every time-out, loss of frame lock,
       divergence window bounds, loss of signal, the settle time with
       isolated drops, with runs one short of and equal to LOS_CFG and with
       LOS_CFG = 0, stop, 16QAM with an RDE
       dwell of 2 (513 cycles) and the blind scan, 16QAM with RDE_DWELL = 0
       (no RDE state), the step-size gear (its delay at TRACK_DWELL 2 and 0,
       its hold without convergence and its end at a restart and a stop),
       a CD_TARGET write in IDLE and in TRACK at TRACK_DWELL 2 (the load,
       the step limit and the gear around the load), state CD with the step
       limit compared in each of its cycles, the low-SNR condition (HEALTH
       access, a count broken by a good frame, a grid loss and leaving TRACK,
       a held low SNR, FRAMES written at and below a running count and
       before a good frame, FRAMES = 0 and the saturation of the count, a
       signed threshold with FRAMES = 1, the restart from CMA, and the event in the
       cycle of a loss of frame lock, an uncured divergence, ACQ_STOP,
       ACQ_START and a soft reset), and ``rst_n`` in mid-transfer on each
       channel. From the soft reset case on, every interrupt is enabled.
   * - ``ctl_p64``
     - metro, P = 64, the same content with a time unit of 32 cycles, plus
       a 40,000-frame outage that wraps the serial frame comparison.
   * - ``ctl_grid_drop_p8``
     - metro, P = 8, the ``ctl_p8`` testbench with ``GRID_DROP`` set: four
       commits whose grid falls in the cycle of ``cmt_valid``, each sent
       again when the grid returns.
   * - ``ctl_reset_send_p8``
     - metro, P = 8, the ``ctl_p8`` testbench with ``SEND_RESET`` set: a
       soft reset written 0 to 7 cycles after the grid returns to a
       pending commit, so that one starts in the cycle of ``cmt_valid``.
   * - ``ctl_campus_p8``
     - campus, P = 8, the same content without the dispersion step and
       the dispersion loads. The dispersion and scan fields other than
       CD_TARGET are checked to read zero after reset, after writes and with
       their inputs driven. CD_TARGET reads back as written and drives
       ``ctl_cd_target``.

The bound checker ``sbr_ctl_chk`` asserts the AXI4-Lite handshake rules on
both sides (valid held until ready with a stable payload, legal response
codes, nothing accepted or answered in reset), one commit outstanding,
immediate commits only without a grid, ``cmt_valid`` only with a grid and
``dp_rst_n`` high, and ``cmt_valid`` and ``cmt_now`` as exclusive one-cycle
pulses. For the health condition it asserts the low-SNR event only in a
frame tick in TRACK outside a restart gap with ``grid_valid`` high and
FRAMES not 0, a low count cleared after the event and after every cycle
outside TRACK, in a gap or without a grid, a count that outside a frame
tick only holds or clears and in a tick moves by at most one, LOW_SNR set
two cycles after the event, a restart after every event with RESTART_EN
unless ACQ_STOP meets it, and cause 8 only from TRACK to CMA.
