Register map
============

The control unit decodes a 4 KiB window on the AXI4-Lite port. Registers are 32 bits wide and
word aligned. Address bits [1:0] and the AxPROT signals are ignored. Every address not listed
below is unmapped. A read of an unmapped address returns zero data with SLVERR, and a write to
it changes nothing and returns SLVERR. A write to a read-only register also returns SLVERR and
changes nothing. Reserved bits read as zero and ignore writes.

Byte lanes are honoured. A write changes only the bytes whose WSTRB bit is set, and a write-one
action (W1P, W1C) acts only on bits in enabled lanes. A write with WSTRB zero to a writable
register returns OKAY and changes nothing, except on COMMIT (see below). To a read-only or unmapped
address it returns SLVERR.

.. list-table:: Access types
   :header-rows: 1
   :widths: 8 60

   * - Type
     - Meaning
   * - RW
     - read and write
   * - RO
     - read only, a write returns SLVERR
   * - W1P
     - write 1 to issue a one-cycle action, reads as 0
   * - W1C
     - set by hardware, write 1 to clear
   * - CMT
     - read and write, every accepted write issues a commit request

Reset values apply after ``rst_n``. A datapath soft reset changes no register of this map.
Fields that mirror unit status read whatever the unit drives, which is the unit's reset value
while the unit is in reset. In the tables ``NTAPS`` is 15 (metro) or 31 (campus), ``P`` is the
build parameter and ``V`` the variant (0 metro, 1 campus). The port timing, the order of
accesses that meet on one register and the commit rules are given in the control unit
specification.

Summary
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 14 8 40

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x000
     - ID
     - RO
     - identification and version
   * - 0x004
     - BUILD
     - RO
     - build parameters
   * - 0x008
     - CTRL
     - RW/W1P
     - soft reset, acquisition, interrupt enable
   * - 0x010
     - FE_SKEW_INT
     - RW
     - integer lane skew
   * - 0x014
     - FE_SKEW_FRAC
     - RW
     - fractional lane skew
   * - 0x018
     - FE_CFG
     - RW
     - DC removal and Gram-Schmidt
   * - 0x01C
     - LOS_CFG
     - RW
     - loss-of-signal run length
   * - 0x020
     - CD_TARGET
     - RW
     - dispersion target
   * - 0x024
     - CD_STEP
     - RW
     - dispersion stepping
   * - 0x028
     - SCAN_RANGE
     - RW
     - blind scan range
   * - 0x02C
     - SCAN_STEP
     - RW
     - blind scan step and dwell
   * - 0x030
     - TR_CFG
     - RW
     - timing loop gains
   * - 0x034
     - EQA_CFG
     - RW
     - divergence threshold and window
   * - 0x038
     - FOE_CFG
     - RW
     - frequency estimator
   * - 0x03C
     - CPR_FS_CFG
     - RW
     - slip confirmation and frame lock counts
   * - 0x040
     - SEQ_TO0
     - RW
     - settle time, dispersion time-out
   * - 0x044
     - SEQ_TO1
     - RW
     - scan and timing time-outs
   * - 0x048
     - SEQ_TO2
     - RW
     - CMA and coarse frequency time-outs
   * - 0x04C
     - SEQ_TO3
     - RW
     - carrier-phase and frame-lock time-outs
   * - 0x050
     - SEQ_TO4
     - RW
     - RDE dwell and tracking-step dwell
   * - 0x054
     - HEALTH
     - RW
     - low-SNR health condition
   * - 0x080
     - SHADOW
     - RW
     - shadow modulation, tap count, step sizes
   * - 0x084
     - COMMIT
     - CMT
     - commit request
   * - 0x088
     - CMT_STATUS
     - RO
     - pending commit
   * - 0x08C
     - CMT_APPLIED
     - RO
     - last completed commit
   * - 0x090
     - ACTIVE
     - RO
     - active modulation, tap count, step sizes
   * - 0x100
     - STATUS
     - RO
     - sequencer state and lock flags
   * - 0x104
     - FRAME
     - RO
     - current frame number
   * - 0x108
     - SEQ_INFO
     - RO
     - last restart and restart count
   * - 0x10C
     - FS_STATUS
     - RO
     - polarization skew and ambiguity state seen by frame sync
   * - 0x120
     - CNT_OVR_X
     - RO
     - overrange counts XI, XQ
   * - 0x124
     - CNT_OVR_Y
     - RO
     - overrange counts YI, YQ
   * - 0x128
     - CNT_NODATA
     - RO
     - ADC-invalid cycles
   * - 0x12C
     - CNT_EQA
     - RO
     - rollbacks and singularities
   * - 0x130
     - CNT_CPR_FS
     - RO
     - cycle slips and frame-number check failures
   * - 0x134
     - CNT_SWAP
     - RO
     - dispersion bank swaps
   * - 0x140
     - MON_NVAR
     - RO
     - noise variance
   * - 0x144
     - MON_SNR
     - RO
     - signal-to-noise ratio
   * - 0x148
     - MON_CD
     - RO
     - dispersion
   * - 0x14C
     - MON_FOE
     - RO
     - carrier frequency offset
   * - 0x150
     - MON_TR
     - RO
     - timing frequency
   * - 0x154
     - MON_EQA
     - RO
     - adaptation error power
   * - 0x180
     - IRQ_STATUS
     - W1C
     - interrupt status
   * - 0x184
     - IRQ_ENABLE
     - RW
     - interrupt enable

Identification and control
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 12 8 7 10 40

   * - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - ID
     - ID
     - [31:0]
     - RO
     - 0x53420100
     - constant, 0x5342 in [31:16], major version 1 in [15:8], minor version 0 in [7:0]
   * - BUILD
     - P
     - [7:0]
     - RO
     - P
     - symbols per cycle
   * - BUILD
     - VARIANT
     - [8]
     - RO
     - V
     - variant, 0 metro, 1 campus
   * - BUILD
     - NTAPS
     - [21:16]
     - RO
     - NTAPS
     - equalizer taps
   * - CTRL
     - SOFT_RST
     - [0]
     - W1P
     - 0
     - datapath soft reset, holds ``dp_rst_n`` low for 16 cycles
   * - CTRL
     - ACQ_START
     - [1]
     - W1P
     - 0
     - start or restart acquisition
   * - CTRL
     - ACQ_STOP
     - [2]
     - W1P
     - 0
     - return the sequencer to IDLE
   * - CTRL
     - CNT_CLEAR
     - [3]
     - W1P
     - 0
     - clear CNT_NODATA, CNT_SWAP, the restart count and the front-end overrange counters
   * - CTRL
     - IRQ_EN
     - [8]
     - RW
     - 0
     - global interrupt enable
   * - CTRL
     - SCAN_EN
     - [9]
     - RW
     - 0
     - blind scan instead of loading CD_TARGET (metro only)

If ACQ_START and ACQ_STOP are written as 1 together, ACQ_STOP wins.

Unit configuration
~~~~~~~~~~~~~~~~~~

These fields drive the configuration inputs of the units straight from their register bits. The
meaning, units and valid range of each are given in the specification of the unit that reads
it. ``ctl_fe_ovr_clear`` is not a register bit but the one-cycle pulse issued by
CTRL.CNT_CLEAR. ``ctl_cd_step_max`` is the one exception: it is 0 while the sequencer is in
state CD, so a load made during acquisition reaches its target in a single step.

CD_STEP.STEP_MAX resets to 50 ps/nm. A single step of 100 ps/nm leaves about -15 dB of ISI at
the swap, which causes bit errors at 16 dB before the adaptation can remove it. The ISI power
grows with the square of the step, so 50 ps/nm leaves about -21 dB. The smaller step does not
slow acquisition, because loads in state CD ignore it.

.. list-table::
   :header-rows: 1
   :widths: 14 12 8 7 10 40

   * - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - FE_SKEW_INT
     - XI
     - [5:0]
     - RW
     - 0
     - ``ctl_fe_skew_int`` lane XI
   * - FE_SKEW_INT
     - XQ
     - [13:8]
     - RW
     - 0
     - ``ctl_fe_skew_int`` lane XQ
   * - FE_SKEW_INT
     - YI
     - [21:16]
     - RW
     - 0
     - ``ctl_fe_skew_int`` lane YI
   * - FE_SKEW_INT
     - YQ
     - [29:24]
     - RW
     - 0
     - ``ctl_fe_skew_int`` lane YQ
   * - FE_SKEW_FRAC
     - XI
     - [4:0]
     - RW
     - 0
     - ``ctl_fe_skew_frac`` lane XI
   * - FE_SKEW_FRAC
     - XQ
     - [12:8]
     - RW
     - 0
     - ``ctl_fe_skew_frac`` lane XQ
   * - FE_SKEW_FRAC
     - YI
     - [20:16]
     - RW
     - 0
     - ``ctl_fe_skew_frac`` lane YI
   * - FE_SKEW_FRAC
     - YQ
     - [28:24]
     - RW
     - 0
     - ``ctl_fe_skew_frac`` lane YQ
   * - FE_CFG
     - DC_SHIFT
     - [3:0]
     - RW
     - 10
     - ``ctl_fe_dc_shift``
   * - FE_CFG
     - GS_EN
     - [4]
     - RW
     - 1
     - ``ctl_fe_gs_en``
   * - FE_CFG
     - GS_SHIFT
     - [11:8]
     - RW
     - 2
     - ``ctl_fe_gs_shift``
   * - LOS_CFG
     - LOS_LEN
     - [15:0]
     - RW
     - 256
     - loss-of-signal run in cycles, 0 disables
   * - CD_TARGET
     - TARGET
     - [15:0]
     - RW
     - 0
     - ``ctl_cd_target``, ps/nm. In metro a write in state CD (without SCAN_EN) or later starts a
       stepped load. In campus the field sets the timing tone lag (see Campus variant)
   * - CD_STEP
     - STEP_MAX
     - [15:0]
     - RW
     - 50
     - ``ctl_cd_step_max``, ps/nm, except in state CD
   * - CD_STEP
     - STEP_GAP
     - [31:16]
     - RW
     - 256
     - ``ctl_cd_step_gap``
   * - SCAN_RANGE
     - START
     - [15:0]
     - RW
     - 0xEC78
     - ``ctl_scan_start`` (-5000)
   * - SCAN_RANGE
     - STOP
     - [31:16]
     - RW
     - 0x1388
     - ``ctl_scan_stop`` (5000)
   * - SCAN_STEP
     - STEP
     - [15:0]
     - RW
     - 170
     - ``ctl_scan_step``
   * - SCAN_STEP
     - DWELL
     - [31:16]
     - RW
     - 16384 / P
     - ``ctl_scan_dwell`` (2^14 symbols)
   * - TR_CFG
     - KP
     - [3:0]
     - RW
     - 3
     - ``ctl_tr_kp``
   * - TR_CFG
     - KI
     - [11:8]
     - RW
     - 9
     - ``ctl_tr_ki``
   * - EQA_CFG
     - DIV_THRESH
     - [15:0]
     - RW
     - 0x8000
     - ``ctl_eqa_div_thresh``
   * - EQA_CFG
     - DIV_WINDOW
     - [31:16]
     - RW
     - 16
     - divergence window, in the time unit of the sequencer times
   * - FOE_CFG
     - LOG2N
     - [4:0]
     - RW
     - 16
     - ``ctl_foe_log2n``
   * - FOE_CFG
     - FINE_SHIFT
     - [11:8]
     - RW
     - 6
     - ``ctl_foe_fine_shift``
   * - CPR_FS_CFG
     - SLIP_N
     - [2:0]
     - RW
     - 3
     - ``ctl_cpr_slip_n``
   * - CPR_FS_CFG
     - LOCK_N
     - [11:8]
     - RW
     - 3
     - ``ctl_fs_lock_n``
   * - CPR_FS_CFG
     - UNLOCK_N
     - [15:12]
     - RW
     - 4
     - ``ctl_fs_unlock_n``

Sequencer times
~~~~~~~~~~~~~~~

Times are in units of 2,048 symbols, which is U = 2048 / P core clock cycles (256 at P = 8 and
32 at P = 64). The same unit applies to EQA_CFG.DIV_WINDOW. A time-out field of 0 disables that
time-out. The settle time, the RDE dwell and the tracking-step dwell are waits, not time-outs.
The reset values give the same number of symbols at every P, except TRACK_DWELL, which resets to
P / 2 so that the wait before the tracking step stays at 1,024 cycles. At P = 64 the reset
SETTLE is 8,192 symbols and CPR_TO 2^17 symbols.

.. list-table::
   :header-rows: 1
   :widths: 14 12 8 7 10 40

   * - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - SEQ_TO0
     - SETTLE
     - [15:0]
     - RW
     - 4
     - front-end settle time (a wait)
   * - SEQ_TO0
     - CD_TO
     - [31:16]
     - RW
     - 256
     - dispersion load time-out
   * - SEQ_TO1
     - SCAN_TO
     - [15:0]
     - RW
     - 2048
     - blind scan time-out
   * - SEQ_TO1
     - TR_TO
     - [31:16]
     - RW
     - 32
     - timing lock time-out
   * - SEQ_TO2
     - CMA_TO
     - [15:0]
     - RW
     - 128
     - CMA convergence time-out, and the longest run without convergence in TRACK before a restart
       from CMA (cause 9)
   * - SEQ_TO2
     - FOE_TO
     - [31:16]
     - RW
     - 128
     - coarse frequency time-out
   * - SEQ_TO3
     - CPR_TO
     - [15:0]
     - RW
     - 64
     - carrier-phase lock time-out
   * - SEQ_TO3
     - FS_TO
     - [31:16]
     - RW
     - 64
     - frame lock time-out
   * - SEQ_TO4
     - RDE_DWELL
     - [15:0]
     - RW
     - 0
     - time in RDE before DD (a wait). The reset value 0 leaves the RDE state out.
   * - SEQ_TO4
     - TRACK_DWELL
     - [31:16]
     - RW
     - P / 2
     - least time in TRACK before DD takes the tracking step (a wait)

Health condition
~~~~~~~~~~~~~~~~

HEALTH sets up the low-SNR condition of state TRACK, which counts consecutive frames in which
MON_SNR.X or MON_SNR.Y reads below SNR_MIN. The frame tick, the count and the timing of the
event are given in the control unit specification. HEALTH behaves the same in metro and campus.

.. list-table::
   :header-rows: 1
   :widths: 14 12 8 7 10 40

   * - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - HEALTH
     - SNR_MIN
     - [15:0]
     - RW
     - 0
     - threshold, signed, 1/16 dB, compared with MON_SNR.X and MON_SNR.Y
   * - HEALTH
     - FRAMES
     - [23:16]
     - RW
     - 8
     - consecutive frames below SNR_MIN that make the condition (0 disables it). A value written at
       most one above the running count gives the event in the next frame below SNR_MIN
   * - HEALTH
     - RESTART_EN
     - [24]
     - RW
     - 0
     - the condition restarts acquisition from CMA (cause 8)

Bits [31:25] are reserved. SNR_MIN must be set for the link, for example 2 dB under the MON_SNR
expected in TRACK. At the reset value 0 the condition does not fire on a working link.

Commit registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 12 8 7 10 40

   * - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - SHADOW
     - MOD
     - [0]
     - RW
     - 0
     - modulation, 0 QPSK, 1 16QAM
   * - SHADOW
     - NTAPS
     - [13:8]
     - RW
     - NTAPS
     - active tap count
   * - SHADOW
     - MU_ACQ
     - [19:16]
     - RW
     - 6 + log2(P / 8)
     - acquisition step shift (CMA, RDE, and DD before the gear shift)
   * - SHADOW
     - MU_TRACK
     - [23:20]
     - RW
     - 10
     - tracking step shift (DD after the gear shift)
   * - COMMIT
     - FRAME
     - [15:0]
     - CMT
     - 0
     - transmitter frame number F
   * - COMMIT
     - IMM
     - [16]
     - CMT
     - 0
     - immediate commit
   * - CMT_STATUS
     - FRAME
     - [15:0]
     - RO
     - 0
     - frame of the pending commit (F until it is sent late, then the effective frame)
   * - CMT_STATUS
     - PENDING
     - [16]
     - RO
     - 0
     - a commit is outstanding
   * - CMT_STATUS
     - SENT
     - [17]
     - RO
     - 0
     - the pending commit is with the units
   * - CMT_STATUS
     - LATE
     - [18]
     - RO
     - 0
     - the current or last commit was moved to a later frame
   * - CMT_STATUS
     - OVERDUE
     - [19]
     - RO
     - 0
     - the pending frame passed during an outage
   * - CMT_STATUS
     - ACKS
     - [23:20]
     - RO
     - 0
     - acknowledgements since the last send, bit 20 eq, 21 eqa, 22 cpr, 23 dmap
   * - CMT_APPLIED
     - FRAME
     - [15:0]
     - RO
     - 0
     - frame at which the last commit took effect
   * - CMT_APPLIED
     - VALID
     - [16]
     - RO
     - 0
     - a commit has completed since reset
   * - CMT_APPLIED
     - IMM
     - [17]
     - RO
     - 0
     - the last commit was immediate
   * - ACTIVE
     - MOD
     - [0]
     - RO
     - 0
     - active modulation
   * - ACTIVE
     - NTAPS
     - [13:8]
     - RO
     - NTAPS
     - active tap count
   * - ACTIVE
     - MU_ACQ
     - [19:16]
     - RO
     - 6 + log2(P / 8)
     - active acquisition step shift
   * - ACTIVE
     - MU_TRACK
     - [23:20]
     - RO
     - 10
     - active tracking step shift

COMMIT holds the last accepted request, and a refused write leaves it unchanged. Bytes of COMMIT
not enabled by WSTRB keep their value, and the write still issues a request. A request is
decided as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 10 40

   * - Write to COMMIT
     - Response
     - Effect
   * - IMM = 0, no commit pending
     - OKAY
     - new pending commit
   * - IMM = 0, commit pending
     - SLVERR
     - none
   * - IMM = 1, ``grid_valid`` low
     - OKAY
     - immediate load, replaces any pending commit, restarts acquisition
   * - IMM = 1, ``grid_valid`` high
     - SLVERR
     - none

Status and counters
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 12 8 7 10 40

   * - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - STATUS
     - SEQ_STATE
     - [3:0]
     - RO
     - 0
     - sequencer state
   * - STATUS
     - TR_LOCK
     - [8]
     - RO
     - 0
     - ``tr_sts_lock``
   * - STATUS
     - EQA_CONV
     - [9]
     - RO
     - 0
     - ``eqa_sts_converged``
   * - STATUS
     - FOE_DONE
     - [10]
     - RO
     - 0
     - ``foe_sts_coarse_done``
   * - STATUS
     - CPR_LOCK
     - [11]
     - RO
     - 0
     - ``cpr_sts_lock``
   * - STATUS
     - FS_LOCK
     - [12]
     - RO
     - 0
     - ``fs_sts_lock``
   * - STATUS
     - FRNUM_OK
     - [13]
     - RO
     - 0
     - ``fs_sts_frnum_ok``
   * - STATUS
     - GRID
     - [14]
     - RO
     - 0
     - ``grid_valid``
   * - STATUS
     - CD_BUSY
     - [15]
     - RO
     - 0
     - ``cdg_sts_busy``
   * - STATUS
     - SCAN_BUSY
     - [16]
     - RO
     - 0
     - ``cdg_sts_scan_busy``
   * - STATUS
     - SCAN_DONE
     - [17]
     - RO
     - 0
     - ``cdg_sts_scan_done``
   * - STATUS
     - NODATA
     - [18]
     - RO
     - 0
     - ``fe_nodata``
   * - STATUS
     - LOS
     - [19]
     - RO
     - 0
     - loss of signal, see the control unit
   * - STATUS
     - DP_RST
     - [20]
     - RO
     - 0
     - datapath soft reset in progress
   * - FRAME
     - FRAME
     - [15:0]
     - RO
     - 0
     - frame number at the equalizer input
   * - FRAME
     - KNOWN
     - [16]
     - RO
     - 0
     - a grid has been seen since ``rst_n``, stays 1 when the grid falls
   * - FRAME
     - ESTIMATED
     - [17]
     - RO
     - 0
     - no grid, the frame is counted from the clock
   * - SEQ_INFO
     - CAUSE
     - [3:0]
     - RO
     - 0
     - cause of the last restart
   * - SEQ_INFO
     - FROM
     - [7:4]
     - RO
     - 0
     - state in which it occurred
   * - SEQ_INFO
     - TO
     - [11:8]
     - RO
     - 0
     - state from which acquisition restarted
   * - SEQ_INFO
     - RESTARTS
     - [31:16]
     - RO
     - 0
     - restarts since reset or CNT_CLEAR, saturating
   * - FS_STATUS
     - POL_SKEW
     - [11:0]
     - RO
     - 0
     - ``fs_sts_pol_skew``, two's complement
   * - FS_STATUS
     - SWAP
     - [16]
     - RO
     - 0
     - ``grid_swap`` while ``grid_valid`` is high, else 0
   * - FS_STATUS
     - CONJ
     - [17]
     - RO
     - 0
     - ``grid_conj`` while ``grid_valid`` is high, else 0
   * - FS_STATUS
     - QUAD_X
     - [21:20]
     - RO
     - 0
     - ``grid_quad_x`` while ``grid_valid`` is high, else 0
   * - FS_STATUS
     - QUAD_Y
     - [23:22]
     - RO
     - 0
     - ``grid_quad_y`` while ``grid_valid`` is high, else 0
   * - CNT_OVR_X
     - XI
     - [15:0]
     - RO
     - 0
     - overrange count XI
   * - CNT_OVR_X
     - XQ
     - [31:16]
     - RO
     - 0
     - overrange count XQ
   * - CNT_OVR_Y
     - YI
     - [15:0]
     - RO
     - 0
     - overrange count YI
   * - CNT_OVR_Y
     - YQ
     - [31:16]
     - RO
     - 0
     - overrange count YQ
   * - CNT_NODATA
     - COUNT
     - [31:0]
     - RO
     - 0
     - cycles with ``fe_nodata`` high, saturating
   * - CNT_EQA
     - ROLLBACK
     - [15:0]
     - RO
     - 0
     - ``eqa_sts_rollback_count``
   * - CNT_EQA
     - SING
     - [31:16]
     - RO
     - 0
     - ``eqa_sts_sing_count``
   * - CNT_CPR_FS
     - SLIP
     - [15:0]
     - RO
     - 0
     - ``cpr_sts_slip_count``
   * - CNT_CPR_FS
     - CHECK_FAIL
     - [31:16]
     - RO
     - 0
     - ``fs_sts_check_fail``
   * - CNT_SWAP
     - COUNT
     - [15:0]
     - RO
     - 0
     - ``cdc_swap_ack`` pulses, saturating

POL_SKEW is the frame position of input Y minus that of input X, in symbols. It is non-zero
only while both polarizations are locked on the two trainings at different positions, and frame
lock is not reached then. A positive value means that the Y training arrives later. Bit 11 is the sign, so software
sign-extends it.

SWAP, CONJ, QUAD_X and QUAD_Y show the ambiguity state that frame sync published with the
current grid, with the meaning given in the frame sync specification. They are read from the
unit outputs in the cycle of the read, like POL_SKEW, and are zero while no grid is published.

Sequencer states: 0 IDLE, 1 SETTLE, 2 CD, 3 TR, 4 CMA, 5 FOE, 6 CPR, 7 FS, 8 RDE, 9 TRACK.
Restart causes: 0 none, 1 ACQ_START, 2 immediate commit, 3 soft reset, 4 time-out, 5 loss of
frame lock, 6 divergence not cured, 7 loss of signal, 8 low SNR, 9 adaptation not converged in
TRACK. CNT_NODATA and CNT_SWAP are cleared by CTRL.CNT_CLEAR. The other counters belong to the
units and are cleared by their reset.

Monitors
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 12 8 7 10 40

   * - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - MON_NVAR
     - X
     - [15:0]
     - RO
     - 0
     - ``dmap_sts_nvar_x``
   * - MON_NVAR
     - Y
     - [31:16]
     - RO
     - 0
     - ``dmap_sts_nvar_y``
   * - MON_SNR
     - X
     - [15:0]
     - RO
     - 0x7FFF
     - SNR of X, signed, 1/16 dB
   * - MON_SNR
     - Y
     - [31:16]
     - RO
     - 0x7FFF
     - SNR of Y, signed, 1/16 dB
   * - MON_CD
     - CURRENT
     - [15:0]
     - RO
     - 0
     - ``cdg_sts_cd_current``
   * - MON_CD
     - SCAN_BEST
     - [31:16]
     - RO
     - 0
     - ``cdg_sts_scan_best``
   * - MON_FOE
     - FREQ
     - [31:0]
     - RO
     - 0
     - ``foe_sts_freq`` sign-extended
   * - MON_TR
     - FREQ
     - [31:0]
     - RO
     - 0
     - ``tr_sts_freq`` sign-extended
   * - MON_EQA
     - ERR_POWER
     - [15:0]
     - RO
     - 0
     - ``eqa_sts_err_power``

Monitor registers are sampled every cycle. MON_NVAR, MON_CD, MON_FOE, MON_TR and MON_EQA lag
their inputs by one cycle and MON_SNR by four. The SNR conversion is given in the control unit
specification.

Interrupts
~~~~~~~~~~

IRQ_STATUS and IRQ_ENABLE share one layout. ``irq`` is high when CTRL.IRQ_EN is set and any bit
is set in both IRQ_STATUS and IRQ_ENABLE. It is a register output, so it follows the status by
one cycle. An event in the same cycle as a write that clears its bit leaves the bit set.

.. list-table::
   :header-rows: 1
   :widths: 5 14 50

   * - Bit
     - Name
     - Set when
   * - 0
     - CMT_DONE
     - a commit completed (all four units acknowledged) or an immediate commit was loaded
   * - 1
     - CMT_LATE
     - a commit was sent for a later frame than requested
   * - 2
     - CMT_OVERDUE
     - the pending frame passed while no grid was present
   * - 3
     - ACQ_LOCKED
     - the sequencer entered TRACK
   * - 4
     - ACQ_RESTART
     - the sequencer restarted acquisition
   * - 5
     - ACQ_TIMEOUT
     - a sequencer step timed out
   * - 6
     - FRAME_LOST
     - ``fs_evt_lost``
   * - 7
     - LOS
     - loss of signal was declared
   * - 8
     - DIVERGE
     - ``eqa_evt_diverge``
   * - 9
     - SING
     - ``eqa_evt_sing``
   * - 10
     - SLIP
     - ``cpr_evt_slip``
   * - 11
     - SCAN_DONE
     - ``cdg_sts_scan_done`` rose
   * - 12
     - DP_RST_DONE
     - a datapath soft reset ended
   * - 13
     - POL_SKEW
     - ``fs_sts_pol_skew`` changed from zero to a non-zero value
   * - 14
     - LOW_SNR
     - the low-SNR condition of HEALTH was met in TRACK

Campus variant
~~~~~~~~~~~~~~

The campus variant has no dispersion compensation and no blind scan. The fields that serve
only these functions stay mapped in campus, so one driver can serve both variants. In campus
they read as zero, including after reset, and a write to them returns OKAY and changes
nothing. CNT_SWAP and MON_CD are read-only in both variants, so a write to them returns SLVERR as
for every read-only register. The rule covers the following fields:

* CTRL.SCAN_EN,
* CD_STEP, SCAN_RANGE and SCAN_STEP (every field),
* SEQ_TO0.CD_TO and SEQ_TO1.SCAN_TO,
* STATUS.CD_BUSY, STATUS.SCAN_BUSY and STATUS.SCAN_DONE,
* CNT_SWAP and MON_CD (every field),
* bit 11 (SCAN_DONE) of IRQ_STATUS and IRQ_ENABLE.

The reset values given in the tables above are those of the metro variant. The other fields
of the registers named above behave in campus as in metro.

CD_TARGET.TARGET is read and write in campus as in metro, with reset value 0 and bits [31:16]
reserved. It starts no dispersion load. Timing recovery takes the lag of its clock-tone detector
from it in every cycle in which ``seq_tr_en`` is low (Timing recovery, section Campus clock
tone). A write therefore reaches the detector at the next acquisition, and a write while the
timing loop runs reads back at once but leaves the lag unchanged until then. The field is not
shadowed and a commit does not apply it.
