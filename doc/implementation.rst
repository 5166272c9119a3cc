Implementation
==============

Every unit is synthesized for ASAP7 and timed at the slow corner against the 480 MHz core clock
(period 2,083 ps). ``make synth`` runs the shipped P = 64 builds, and ``make pnr`` takes one small
unit at P = 8 through the stock OpenROAD flow. Both use one constraint file, ``syn/sbr.sdc``.

Synthesis and timing flow
-------------------------

``syn/synth.sh`` takes build names (``metro_p64``, ``campus_p64``, ``metro_p8``, ...) and works unit
by unit, bottom-up, in ``build/syn/<unit>_p<P>`` (with ``_n<NTAPS>`` and ``_v<VARIANT>`` where
the unit top has those parameters). A unit whose top has neither ``NTAPS`` nor
``VARIANT`` is the same in both variants and runs once. ``SBR_UNITS`` limits the run to the named
units, and ``SBR_TOP`` makes one module of a single named unit the top, so that one class can be
timed on its own. For each unit the script does the following:

#. Yosys elaborates ``sbr_<unit>`` with ``read_slang`` from the build's file list, with ``P`` from
   that list and ``NTAPS`` of the variant, and keeps the hierarchy. Every submodule is elaborated
   with the parameters its parent gives it.
#. Instances with the same module, parameters and children are merged into one class, so each
   distinct module is synthesized and timed exactly once. A module with several parameter sets gets
   one class per set (``sbr_tr_sum``, ``sbr_tr_sum_v1``, ...).
#. Yosys synthesizes every class with its children as instances (``synth -booth -noabc``), maps
   flip-flops with ``dfflibmap`` and logic with ``abc -D 2083`` against the regular-threshold slow
   libraries, with a ``BUFx2`` driver and a 3.9 fF load on the boundary of each class. With these
   constraints abc buffers and sizes the high fan-out nets of the logic inside each class. The
   cells that the layout flow leaves out (``*x1p*``, ``*xp*``, ``SDF*``, ``ICG*``) are left out here
   too. The RAM wrappers stay black boxes.
#. Leaf classes first, OpenSTA reads each class netlist with the timing model of each child and
   times the class without wire load. It then writes the class's own timing model
   (``write_timing_model``), which the parent reads. Paths through unregistered child ports are
   therefore timed in the parent.

A RAM wrapper is modelled as a register bank on ``clk`` with a 50 ps setup and hold time on every
input and a 300 ps clock-to-output delay. The platform's fakeram macros are faster (about 220 ps
and 50 ps).

Results are written per class to ``<class>.setup.rpt`` (five worst paths), ``<class>.paths``
(worst path to each of twenty endpoints), ``<class>.hold.rpt``, ``<class>.drv.rpt`` (slew and
capacitance violators) and ``<class>.result``. The script prints two tables over all units that
ran. ``build/syn/timing.txt`` has one line per class: the number of its instances in the unit, its
own cells, its cells with all children, its worst setup slack with the port budgets, its worst
register-to-register setup slack and its worst hold slack, all in ps, and its flip-flops with all
children. ``build/syn/units.txt`` has one line per unit with its cells, flip-flops and worst slacks. The worst setup slack of a unit is the lower of its top's (port budgets
included) and every class's register-to-register slack, because a path that leaves a class through
a port is timed again in the parent with the real arrival times. The script fails if a unit has a
negative setup or hold slack.

A unit that finished is skipped by later runs (``build/syn/<key>/done``), and a netlist that was
written is reused (``netlist.done``). Remove the unit's folder to run it again.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk``
     - 2,083 ps, ideal before clock tree synthesis
   * - Input delay, every input except ``clk``
     - 625 ps max, 104 ps min (30% and 5% of the period)
   * - Output delay, every output
     - 625 ps max, 104 ps min
   * - Input driver
     - ``BUFx2_ASAP7_75t_R``
   * - Output load
     - 2 fF
   * - Corner
     - SS, RVT, NLDM (``make synth``); SS for setup and FF for hold (``make pnr``)

Recovery and removal checks on the asynchronous resets are switched off in ``make synth`` because
the reset nets are not buffered until placement. The layout flow checks them.

The port budgets apply at every level of the hierarchy, so a class is also timed on its own with
30% of the period taken on each side. A path from an input port to an output port of a class thus
has 40% of the period. The parent then times the same path with the child's real arcs.

Layout flow
-----------

``syn/pnr/config.mk`` is a design configuration for the stock OpenROAD flow. It builds one unit
(``sbr_ctl`` by default, ``SBR_UNIT=<unit>`` selects another, and ``SBR_TOP`` with ``SBR_PARAMS``
select one module of that unit's folder as the top) at P = 8 with the ``slang`` front end,
``SYNTH_ARGS = -noabc``, no adder map, the slow (``WC``) and fast (``BC``) corners and
``syn/sbr.sdc``. The results go to ``build/syn/pnr``.

Results
-------

The runs below were made with the RTL of one working copy, unit by unit as the units were
finished. Slack is in ps at the slow corner, and cells count every instance of every class in the
unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - P
     - Cells
     - Worst setup slack
     - Worst hold slack
   * - ``sbr_fe``
     - 8
     - 232,890
     - 561.3
     - 67.2
   * - ``sbr_fe``
     - 64
     - 1,627,958
     - 485.3
     - 67.2
   * - ``sbr_cdc``
     - 8
     - 4,022,599
     - 267.6
     - 67.2
   * - ``sbr_cdg``
     - 8
     - 4,435
     - 218.4
     - 67.2
   * - ``sbr_tr``
     - 8
     - 300,755
     - 311.1
     - 67.2
   * - ``sbr_tr``
     - 64
     - 2,140,443
     - 328.8
     - 67.2
   * - ``sbr_eq`` (metro)
     - 8
     - 1,038,134
     - 357.5
     - 67.2
   * - ``sbr_eq`` (campus)
     - 8
     - 2,130,038
     - 285.2
     - 67.2
   * - ``sbr_eqa`` (metro)
     - 8
     - 553,357
     - 351.9
     - 36.4
   * - ``sbr_foe``
     - 8
     - 297,121
     - 376.1
     - 67.2
   * - ``sbr_fs``
     - 8
     - 231,177
     - 369.4
     - 67.2
   * - ``sbr_dmap``
     - 8
     - 124,900
     - 248.1
     - 67.2
   * - ``sbr_ctl`` (metro)
     - 8
     - 6,794
     - 399.7
     - 67.2
   * - ``sbr_ctl`` (campus)
     - 8
     - 6,805
     - 426.0
     - 67.2

The ``sbr_eq`` rows were measured again after its arithmetic was regrouped
(``SBR_UNITS=eq bash syn/synth.sh metro_p8``, and ``campus_p8``). Each filter now forms the exact
products, adds up to eight of them in a first registered stage and the rest with the rounding shift
and the saturation in a second, and delays its 12-bit outputs to keep the documented latency. The
round and saturation stages that did nothing with a zero shift and the register after every level
of the adder tree are gone. The table compares the unit before and after.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells before
     - Cells after
     - Flip-flops before
     - Flip-flops after
     - Area before (um^2)
     - Area after (um^2)
   * - ``sbr_eq`` metro, P = 8
     - 1,185,786
     - 1,038,134
     - 162,756
     - 35,624
     - 184,347
     - 135,422
   * - ``sbr_eq`` campus, P = 8
     - 2,427,010
     - 2,130,038
     - 332,549
     - 66,321
     - 377,808
     - 276,544

The 10 x 10 multipliers are now about 85 % of the unit's cells.

The ``sbr_tr`` rows were measured again after the loop gains were registered in ``sbr_tr_lf``
and the detector sum got a third level at P = 64 (``SBR_UNITS=tr bash syn/synth.sh metro_p8``, and
``metro_p64``). The earlier RTL failed on two paths. The first ran from the unregistered gain
inputs ``ctl_tr_ki`` and ``ctl_tr_kp`` through the shift, the 3-operand 28-bit add and the
saturation of the loop filter (-132.1 ps at P = 8 and 64). The second added 10 operands of 28 bits
in the last sum of ``sbr_tr_ted`` at P = 64 (-24.5 ps). The loop filter now keeps 311.1 ps at
P = 8 and 389.7 ps at P = 64 from its gain registers, and ``sbr_tr_ted`` at P = 64 keeps 421.0 ps
from register to register and 118.6 ps with the port budgets. The worst path of the unit is then
in the CORDIC ``sbr_tr_cordic_v1`` at P = 64 (328.8 ps) and in the loop filter at P = 8. The
P = 64 run took 46 minutes with at most 3.6 GB, and the P = 8 run 6 minutes.

With the determinant detector and the campus clock tone, ``sbr_tr`` was timed again at P = 8 only
(``SBR_UNITS=tr bash syn/synth.sh metro_p8 campus_p8``). Metro has 386,483 cells and 27,922
flip-flops (300,755 and 24,625 before) and keeps 256.2 ps, campus has 424,948 cells and 28,527
flip-flops and keeps 243.2 ps, with 67.2 ps of hold in both. The worst paths are in the loop filter
(metro) and from register to register in ``sbr_tr_lag`` (campus). ``sbr_tr_det`` (365.7 ps metro,
406.7 ps campus from register to register), ``sbr_tr_ted`` and ``sbr_tr_lag`` fail on their own
only through the port budgets (at worst -74.9 ps) and pass in the unit. The unit has not been
timed at P = 64 with these changes.

Two classes fail on their own only through a port budget and pass in the parent, where the port
is driven by a register: ``sbr_tr_nco`` at P = 64 (-24.2 ps from ``freq``, 501.2 ps in ``sbr_tr``)
and ``sbr_dmap_lane`` at P = 8 (-269.1 ps from ``gain_y``, 248 ps in ``sbr_dmap``, before the lane
registered its gains).

Apart from the unbuffered reset, no class has a slew or capacitance violation. The worst setup
slack of ``sbr_fe`` inside a class is in ``sbr_fe_gs`` (485.3 ps at P = 64, 122,014 flip-flops in
the unit), and with the port budgets ``sbr_fe_gs`` and ``sbr_fe_lane`` keep 26.3 ps and 40.4 ps at
P = 64 on their own. The P = 64 row was measured again with the RTL of this revision.

``make pnr`` has run to completion for two units at P = 8 (metro), ``sbr_cdg``
(``make pnr SBR_UNIT=cdg``) and ``sbr_ctl``, and for one datapath piece, a demapper lane
(``make pnr SBR_UNIT=dmap SBR_TOP=sbr_dmap_lane SBR_PARAMS=``), which turns one symbol of each
polarization into its LLRs with the gain multiplies and the 16QAM distance arithmetic. A P = 8
demapper has 8 such lanes and a P = 64 one 65. The ``sbr_ctl`` run was made on the control unit with
its ambiguity fields and campus register rule, before the settle time was made tolerant of single
no-data cycles (a change of the sequencer and monitor only).

.. list-table::
   :header-rows: 1

   * - Item
     - ``sbr_cdg``
     - ``sbr_ctl``
     - ``sbr_dmap_lane``
   * - Instances after routing (standard cells, fill cells excluded)
     - 7,952, of which 468 flip-flops
     - 9,635, of which 1,164 flip-flops
     - 11,693, of which 596 flip-flops
   * - Standard-cell area
     - 914 um^2 in a 2,192 um^2 core
     - 1,169 um^2 in a 2,500 um^2 core
     - 1,418 um^2 in a 3,445 um^2 core
   * - Detailed routing
     - every net routed, 0 violations after the last iteration
     - every net routed, 0 violations after the last iteration
     - every net routed, 0 violations after the last iteration
   * - Worst setup slack, slow corner
     - 505.8 ps
     - 688.5 ps
     - 194.3 ps
   * - Worst hold slack
     - 15.4 ps (slow corner), 30.7 ps at the fast corner
     - 18.9 ps (slow corner), 29.9 ps at the fast corner
     - 24.0 ps (slow corner), 36.6 ps at the fast corner
   * - Antenna
     - no net or pin violation
     - no net or pin violation
     - the antenna reports list no violation
   * - Run time
     - 1 h 9 min in detailed routing, about 1 h 24 min in all
     - 25 min in detailed routing, about 1 h in all
     - 55 min in detailed routing, 1 h 32 min in all, beside eight simulation builds
   * - Gate-level checks (``make gate``)
     - both pass on the routed netlist
     - the reset and register-port check passes; the unit test reads internal signals of the
       design and does not run on a netlist
     - not run. The lane has no reset and no unit testbench of its own (``dmap_p8`` tests the
       whole unit)

``make gate`` (``syn/pnr/gate.sh``) runs two checks on the routed netlist of the unit in Icarus with
the platform's regular-threshold cell models. The first starts every register unknown, holds the
inputs at their idle values, releases ``rst_n`` after four cycles and requires every control output
to be known in each of the next eight cycles (``dv/gate/reset_<unit>.sv``). For ``sbr_ctl`` it
then reads ID, writes and reads back FE_SKEW_INT and reads an unmapped address through the
AXI4-Lite port. The second runs the unit's own testbench (``dv/unit/<unit>_p8``) on the netlist
where that testbench uses the ports only, and reports NOT RUN otherwise. The unit test of ``sbr_cdg`` took
about 25 minutes of simulation on the netlist.

Units at P = 64
~~~~~~~~~~~~~~~

Each unit of the shipped P = 64 builds was synthesized and timed on its own with the RTL of this
working copy, by

.. code-block:: sh

   SBR_UNITS=<unit> SBR_SYN_DIR=build/syn bash syn/synth.sh metro_p64

and with ``campus_p64`` for the campus rows. Cells and flip-flops count every instance of every
class in the unit, and slack is in ps. The machine was shared, so the run times below are
wall-clock times under load.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flip-flops
     - Worst setup slack
     - Worst hold slack
   * - ``sbr_eq`` (metro)
     - 7,399,033
     - 234,760
     - 314.3
     - 67.2
   * - ``sbr_dmap``
     - 839,839
     - 85,398
     - 290.7
     - 67.2
   * - ``sbr_foe``
     - 2,102,750
     - 165,599
     - 349.8
     - 67.2
   * - ``sbr_cdg``
     - 4,873
     - 468
     - 183.8
     - 67.2
   * - ``sbr_fs`` (metro)
     - 1,628,611
     - 77,900
     - 255.1
     - 67.2
   * - ``sbr_ctl`` (metro)
     - 7,078
     - 1,158
     - 389.8
     - 67.2
   * - ``sbr_ctl`` (campus)
     - 6,483
     - 1,010
     - 394.8
     - 67.2
   * - ``sbr_eqa`` (metro)
     - 2,313,695
     - 240,093
     - 347.6
     - 36.4
   * - ``sbr_eqa`` (campus)
     - 4,624,190
     - 476,805
     - 219.5
     - 36.4

The ``sbr_eq`` run took 26 minutes, the ``sbr_foe`` run 4 minutes, the ``sbr_cdg`` run 24 s and
each ``sbr_ctl`` run 3 minutes. The worst paths of ``sbr_foe`` and ``sbr_cdg`` start at unit inputs
(``ctl_foe_fine_shift`` and ``tr_tone_mag``) and are timed with the input budget. From register to
register their tops keep 719.2 ps and 693.6 ps. The ``sbr_fs`` run took 5 minutes, and its worst
path runs in the unit top from ``grid_start`` to the ``fs_sts_check_fail`` counter. The worst setup slack of
``sbr_eq`` is on the tap bus from the tap registers in the unit top to the 130 filters, where each
tap bit drives 66 loads (540.7 ps). The filter class ``sbr_eq_fir`` keeps 53.8 ps on its own with the
port budgets and 626.0 ps from register to register.

The error power of ``sbr_eqa`` adds the squares of 32 error components per block at P = 64.
``sbr_eqa_stat`` now adds them in groups of eight in one registered stage and the four group sums
in the next, one cycle more than at P = 8 and 16, where a single group remains (the adaptation
unit document gives the latency). The ``sbr_eqa`` run took 22 minutes. Its worst path runs in the
unit top from the block select ``sel_dd_q`` through the error multiplexer into the squares of
``sbr_eqa_stat`` (347.6 ps), and the gradient class ``sbr_eqa_grad`` (1,973,340 cells with its 540
complex multipliers and 120 adder trees) keeps 873.1 ps. On its own with the port budgets
``sbr_eqa_stat`` keeps 135.8 ps (582.6 ps from register to register). Timed alone with
``SBR_TOP=sbr_eqa_stat`` before the unit run, the class gave the same 135.8 ps with the port
budgets. The campus run (31 taps) took 76 minutes and has its worst path on the same route
(219.5 ps). Its tap class ``sbr_eqa_taps`` keeps 48.1 ps on its own with the port budgets and
746.3 ps from register to register.

``sbr_cpr`` had not finished synthesis at any size. Its phase search ``sbr_cpr_bps`` was one class
with every test phase of both search stages, 2,048 multipliers of 10 x 9 bits and 1,024 squarers in
one netlist for abc, and at P = 64 the derotation and decision of all 130 lane and polarization
pairs sat flat in the unit top. Each test phase is now a module of its own (``sbr_cpr_bps_phase``),
so the eight coarse phases, whose coefficients are constants, form eight small classes and the
eight fine phases one. The derotation and decision of one symbol is ``sbr_cpr_derot``. At P = 64
the window collection ``sbr_cpr_gather`` then took over 5 GB in technology mapping. It selected
each of its 128 window slots with a lane index computed from the beat offset, which synthesis maps
to a shifter across the whole 2,600-bit beat. Each slot is now an and-or select over the 32
offsets, each with a constant lane. The unit is bit-exact with the earlier RTL.

``sbr_dmap`` at P = 64 failed by 36.0 ps with the earlier RTL (837,180 cells). The path started at
the gain registers ``gain_x_d2`` and ``gain_y_d2`` in the unit top, each bit of which drove the
multipliers of all 65 lanes (501.5 ps to the lane inputs), and ended after the 12 x 21 multiply in
``sbr_dmap_lane``. Every lane now registers its own copy of the two gains from the same select, so
the latency and the results are unchanged and each lane has 40 more flip-flops. Synthesis merges
duplicate registers inside one module, which is why the copies are in the lane and not in the
top. The unit now meets timing with 290.7 ps from register to register inside the lane and
359.8 ps in the top, and the run took 34 minutes. On its own the lane class fails only through the
port budget, by 170.7 ps from the symbol input ``xq``, which the top drives from a register.

The slip detector ``sbr_cpr_slip`` failed the port budgets at P = 64 by 1,090.1 ps, from
``slot_lane`` to ``declared`` through its pilot chain. Each of the three pilot slots selected its
lane from the whole beat, and each pilot's offset took the quadrant correction declared by the
pilots before it in the same cycle. The lane select of every slot, its estimate flag, its expected
quadrant less Qc_read and its start window are now registered from the cycle-17 copies of the
slot signals, and a slot selects among its own 32 lanes only, because the pilots of a beat are 32
symbols apart. Only the signs of the derotated pilots and Qc_now are still taken in cycle 18. A
run needs at least three pilots, so no pilot before a slip sees a correction of the same cycle.
The declared slip is therefore found from the uncorrected offsets, and only the next run state
takes the corrected offsets of the pilots after it. Latency and results of the unit are unchanged.
The class alone was timed with

.. code-block:: sh

   SBR_UNITS=cpr SBR_TOP=sbr_cpr_slip SBR_SYN_DIR=build/syn bash syn/synth.sh metro_p64

and with ``metro_p8``.

.. list-table::
   :header-rows: 1

   * - Class
     - P
     - Cells
     - Flip-flops
     - Setup slack with port budgets
     - Setup slack, register to register
     - Hold slack
   * - ``sbr_cpr_slip``
     - 64
     - 742
     - 111
     - -142.5
     - 846.1
     - 109.4
   * - ``sbr_cpr_slip``
     - 8
     - 184
     - 33
     - 283.6
     - 1,382.6
     - 79.3

At P = 64 the remaining failure is from the sign inputs ``lane_neg_i`` and ``lane_neg_q`` to
``start_window``, ``corr`` and ``declared``, with both port budgets on one path. In the unit the
signs come from the registered outputs of the pilot rotators and the outputs go to the slip
records, the generation counters and the Qc registers. Because the unit has not been timed, the
slack of this path in the unit is not known.

Not run
~~~~~~~

- ``sbr_cdc`` at P = 64. Its elaboration takes 8 GB and about 9 minutes and gives 514 classes in
  25,644 instances, 236 of them constant twiddle multipliers and 245 rotators. Synthesis was
  stopped after 33 minutes in the coarse passes, before technology mapping. Timing takes 20 to
  50 s a class on the shared machine, so the 514 classes one after the other take several hours.
- ``sbr_cpr`` as a whole at P = 64, which leaves its slack in the parent unknown. Its elaboration
  takes 3 minutes and 0.7 GB and gives 23 classes. Synthesis of the unit before the change of
  the slip detector finished in 43 minutes with at most 3.8 GB, and Yosys counted 7,593,282
  cells, but its timing did not finish. Two later runs with the current RTL were stopped in
  elaboration because the shared machine ran short of memory.
- ``sbr_eq`` campus at P = 64 and campus ``sbr_fs`` (31 taps) at P = 64.
- The campus variant of ``sbr_eqa`` (31 taps) at P = 8. Its timing was stopped before the
  gradient class finished.
- The unit checks of ``make elab-full`` for ``metro_p64`` and ``campus_p64``. The check of the
  ``metro_p64`` top with every unit as a black box ran clean in 318 s with 6.1 GB.
- Timing with wire load or parasitics in ``make synth``. The layout flow is the only check with
  placement, clock tree and routing.
