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
#. Yosys synthesizes every class in a run of its own, with its children declared by their ports
   as black boxes (``synth -booth -noabc``), maps flip-flops with ``dfflibmap`` and logic with
   ``abc -D 2083`` against the regular-threshold slow libraries, with a ``BUFx2`` driver and a
   3.9 fF load on the boundary of the class. With these constraints abc buffers and sizes the high
   fan-out nets of the logic inside each class. The cells that the layout flow leaves out
   (``*x1p*``, ``*xp*``, ``SDF*``, ``ICG*``) are left out here too. The RAM wrappers stay black
   boxes.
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

A module without a clock port, such as ``sbr_eqa_kick``, is timed against a virtual clock of the
same period, so that its paths from port to port have 40% of the period, and its
register-to-register slack reads ``-``. Synthesis inserts no hold buffers, and an output that
comes straight from a flip-flop changes 92 to 94 ps after the edge (the flip-flop and one
inverter) against the 104 ps that ``syn/sbr.sdc`` asks an output to hold. ``syn/sbr_sta.tcl``
therefore times hold at the outputs with a minimum output delay of 0, so the hold column of
``make synth`` covers the paths that end at a register or a child and checks only that an output
does not change before the edge. The budget of 104 ps at the outputs is checked by the layout
flow, which inserts the hold buffers, at both corners.

A unit that finished is skipped by later runs (``build/syn/<key>/done``), and a netlist that was
written is reused (``netlist.done``). Remove the unit's folder to run it again.

``SBR_JOBS=<n>`` synthesizes up to n classes at once and times up to n classes of one level of the
hierarchy at once, a level being timed only when every level below it has its models.
``SBR_STEPS=elab`` stops after the classes are written, ``SBR_STEPS=synth`` after the netlists,
and ``SBR_STEPS=time`` times the netlists of an earlier run. ``SBR_CLASSES`` limits a synthesis
run to the named classes, and a class whose netlist was written is kept by later runs, so the
classes that need the most memory can be run apart from the others. A timing run before every
netlist is written times the levels of the hierarchy up to the first class without a netlist.
``SBR_PARAMS`` sets parameters of the top taken with ``SBR_TOP`` (``SBR_PARAMS="INVERSE=1
OUTW=10"``). ``SBR_MODELS`` names modules of the unit that are read as black boxes, so that a
unit too large to elaborate whole can be timed from its parts. Each instance of such a module is
timed with the timing model of a finished one-module run of that module (``SBR_TOP``) with the
same parameters. The model has one line in the unit's tables with the cells and flip-flops of
that run, the slack of its top with the port budgets, and the lowest register-to-register and
hold slack of its classes. The run is found by its folder, which names the parameters that differ
from the module's defaults in the order of the module header, so ``SBR_PARAMS`` must give them in
that order. The unit's folder then ends in ``_models``. The elaboration and the synthesis of a
large unit at P = 64 need several GB, while OpenSTA needs well under 1 GB for a class, so the two
steps can be scheduled apart on a shared machine.
Because abc depends on the order of the netlist it is given, a class synthesized on its own can
differ by about 1 % in cells and by some ps in slack from the same class in a run of the whole
unit. On the documented RTL, ``sbr_ctl`` at P = 8 has 7,125 cells and 401.1 ps class by class
against 7,132 cells and 420.8 ps in one run, and ``sbr_cdg`` 4,856 cells and 169.1 ps against
4,873 cells and 183.8 ps.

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
     - 625 ps max, -104 ps min (the output holds 104 ps after the edge)
   * - Input driver
     - ``BUFx2_ASAP7_75t_R``
   * - Output load
     - 2 fF
   * - Corner
     - SS, RVT, NLDM (``make synth``); SS for setup and FF for hold (``make pnr``)

The minimum delays close hold across a boundary between two units. Every output must hold its
value for 104 ps after the edge, which is the hold that every input takes from its driver.

Recovery and removal checks on the asynchronous resets are switched off in ``make synth`` because
the reset nets are not buffered until placement. The layout flow checks them inside the piece it
lays out, where ``dp_rst_n`` is an input port with the port budgets.

The release of the datapath soft reset is not timed by any run. The net runs from the
``dp_rst_n_q`` flip-flop of the control unit to the asynchronous resets of the ten other units
(17,527 flip-flops in metro at P = 8, several times more at P = 64). Every sink must leave reset in
the cycle after the release, because the control unit issues ``cmt_now`` and reloads the units in
that cycle. No layout or timing run contains the whole net, so its recovery and removal at either
corner is a sign-off item that is not met.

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

Each row below was measured on the RTL of its unit when that unit was finished, one unit at a
time. Slack is in ps at the slow corner, and cells count every instance of every class in the
unit. The paragraphs after the table give the rows that come from later runs and the RTL they
were measured on.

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
   * - ``sbr_cpr``
     - 8
     - 1,424,997
     - 35.6
     - 43.1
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

The ``sbr_eq`` rows come from the documented RTL (``SBR_UNITS=eq bash syn/synth.sh metro_p8``, and
``campus_p8``). Each filter forms the exact products, adds up to eight of them in a first
registered stage and the rest with the rounding shift and the saturation in a second, and delays
its 12-bit outputs to keep the documented latency. In the table below, before is earlier RTL with
a register after every level of the adder tree and with round and saturation stages that pass
their input unchanged at a zero shift, and after is the documented RTL.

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

The 10 x 10 multipliers make up about 85 % of the unit's cells.

The ``sbr_tr`` rows come from RTL that registers the loop gains in ``sbr_tr_lf`` and forms the
detector sum in three levels at P = 64, and that has neither the determinant detector nor the
campus clock tone (``SBR_UNITS=tr bash syn/synth.sh metro_p8``, and ``metro_p64``). Without the
gain registers and with two levels, the unit failed on two paths. The first ran from the
unregistered gain inputs ``ctl_tr_ki`` and ``ctl_tr_kp`` through the shift, the 3-operand 28-bit
add and the saturation of the loop filter (-132.1 ps at P = 8 and 64). The second added 10
operands of 28 bits in the last sum of ``sbr_tr_ted`` at P = 64 (-24.5 ps). With the registers
and the third level the loop filter keeps 311.1 ps at P = 8 and 389.7 ps at P = 64 from its gain
registers, and ``sbr_tr_ted`` at P = 64 keeps 421.0 ps from register to register and 118.6 ps with
the port budgets. The worst path of the unit is in the CORDIC ``sbr_tr_cordic_v1`` at P = 64
(328.8 ps) and in the loop filter at P = 8. The P = 64 run took 46 minutes with at most 3.6 GB,
and the P = 8 run 6 minutes.

With the determinant detector and the campus clock tone, ``sbr_tr`` was timed at P = 8 only
(``SBR_UNITS=tr bash syn/synth.sh metro_p8 campus_p8``). Metro has 386,483 cells and 27,922
flip-flops (300,755 and 24,625 in the table row without them) and keeps 256.2 ps, campus has
424,948 cells and 28,527
flip-flops and keeps 243.2 ps, with 67.2 ps of hold in both. The worst paths are in the loop filter
(metro) and from register to register in ``sbr_tr_lag`` (campus). ``sbr_tr_det`` (365.7 ps metro,
406.7 ps campus from register to register), ``sbr_tr_ted`` and ``sbr_tr_lag`` fail on their own
only through the port budgets (at worst -74.9 ps) and pass in the unit. The metro figures at
P = 64 follow below, and the campus figures at P = 64 after them.

The loop filter with the unwrapped error limited to half a turn and with the lock count was timed
at P = 64 on its own
(``SBR_UNITS=tr SBR_TOP=sbr_tr_lf SBR_SYN_DIR=build/syn_classes bash syn/synth.sh metro_p64``).

.. list-table::
   :header-rows: 1

   * - Class
     - P
     - Cells
     - Flip-flops
     - Setup slack with port budgets
     - Setup slack, register to register
     - Hold slack
   * - ``sbr_tr_lf``
     - 64
     - 1,104
     - 89
     - 293.8
     - 342.3
     - 79.2
   * - ``sbr_tr_lf`` with the frequency condition of the lock indicator
     - 64
     - 1,675
     - 137
     - 279.0
     - 309.9
     - 79.8

The frequency condition adds two 21-bit leaky sums, a 6-bit count and their comparison (571 cells
and 48 flip-flops). Its row was measured with the same command in 58 s and 135 MB. The layout of
``sbr_tr_loop`` and the whole-unit figures below were measured on RTL without it.

A run of ``sbr_tr_det`` alone with the same command, on the detector that takes the last
interpolant of the previous block from ``sbr_tr_ted``, was stopped in technology mapping when the
shared machine ran out of memory, and so was a run of the whole metro unit at P = 64 on RTL
without the determinant detector and the campus clock tone. The whole unit at P = 64 in one run
(``SBR_UNITS=tr SBR_SYN_DIR=build/syn bash syn/synth.sh metro_p64`` and ``campus_p64``) was not
timed with the determinant detector and the campus clock tone. The metro run waited over an hour
for a heavy-job slot and was withdrawn, and the campus run was stopped in synthesis after 39
minutes.

The metro unit with the determinant detector was synthesized class by class at P = 64, with the
netlists in the memory-heavy slot of the shared machine and the timing outside it:

.. code-block:: sh

   SBR_UNITS=tr SBR_JOBS=3 SBR_STEPS=synth SBR_SYN_DIR=build/syn bash syn/synth.sh metro_p64
   SBR_UNITS=tr SBR_JOBS=4 SBR_STEPS=time SBR_SYN_DIR=build/syn bash syn/synth.sh metro_p64

The netlists of its 25 classes took 34 minutes, with at most 2.2 GB in one process and 6.2 GB
summed over the three class syntheses that ran at once. The interpolator ``sbr_tr_farrow``
(356,229 cells, four instances), the detector ``sbr_tr_det`` (382,599 cells) and ``sbr_tr_ted``
(276,015 cells) took most of that time. The timing took 42 minutes with at most 1.5 GB
(OpenSTA on ``sbr_tr_det``). The unit has 2,624,607 cells and 186,886 flip-flops and meets timing
with 342.3 ps, in the loop filter ``sbr_tr_lf`` from register to register, and 67.2 ps of hold. The
unit top keeps 448.1 ps. Every class meets hold, and every one but ``sbr_tr_det`` and
``sbr_tr_ted`` meets setup on its own with the port budgets.

.. list-table::
   :header-rows: 1

   * - Class (metro, P = 64)
     - Cells
     - Flip-flops
     - Setup slack with port budgets
     - Setup slack, register to register
     - Hold slack
   * - ``sbr_tr_farrow``
     - 356,229
     - 24,847
     - 63.7
     - 697.5
     - 73.8
   * - ``sbr_tr_eb``
     - 201,327
     - 25,934
     - 1,018.2
     - 1,223.2
     - 78.1
   * - ``sbr_tr_mupow``
     - 108,027
     - 6,774
     - 369.5
     - 862.6
     - 67.2
   * - ``sbr_tr_nco``
     - 21,366
     - 2,789
     - 312.4
     - 844.3
     - 67.2
   * - ``sbr_tr_cordic``
     - 1,549
     - 151
     - 567.1
     - 567.1
     - 67.2
   * - ``sbr_tr_cordic_v1``
     - 2,299
     - 217
     - 364.4
     - 364.4
     - 67.2
   * - ``sbr_tr_lf``
     - 1,104
     - 89
     - 293.8
     - 342.3
     - 79.2
   * - ``sbr_tr_det`` (with its eight accumulators)
     - 493,209
     - 15,600
     - -55.4
     - 394.0
     - 67.2
   * - ``sbr_tr_det_acc`` (with its three sums)
     - 18,342
     - 889
     - 189.7
     - 578.9
     - 74.8

``sbr_tr_det`` fails on its own only through the input budget, by 55.4 ps from ``in_yq[543]``
to ``qxy_re_s8[969]``. The path has 33 cells after the input buffer: the difference of the
neighbouring Y samples (``wi``, ``wq``) and the two products and their sum of the Q term, 1,494 ps
after the 625 ps budget. The port is driven through ``sbr_tr_ted`` by the output registers of the
interpolator (``y_s7`` of ``sbr_tr_farrow``), so the path is timed again in ``sbr_tr`` with their
real arrival, and it passes there. ``sbr_tr_ted`` (276,008 cells of its own) fails on its own by
67.3 ps on the same path through its port ``in_yq`` and keeps 431.5 ps from register to register.
The interpolants ``in_xi`` to ``in_yq`` of both classes are registered inside the unit:
``sbr_tr`` connects the interpolator output (``interp``, which is ``y_s7``) to ``sbr_tr_ted``, and
``sbr_tr_ted`` passes the same bus to ``sbr_tr_det``, with no logic on the way. The two classes
are therefore left as they are, and their input budget only matters when they are timed alone.

The lowest of the other classes is in ``sbr_tr_farrow``, from its input ``mu2`` to the product registers of
lane 103 (63.7 ps with the 625 ps input budget), while the class keeps 697.5 ps from register to
register. The sum classes (``sbr_tr_sum`` to ``sbr_tr_sum_v9``) register their results and have
no path from register to register, and the lowest of them, ``sbr_tr_sum_v1`` in the detector,
keeps 55.2 ps from its ``terms`` input.

Each build holds the last interpolant of the previous block in one register. In metro it is kept
in ``sbr_tr_ted`` (32 flip-flops), which uses it for its own product across the block boundary and
passes it to the Q cross term of ``sbr_tr_det`` through ``in_last``. In campus the newest entry of
the delay line of ``sbr_tr_lag`` is the same sample and the lagged determinant does not read
``in_last``, so ``sbr_tr_ted`` keeps no copy there and drives the port with zero. The copy must be
left out in the RTL, because the class-by-class runs of ``syn/synth.sh`` synthesize ``sbr_tr_ted``
with the detector as a black box and keep a register there that a flat synthesis removes. On this
RTL the unit tests ``tr_p8``, ``tr_p64``, ``tr_campus_p8`` and ``tr_campus_p16`` pass with every
output equal to the model, and ``make lint`` of the P = 8 builds and ``make elab`` are clean.

The campus unit at P = 64, with the clock-tone detector on the lagged cross products of
``sbr_tr_lag``, was run in the same steps with ``campus_p64`` and the RTL with one copy of the
last interpolant. ``sbr_tr_lag`` ran alone in a memory slot of 10 GB, and the detector classes
were timed ahead of the script's level order with the OpenSTA call of ``syn/synth.sh``, because
they do not depend on ``sbr_tr_lag``:

.. code-block:: sh

   SBR_UNITS=tr SBR_STEPS=elab SBR_SYN_DIR=build/syn bash syn/synth.sh campus_p64
   SBR_UNITS=tr SBR_JOBS=2 SBR_STEPS=synth SBR_CLASSES="<21 classes>" SBR_SYN_DIR=build/syn \
     bash syn/synth.sh campus_p64
   SBR_UNITS=tr SBR_STEPS=synth SBR_CLASSES=sbr_tr_lag SBR_SYN_DIR=build/syn \
     bash syn/synth.sh campus_p64
   SBR_UNITS=tr SBR_JOBS=2 SBR_STEPS=time SBR_SYN_DIR=build/syn bash syn/synth.sh campus_p64

The elaboration took 12 s with 0.41 GB and gave 22 classes. The 21 classes other than
``sbr_tr_lag`` were synthesized in 5.5 minutes with at most 1.78 GB in one process, and the
classes of the lowest level were timed in 10.9 minutes with at most 1.49 GB. ``sbr_tr_lag`` holds
3,120 products of 9 x 9 bits, 24 for each of the 130 interpolants. Its synthesis took 28.4 minutes
with at most 5.78 GB in Yosys, beside 0.75 GB in abc, and gave 1,217,675 cells and 53,605
flip-flops. Runs limited to 3.2 GB and 6.0 GB, the shares that could be reserved at the time, were
stopped before they finished.
The ``sbr_tr_det`` row comes from the documented RTL, with the negation of the determinant at an
odd lag (``SBR_UNITS=tr SBR_TOP=sbr_tr_det SBR_PARAMS= bash syn/synth.sh campus_p64``). OpenSTA on
it took 48 minutes with 0.66 GB. The detector keeps
182.2 ps with its port budgets, from ``in_qcross`` into the sums of ``sbr_tr_det_acc_v1``, and
355.5 ps from register to register, and the negation is not among its 20 worst paths. The turn of
the loop tone by the lag sits in ``sbr_tr_ted``, which has no timing at P = 64 in campus (see
below). ``sbr_tr_lag`` fails on its own through the input budget, by
91.5 ps from ``in_xq[562]`` to ``qcross_s8[4146]``, with the lag shift, the mate difference and the
product (31 cells, 1,528 ps after the 625 ps budget). Its inputs are the interpolator registers
``y_s7``, passed on unchanged by ``sbr_tr_ted`` as for the detector, so the path is timed again in
``sbr_tr_ted`` and ``sbr_tr`` with their real arrival. OpenSTA on ``sbr_tr_lag`` wrote these
reports after 5 minutes and was stopped after 43 minutes at 5.0 GB, before it gave the
register-to-register slack and the timing model, so ``sbr_tr_ted`` and the unit top were not
timed. The interpolator, the elastic buffer, the NCO, its powers,
the two CORDIC classes and the loop filter give the figures of the metro tables, the loop filter
those with the frequency condition of the lock indicator.

.. list-table::
   :header-rows: 1

   * - Class (campus, P = 64)
     - Cells
     - Flip-flops
     - Setup slack with port budgets
     - Setup slack, register to register
     - Hold slack
   * - ``sbr_tr_lf``
     - 1,675
     - 137
     - 279.0
     - 309.9
     - 79.8
   * - ``sbr_tr_lag``
     - 1,217,675
     - 53,605
     - -91.5
     - not known (stopped)
     - 96.4
   * - ``sbr_tr_det`` (with its eight accumulators)
     - 235,157
     - 11,182
     - 182.2
     - 355.5
     - 67.2
   * - ``sbr_tr_det_acc_v1`` (cross channels, 520 terms, with its three sums)
     - 36,462
     - 1,684
     - 188.4
     - 582.2
     - 74.8

Two classes fail on their own only through a port budget and pass in the parent, where the port
is driven by a register: ``sbr_tr_nco`` at P = 64 (-24.2 ps from ``freq``, 501.2 ps in ``sbr_tr``)
and ``sbr_dmap_lane`` at P = 8 (-269.1 ps from ``gain_y``, 248 ps in ``sbr_dmap``, measured on RTL
in which the lane did not register its gains).

Apart from the unbuffered reset, no class has a slew or capacitance violation. The worst setup
slack of ``sbr_fe`` inside a class is in ``sbr_fe_gs`` (485.3 ps at P = 64, 122,014 flip-flops in
the unit), and with the port budgets ``sbr_fe_gs`` and ``sbr_fe_lane`` keep 26.3 ps and 40.4 ps at
P = 64 on their own. The P = 64 row comes from a later run than the P = 8 row. Both were measured
on RTL in which ``sbr_fe_lane`` was one module. The documented RTL splits the lane into
``sbr_fe_delay``, ``sbr_fe_interp`` and ``sbr_fe_mean`` for layout, with the same logic, and
``syn/synth.sh`` synthesizes and times the three as classes of their own. The front end has not
been run through ``syn/synth.sh`` in that form.

Layout
~~~~~~

A unit with fewer than 40,000 cells at P = 8 is laid out whole. A larger unit is laid out as the
largest piece under 40,000 cells that carries the unit's own logic, for example one lane, one
transform group or one test phase. A piece is a module of the unit folder (``SBR_TOP`` and
``SBR_PARAMS``) or a top in ``syn/pnr/pieces`` that joins modules of the unit as the unit
connects them or instantiates one module with the unit's parameters or at a reduced size. Where
a smaller piece was taken, the reason column says why.

``syn/pnr/report.py <top>...`` prints the figures of finished runs from the flow's reports, with
``BUILD_DIR`` set as for ``make pnr``. It fails on a missing report or section, a DRC or antenna
violation after detailed routing, an open net or a negative setup or hold slack at either corner.
The slack at each corner comes from ``syn/pnr/corners.tcl``, which the flow runs after extraction
and which writes ``6_corners.rpt``. Cells are counted after routing without fill cells, and slack
is in ps. The run time is the sum of the wall-clock times of the flow steps and the memory is the
largest peak of any step. Both are read from the step logs by the same script, which also lists
the violations left after each iteration of the detailed router.

.. list-table::
   :header-rows: 1

   * - Piece (``make pnr`` arguments)
     - Reason for the choice
     - Cells (flip-flops)
     - Setup slack, slow and fast corner
     - Hold slack, slow and fast corner
     - Gate-level checks (``make gate``)
     - Run time, peak memory, detailed routing
   * - ``sbr_cdc_group`` (``SBR_UNIT=cdc SBR_TOP=sbr_cdc_group SBR_PARAMS=``)
     - The compensator has 4,022,599 cells at P = 8, and a parallel stage or a whole transform
       is far over the limit. The piece is lane 5 of forward stages 0 to 2, the first radix-2^3
       group at P = 8, chained as ``sbr_cdc_xform`` chains them: three delay-feedback
       butterflies with a quarter turn, the 11,585 factor and a general twiddle from the table.
       One lane of one stage (``sbr_cdc_sdf``) has about 1,000 cells. The synthesis step of the
       flow counts 13,701 cells.
     - 14,091 (1,079)
     - 468.4, 1,037.1
     - 26.3, 27.5
     - ``reset_cdc_group`` and ``test_cdc_group`` pass on the routed netlist.
     - 45 min, 5.9 GB, six iterations (2,554, 191, 82, 2, 2 and 0 violations)
   * - ``sbr_cdg`` (``SBR_UNIT=cdg``)
     - The whole unit (7,238 cells in the synthesis step of the flow).
     - 7,864 (477)
     - 544.6, 1,052.7
     - 11.2, 16.6
     - ``reset_cdg`` and ``test_cdg`` pass on the routed netlist.
     - 38 min, 3.3 GB, six iterations (1,909, 155, 100, 2, 2 and 0 violations)
   * - ``sbr_cpr_bps_metric`` (``SBR_UNIT=cpr SBR_TOP=sbr_cpr_bps_metric SBR_PARAMS=``)
     - Carrier phase has 1,611,538 cells at P = 8. A test phase of the search with its rotation
       has 41,973 cells and is over the limit. The window metric of one test phase (64 level
       errors and squares and the sums over 32 symbols) is the largest module under it, and an
       engine holds 32 of them. It has 27,224 cells in ``syn/synth.sh`` and 32,747 in the
       synthesis step of the flow.
     - 34,140 (1,158)
     - 448.1, 1,037.6
     - 47.3, 46.2
     - ``reset_cpr_bps_metric`` and ``test_cpr_bps_metric`` pass on the routed netlist.
     - 1 h 34 min, 8.7 GB, five iterations (6,460, 475, 212, 8 and 0 violations)
   * - ``sbr_ctl`` (default)
     - The whole unit (7,702 cells in the synthesis step of the flow).
     - 10,412 (1,226)
     - 583.3, 719.7
     - 16.0, 27.4
     - ``reset_ctl`` and ``test_ctl`` pass on the routed netlist.
     - 41 min, 3.5 GB, five iterations (2,497, 258, 101, 3 and 0 violations)
   * - ``sbr_dmap_lane`` (``SBR_UNIT=dmap SBR_TOP=sbr_dmap_lane SBR_PARAMS=``)
     - The demapper has 124,900 cells at P = 8. The lane turns one symbol of each polarization
       into its LLRs with the gain multiplies and the 16QAM distance arithmetic, and the unit
       has 8 lanes at P = 8 and 65 at P = 64.
     - 11,693 (596)
     - 194.3, 888.5
     - 24.0, 25.7
     - ``reset_dmap_lane`` and ``test_dmap_lane`` pass on the routed netlist.
     - 32 min, 4.1 GB, six iterations (2,126, 152, 51, 3, 3 and 0 violations)
   * - ``sbr_eq_group`` (``SBR_UNIT=eq SBR_TOP=sbr_eq_group SBR_PARAMS=``)
     - The equalizer has 1,038,134 cells at P = 8, and one filter of 15 taps (``sbr_eq_fir``)
       has 56,273. The piece is ``sbr_eq_fir`` with 4 taps, one group of eight complex products
       with the rounding and the saturation of the filter. With 8 taps (two groups and their
       total) the synthesis step of the flow counted 51,674 cells, over the limit, and with 4
       taps it counts 25,971.
     - 26,739 (387)
     - 187.8, 888.7
     - 79.8, 35.2
     - ``reset_eq_group`` and ``test_eq_group`` pass on the routed netlist.
     - 1 h 6 min, 6.8 GB, four iterations (3,907, 326, 111 and 0 violations)
   * - ``sbr_eqa_sing`` (``SBR_UNIT=eqa SBR_TOP=sbr_eqa_sing SBR_PARAMS=``)
     - The adaptation has 553,357 cells at P = 8. The gradient (120 complex multipliers for 15
       taps) and the tap accumulators (``sbr_eqa_taps``, 81,132 cells) are over the limit. A
       gradient or tap class cut by its ``NTAPS`` parameter would give a larger piece and was not
       prepared. The singularity and separation detector, with eleven products, the sums of
       256-beat windows, the singularity sums over four of them and the correlation, cumulant and
       fourth-moment tests, stands alone (25,108 cells in ``syn/synth.sh`` and 34,622 in the
       synthesis step of the flow).
     - 35,433 (1,536)
     - 344.3, 724.1
     - 66.1, 32.2
     - ``reset_eqa_sing`` and ``test_eqa_sing`` pass on the routed netlist.
     - 1 h 36 min, 9.2 GB, five iterations (5,905, 531, 255, 6 and 0 violations)
   * - ``sbr_fe_interp_dc`` (``SBR_UNIT=fe SBR_TOP=sbr_fe_interp_dc SBR_PARAMS=``)
     - The front end has 232,890 cells at P = 8, with four lanes beside two Gram-Schmidt stages.
       The Gram-Schmidt stage (``sbr_fe_gs``) counts 56,122 cells in the synthesis step of the
       flow and a whole lane 46,308, both over the limit. The piece joins the fractional-delay
       interpolator of one lane with its mean removal and overrange counter as the lane connects
       them, and leaves out only the history and integer delay (see below). The synthesis step
       of the flow counts 38,238 cells.
     - 39,957 (2,090)
     - 331.6, 973.3
     - 63.6, 32.2
     - ``reset_fe_interp_dc`` and ``test_fe_interp_dc`` pass on the routed netlist.
     - 2 h 41 min, 11.1 GB, five iterations (7,655, 704, 382, 12 and 0 violations)
   * - ``sbr_foe_angle`` (``SBR_UNIT=foe SBR_TOP=sbr_foe_angle SBR_PARAMS=``)
     - ``sbr_foe_est`` has 229,696 cells at P = 8. Its fourth-power lanes and its accumulator are
       written inline in ``sbr_foe_est`` and cannot stand alone without a change of the RTL. The
       piece is the 16-step vectoring cordic of the coarse estimate with the estimator's widths
       (27-bit x and y, 28-bit z). The synthesis step of the flow counts 11,544 cells.
     - 11,813 (1,205)
     - 741.2, 1,151.7
     - 36.5, 30.5
     - ``reset_foe_angle`` and ``test_foe_angle`` pass on the routed netlist.
     - 26 min, 4.3 GB, six iterations (2,340, 191, 100, 4, 4 and 0 violations)
   * - ``sbr_fs_lane`` (``SBR_UNIT=fs SBR_TOP=sbr_fs_lane SBR_PARAMS=``)
     - The frame synchronizer has 231,177 cells at P = 8. The lane is the training correlator of
       one candidate start, with its sign-tap adder tree, the four pair metrics and the decision,
       and the unit has 130 lanes at P = 64. It has 11,836 cells in ``syn/synth.sh`` and 13,940
       in the synthesis step of the flow.
     - 14,628 (481)
     - 495.3, 1,024.0
     - 83.8, 19.3
     - ``reset_fs_lane`` and ``test_fs_lane`` pass on the routed netlist.
     - 35 min, 5.1 GB, six iterations (1,952, 138, 64, 2, 2 and 0 violations)
   * - ``sbr_tr_loop`` (``SBR_UNIT=tr SBR_TOP=sbr_tr_loop SBR_PARAMS="P 8"``)
     - Timing recovery has 386,483 cells at P = 8. The loop filter, with its gain shifts and
       saturating integrator, and the NCO phase accumulator form the feedback path of the unit,
       and the loop filter holds the worst path of the unit at P = 8. The two have 5,745 cells in
       the synthesis step of the flow.
     - 6,438 (544)
     - 451.9, 1,006.2
     - 18.5, 15.3
     - ``reset_tr_loop`` and ``test_tr_loop`` pass on the routed netlist.
     - 30 min, 2.4 GB, four iterations (1,573, 126, 62 and 0 violations)

Every finished run in the table routed every net with no DRC violation left after the last
iteration of the detailed router, and its antenna check listed no violation. Every piece was laid
out on the documented RTL with the constraints given above. ``sbr_cdc_group``, ``sbr_ctl``,
``sbr_eqa_sing`` and ``sbr_fs_lane`` were laid out last, one at a time, beside simulations and
model runs on a machine with two cores, with the flow command of ``make pnr`` and two threads
(``NUM_CORES=2``). ``sbr_tr_loop``, ``sbr_eq_group``, ``sbr_cpr_bps_metric`` and
``sbr_fe_interp_dc`` were laid out the same way two at a time, and the out-of-memory killer stopped
the detailed routing of ``sbr_fe_interp_dc`` once, after 59 min, after which the flow was resumed
from its global-routing result. The run time of the table adds up the step logs that the finished
run left. Run times were measured on shared machines. ``test_eqa_sing`` drives and checks only the
ports of the singularity test. The singularity sums of ``sbr_eqa_sing`` have a reset because,
without it, the gate-level run of ``test_eqa_sing`` on the routed netlist read an unknown
singularity verdict in every window, although the RTL passes.

The front-end lane has three modules, which ``sbr_fe_lane`` joins. A layout of the whole lane
(``sbr_fe_lane``, 38,387 cells in ``syn/synth.sh``) ended after global routing because the 11 GB
share for its detailed router did not come free in time, so it has no routed netlist, and
``syn/pnr/report.py sbr_fe_lane`` fails. The synthesis step of the flow counts 46,308 cells for
the lane, over the limit as the flow counts it. ``reset_fe_lane`` and ``test_fe_lane`` pass on the
RTL of the whole lane. The cell counts below are from the synthesis step of the flow only (the
``synth`` target of the flow's makefile with the arguments of ``make pnr``).

.. list-table::
   :header-rows: 1

   * - Module
     - Content
     - Cells
   * - ``sbr_fe_delay``
     - Capture, deskew history and integer delay (stages 1 and 2)
     - 8,232
   * - ``sbr_fe_interp``
     - Tap set, tap products and tap sum of the fractional delay (stages 2 to 4)
     - 35,157
   * - ``sbr_fe_mean``
     - Block sum, mean loop, mean removal and overrange counter
     - 3,800
   * - ``sbr_fe_delay`` and ``sbr_fe_interp`` in one module
     - The deskew of one lane
     - 43,088
   * - ``sbr_fe_interp_dc`` (``syn/pnr/pieces``)
     - ``sbr_fe_interp`` and ``sbr_fe_mean``
     - 38,238
   * - ``sbr_fe_gs``
     - One Gram-Schmidt stage
     - 56,122

The deskew of a lane is over the limit on its own, so the largest piece under it is the
interpolator with the mean removal. In the lane its inputs ``taps_in_s2`` and ``adc_s1`` are
registers of ``sbr_fe_delay``, and in the piece they are ports with the 625 ps input budget.

The piece was laid out with the flow command of ``make pnr`` and two threads. Global routing left
no overflow. The worst setup path at the slow corner runs from the port ``taps_in_s2`` through a
tap product into ``prod_s3``. The piece includes the step gear of the DC removal (the input
``dc_settled`` and the choice of two shifts ahead of the mean accumulator in ``sbr_fe_mean``); the
count that drives the input lives in ``sbr_fe`` outside the lane. ``test_fe_interp_dc`` drives
that input at random.

The figures of the whole-lane run after global routing (427.1 ps of setup slack at the slow
corner and 27.6 ps of hold at the fast corner, 49,017 cells with 1,788 tap cells) were read by
``syn/pnr/grt_corners.tcl``, which loads ``5_1_grt.odb``, estimates the parasitics from the
global routes and prints the worst slack at each corner and the cell usage:

.. code-block:: sh

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/pnr/config.mk \
     WORK_HOME=$PWD/build/syn/pnr_grt SBR_UNIT=fe SBR_TOP=sbr_fe_lane SBR_PARAMS= \
     RESULTS_DIR=$PWD/build/syn/pnr/results/asap7/sbr_fe_lane_p8/base \
     run RUN_SCRIPT=$PWD/syn/pnr/grt_corners.tcl

Its log goes to a separate ``WORK_HOME`` to keep it out of the step logs that
``syn/pnr/report.py`` adds up.

``make gate`` (``syn/pnr/gate.sh``) runs two checks on the routed netlist of a unit or piece in
Icarus with the platform's regular-threshold cell models, and takes the piece from ``SBR_TOP`` as
``make pnr`` does. The first starts every register unknown, holds the inputs at their idle values,
releases ``rst_n`` after four cycles and requires every control output to be known in each of the
next eight cycles (``dv/gate/reset_<piece>.sv``). A piece without a reset (``sbr_fs_lane``,
``sbr_dmap_lane``, ``sbr_cpr_bps_metric``, ``sbr_eq_group``) gets idle inputs from the start, and
its outputs must be known once the pipeline has flushed. The compensator group has no control
output, so its data outputs must be known and zero once zeros have passed its 22-cycle pipeline.
For ``sbr_ctl`` the first check then reads ID, writes and reads back FE_SKEW_INT and reads an
unmapped address through the AXI4-Lite port. The second runs the piece's own test
(``dv/gate/test_<piece>.sv``) or, for a whole unit, the unit's testbench (``dv/unit/<unit>_p8``)
where that testbench uses the ports only, and reports NOT RUN otherwise. Given ``rtl`` as its
second argument, ``syn/pnr/gate.sh`` runs the same checks on the RTL of the unit folder and of
``syn/pnr/pieces``. There the reset check and the own test of every piece in the table pass. Every test of a piece compares each output
with a model written from the unit's document, as listed below.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and expected behaviour
   * - ``test_cdg``
     - A fill at 0 and one at 4,200 ps/nm, a load to -800 ps/nm in steps of at most 1,500 ps/nm
       with a gap of 300 cycles, and a scan from -400 to 1,000 ps/nm in steps of 400 with a tone
       that peaks at 400 ps/nm. Each of the 11 fills is compared bin by bin with the phase
       recurrence and the sine table of the generator document, and the test checks the write
       order, the first write in cycle 6 of a step, the request one cycle after the fill or
       exactly at the end of the gap, the setting shown after each acknowledge and the scan
       result.
   * - ``test_dmap_lane``
     - 3,000 symbols with the modulation changing every few symbols, new gains on every symbol
       one cycle ahead, unused symbols, components near the levels, anywhere and at the decision
       edges. The slot and both distances are compared with the LLR and noise-variance rules of
       the demapper document, with saturated and unsaturated LLRs.
   * - ``test_fs_lane``
     - Both trainings, plain and conjugated, in every quadrant, training with symbol errors near
       the threshold and random windows, against a model of the correlator section.
   * - ``test_tr_loop``
     - The loop filter against a model of the loop filter and lock indicator sections through
       pull-in, loss of lock, a clear and relock, with the unwrapped error held to half a turn,
       and the NCO block sizes against the sign of the spacing.
   * - ``test_fe_lane``
     - 6,400 blocks with the skew and the mean-removal shift changing every 20 to 80 cycles
       (including shift 0), dropped blocks and overrange bursts. From block 1,500 on, 4,600
       blocks at the ADC extremes saturate the counter, and clears come before and after. Every
       sample is compared with the deskew and mean-removal rules and the counter with the
       overrange rule of the front-end document.
   * - ``test_fe_interp_dc``
     - 6,400 cycles of new integer-delay windows around a moving offset and new raw captures,
       with the fraction and the mean-removal shift changing every 20 to 80 cycles (including
       shift 0). A phase at fraction 16 drives the mean to either extreme and then gives
       differences of exactly 4,095, 4,096, -4,096 and -4,097 and others past the output range.
       From cycle 1,500 the captures saturate the counter, with clears before and after. Every
       sample is compared with the deskew and mean-removal rules and the counter with the
       overrange rule of the front-end document.
   * - ``test_cpr_bps_metric``
     - 402 windows of QPSK, 16QAM and mixed symbols near the levels, anywhere in range and at
       the 16QAM level boundary, including windows at the largest component. The four partial
       sums and the metric are compared with the level-error rule of the carrier-phase document.
   * - ``test_eq_group``
     - 2,000 beats of samples and taps at the extremes, anywhere, or near a converged filter,
       compared with the filtering rule of the equalizer document, with saturated outputs.
   * - ``test_cdc_group``
     - 300 blocks of random and full-scale samples. Every point leaving stage 2 is compared with
       the fixed-point forward transform of the compensator document, 22 cycles after its input.
   * - ``test_eqa_sing``
     - 15 windows of 1,024 beats with gaps, with one source on both outputs, two independent
       sources and mixes at and near the 0.707 threshold, a flush inside a window and one that
       discards a verdict. The verdict of each window is compared with the correlation rule of
       the adaptation document in its cycle.
   * - ``test_foe_angle``
     - The zero input, the axes, the corners of the 27-bit word and 2,000 vectors up to the
       range of the estimator's sums with gaps in the valid pattern. Each angle is compared with
       the cordic steps of the frequency-estimator document, and angles of inputs of magnitude
       2^15 or more are also within the last step angle plus one LSB of truncation per step of
       ``atan2``.
   * - ``test_ctl``
     - The whole control unit at P = 8 metro through its ports. Every register of the map is read
       after reset, every read-write register is written with all ones and all zeros and its
       configuration outputs compared after each write, and read-only and unmapped addresses
       must return SLVERR and keep their value. Byte lanes, the ignored address bits, the cycle
       timing of one write and one read, a commit held pending without a grid with a second one
       refused, and an immediate commit follow. The soft reset must last 16 cycles, restart on a
       second write and raise ``irq`` with DP_RST_DONE. From ACQ_START with every unit status low,
       SETTLE = 1 and TR_TO = 1, the restart, the CD entry pulse, the step limit of state CD, the
       TR time-out, SEQ_INFO and ACQ_TIMEOUT on ``irq`` are checked to the cycle against the
       control unit document.

The ``sbr_cdg`` and ``sbr_ctl`` layouts are of RTL with the settle time of the scan window, the
sequencer time unit and the low-SNR condition.

Units at P = 64
~~~~~~~~~~~~~~~

Every unit of the shipped P = 64 builds is synthesized and timed on its own, by

.. code-block:: sh

   SBR_UNITS=<unit> SBR_SYN_DIR=build/syn bash syn/synth.sh metro_p64

and with ``campus_p64`` for the campus rows. A unit whose top has neither ``NTAPS`` nor
``VARIANT`` (``sbr_fe``, ``sbr_foe``, ``sbr_cpr``, ``sbr_dmap``) is the same in both builds and has
one row. The larger units were run in steps: ``SBR_STEPS=elab`` writes the classes,
``SBR_STEPS=synth`` with ``SBR_CLASSES`` synthesizes the named classes, so that the classes that
need more memory can wait for a larger share of the shared machine while the others run, and
``SBR_STEPS=time`` times them. The command column gives the variables of each run, and the runs
in steps are described below the table.

Cells and flip-flops count every instance of every class in the unit. The worst setup slack is the
lower of the unit top's slack with the port budgets and the register-to-register slack of every
class, and the worst hold slack is 67.2 ps or more in every unit except ``sbr_eqa`` (36.4 ps) and
``sbr_cpr`` (43.1 ps). The run time is the wall-clock time of all steps on the shared machine at a
load average of 20 to 33 on 8 cores, and the memory is the largest resident set of one process
(``/usr/bin/time -v``), with the sum over the processes that ran at once where it is larger.
Rows marked as earlier runs come from runs on earlier RTL of their unit and were not repeated on
the documented RTL, because the shared memory was taken by other runs (a run of ``sbr_fe`` was
stopped at 1.4 GB in the synthesis of ``sbr_fe_gs``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flip-flops
     - Worst setup slack (ps)
     - Run time
     - Peak memory
     - Command
   * - ``sbr_fe``
     - 1,627,958
     - 122,014
     - 485.3
     - not recorded
     - not recorded
     - earlier run, ``SBR_UNITS=fe``
   * - ``sbr_cdc`` (metro)
     - 11,344,277
     - 1,909,330
     - 411.3
     - 66 min
     - 2.0 GB
     - by pass with ``SBR_MODELS``, see ``sbr_cdc`` below
   * - ``sbr_cdg`` (metro)
     - 4,863
     - 476
     - 387.6
     - 9 s
     - 0.15 GB
     - ``SBR_UNITS=cdg``
   * - ``sbr_tr`` (metro)
     - 2,624,607
     - 186,886
     - 342.3
     - 76 min
     - 2.2 GB, 6.2 GB summed
     - earlier run, ``SBR_JOBS=3 SBR_STEPS=synth``, then ``SBR_JOBS=4 SBR_STEPS=time``
   * - ``sbr_tr`` (campus)
     - not timed
     - not timed
     - not known
     - see ``sbr_tr`` above
     - 5.78 GB for ``sbr_tr_lag``
     - in steps, see ``sbr_tr`` above
   * - ``sbr_eq`` (metro)
     - 7,399,033
     - 234,760
     - 314.3
     - 26 min
     - not recorded
     - earlier run, ``SBR_UNITS=eq``
   * - ``sbr_eq`` (campus)
     - 15,224,799
     - 436,145
     - 55.2
     - 7.5 min
     - 0.7 GB, 1.3 GB in timing
     - earlier run, ``SBR_JOBS=2 SBR_STEPS=synth``, then ``SBR_JOBS=4 SBR_STEPS=time``
   * - ``sbr_eqa`` (metro)
     - 2,367,671
     - 241,592
     - 324.9
     - 2.7 min
     - not recorded
     - ``SBR_UNITS="eqa fs" SBR_JOBS=3`` (see below)
   * - ``sbr_eqa`` (campus)
     - 4,727,260
     - 479,443
     - 241.0
     - 5.5 min
     - not recorded
     - ``SBR_UNITS="eqa fs" SBR_JOBS=3`` (see below)
   * - ``sbr_foe``
     - 2,098,383
     - 165,599
     - 424.2
     - 3.6 min
     - 0.33 GB
     - ``SBR_UNITS=foe``
   * - ``sbr_cpr``
     - 4,837,353
     - 497,544
     - 35.6
     - 13.8 min
     - 1.0 GB summed
     - in steps, see ``sbr_cpr`` below
   * - ``sbr_fs`` (metro)
     - 1,629,072
     - 77,899
     - 276.2
     - 1.3 min
     - not recorded
     - ``SBR_UNITS="eqa fs" SBR_JOBS=3``
   * - ``sbr_fs`` (campus)
     - 1,629,072
     - 77,899
     - 276.2
     - 1.3 min
     - not recorded
     - ``SBR_UNITS="eqa fs" SBR_JOBS=3``
   * - ``sbr_dmap``
     - 838,622
     - 85,398
     - 278.0
     - 7.7 min
     - 1.05 GB
     - ``SBR_UNITS=dmap``
   * - ``sbr_ctl`` (metro)
     - 7,658
     - 1,220
     - 420.3
     - not recorded
     - not recorded
     - ``SBR_UNITS=ctl SBR_TOP=sbr_ctl SBR_PARAMS=``
   * - ``sbr_ctl`` (campus)
     - 7,043
     - 1,088
     - 461.6
     - not recorded
     - not recorded
     - ``SBR_UNITS=ctl SBR_TOP=sbr_ctl SBR_PARAMS=``

The worst path of ``sbr_foe`` runs from register to register inside the
fourth-power multiplier class ``sbr_cmul_v1``, from ``b_re_s1`` to ``rr_s2`` (424.2 ps), and the
unit top keeps 436.8 ps from the input ``ctl_foe_fine_shift`` with its budget. The row of
``sbr_cdg`` comes from the RTL with the settle counter before the scan window, the sequencer times
as shifts and the low-SNR health condition, and the rows of ``sbr_ctl`` from the documented RTL,
whose run counter of the convergence fault adds 24 flip-flops. ``sbr_cdg`` has its worst path from the
input ``tr_tone_mag`` to the metric register (387.6 ps with the input budget, 581.6 ps from register
to register). The paths of ``sbr_ctl`` below were read on the RTL before the convergence fault (407.8 ps in
metro, 461.5 ps in campus) and were not read again. In metro ``sbr_ctl`` had its worst path from the input ``grid_valid`` through the
commit request (``req_valid``) of ``sbr_ctl_regs`` into the immediate restart of ``sbr_ctl_seq``
(407.8 ps with the budget). Its worst register-to-register path, and the worst path of the campus
build, is the low-SNR restart. It runs from the offset register of ``sbr_ctl_frame`` through the
frame-number add and compare that raise ``frm_tick``, the frame count compare of ``sbr_ctl_mon``
and the fault priority of ``sbr_ctl_seq`` into its restart counter (431.8 ps in metro, 461.5 ps in
campus). Both builds of ``sbr_fs`` have their worst path inside the frame-number reader
``sbr_fs_frnum``, from ``number_r4`` to ``codeword`` (276.2 ps), and the unit top keeps 374.0 ps in
both builds. The worst setup slack of
``sbr_eq`` is on the tap bus from the tap registers in the unit top to the 130 filters, where each
tap bit drives 66 loads (540.7 ps). The filter class ``sbr_eq_fir`` keeps 53.8 ps on its own with the
port budgets and 626.0 ps from register to register.

The campus ``sbr_eq`` (31 taps) was synthesized class by class, in the memory-heavy slot of the
shared machine and with the timing outside it:

.. code-block:: sh

   SBR_UNITS=eq SBR_JOBS=2 SBR_STEPS=synth SBR_SYN_DIR=build/syn bash syn/synth.sh campus_p64
   SBR_UNITS=eq SBR_JOBS=4 SBR_STEPS=time SBR_SYN_DIR=build/syn bash syn/synth.sh campus_p64

The netlists took 3 min 42 s with at most 0.7 GB in one process, and the timing 3 min 46 s with at
most 1.3 GB (OpenSTA on the unit top). The unit meets timing with 55.2 ps, from the sample history
registers ``hist_xq`` and ``hist_yq`` in the unit top to the product registers of ``sbr_eq_fir``.
Almost all of that path (585 ps) is one inverter of the smallest drive on a net with 47 filter
inputs. abc does not see the loads of child instances, so it leaves such nets unbuffered, and the
layout flow buffers them. The filter class (130 instances of
115,974 cells) keeps 549.9 ps from register to register and 58.1 ps on its own with the port
budgets.

The runs of ``sbr_eqa`` and ``sbr_fs`` in the table are of the documented RTL. In them
``sbr_eqa_stat`` keeps 128.0 ps (metro) and 120.5 ps (campus) with the port budgets and 603.3 and
567.9 ps from register to register, ``sbr_eqa_level`` 328.1 ps, and ``sbr_eqa_shift`` 576.3 ps
(metro, 25,143 cells) and 494.9 ps (campus, 52,036 cells). The worst path of the metro unit runs
from the input ``tr_xq`` into ``sbr_eqa_level`` (324.9 ps with the input budget), and that of the
campus unit from the block select ``sel_dd_q`` through the error multiplexer into the squares of
``sbr_eqa_stat`` (241.0 ps). The other paths named in this section were read on earlier runs of
the unit and were not read again.

The error power of ``sbr_eqa`` adds the squares of 32 error components per block at P = 64.
``sbr_eqa_stat`` adds them in groups of eight in one registered stage and the four group sums
in the next, one cycle more than at P = 8 and 16, where a single group remains (the adaptation
unit document gives the latency). The ``sbr_eqa`` run took 22 minutes. Its worst path runs in the
unit top from the block select ``sel_dd_q`` through the error multiplexer into the squares of
``sbr_eqa_stat`` (347.6 ps), and the gradient class ``sbr_eqa_grad`` (1,973,340 cells with its 540
complex multipliers and 120 adder trees) keeps 873.1 ps. On its own with the port budgets
``sbr_eqa_stat`` keeps 135.8 ps (582.6 ps from register to register). Timed alone with
``SBR_TOP=sbr_eqa_stat``, the class gives the same 135.8 ps with the port budgets. The campus run
(31 taps) took 76 minutes and has its worst path on the same route
(219.5 ps). Its tap class ``sbr_eqa_taps`` keeps 48.1 ps on its own with the port budgets and
746.3 ps from register to register.

``sbr_cdc`` at P = 64 was timed by pass, because the elaboration of the whole unit needs about
9 GB, which the shared machine did not have free during these runs (see Not run). Each
polarization passes through ``sbr_cdc_feed``, the forward transform ``sbr_cdc_xform``, the multiply
by the coefficients ``sbr_cdc_binmul``, the inverse transform (``sbr_cdc_xform`` with ``INVERSE`` 1
and 10-bit outputs) and ``sbr_cdc_unload``, and both polarizations read the coefficient banks
``sbr_cdc_bank``. At P = 64 both polarizations use the same parameters, and every pass but the
inverse transform has its default parameters in the unit, so each pass was run once as the top:

.. code-block:: sh

   SBR_UNITS=cdc SBR_TOP=<pass> SBR_JOBS=3 SBR_SYN_DIR=build/syn bash syn/synth.sh metro_p64

with ``SBR_PARAMS="INVERSE=1 OUTW=10"`` added for the inverse transform. The unit top was then
timed with every pass as a timing model:

.. code-block:: sh

   SBR_UNITS=cdc SBR_MODELS="sbr_cdc_xform sbr_cdc_binmul sbr_cdc_feed sbr_cdc_unload sbr_cdc_bank" \
     SBR_JOBS=3 SBR_SYN_DIR=build/syn bash syn/synth.sh metro_p64

The passes ran one after the other at a load average of 13 to 19 on 8 cores. They do not contain
the unit top, so the phase counters of the top described below do not enter their figures.
Cells and flip-flops are those of one instance, and the slack is the worst of the pass (its top
with the port budgets and every class from register to register).

.. list-table::
   :header-rows: 1

   * - Pass
     - Instances
     - Cells
     - Flip-flops
     - Worst setup slack (ps)
     - Worst hold slack (ps)
     - Run time
     - Peak memory
   * - ``sbr_cdc_feed``
     - 2
     - 13,057
     - 8,960
     - 1,318.1
     - 73.8
     - 39 s
     - 0.24 GB
   * - ``sbr_cdc_xform``, forward
     - 2
     - 2,342,086
     - 434,044
     - 411.3
     - 73.8
     - 19.9 min
     - 2.0 GB
   * - ``sbr_cdc_binmul``
     - 2
     - 1,077,760
     - 76,288
     - 496.4
     - 90.1
     - 2.9 min
     - 0.32 GB
   * - ``sbr_cdc_xform``, inverse
     - 2
     - 2,204,746
     - 423,487
     - 417.2
     - 73.8
     - 40.5 min
     - 2.0 GB
   * - ``sbr_cdc_unload``
     - 2
     - 2,560
     - 2,560
     - 1,355.0
     - 90.1
     - 23 s
     - 0.18 GB
   * - ``sbr_cdc_bank``
     - 1
     - 63,408
     - 18,432
     - 1,014.0
     - 102.7
     - 74 s
     - 0.41 GB
   * - Unit top, its own logic
     - 1
     - 451
     - 220
     - 993.0
     - 67.2
     - 36 s
     - 0.60 GB
   * - ``sbr_cdc``, the unit
     - 1
     - 11,344,277
     - 1,909,330
     - 411.3
     - 67.2
     - 66 min
     - 2.0 GB

Each transform has 6,153 instances in its own run: eight parallel stages (``sbr_cdc_par``) of
256 lanes each, with their rotators (``sbr_cdc_rot``) and twiddle multipliers
(``sbr_cdc_twmul``), in 253 classes for the forward and 256 for the inverse transform. The worst
path of the forward transform runs from register to register in a constant twiddle multiplier
(``sbr_cdc_twmul_v53``, ``a_im_s1`` to ``ii_s2``, 411.3 ps), and that of the inverse transform
in another (``sbr_cdc_twmul_v86``, ``a_im_s1`` to ``ir_s2``, 417.2 ps). Both transform tops keep
498.4 ps with the port budgets, and 866.3 ps (forward) and 816.0 ps (inverse) from register to
register. The parallel stages have no register of their own and keep 367.0 ps (forward) and
322.3 ps (inverse) or more from their inputs with the input budget. The bin multiply has its
worst path in ``sbr_cmul``, from the coefficient register ``b_re_s1`` to the product ``rr_s2``
(496.4 ps). The banks keep 1,014.0 ps from the input ``wr_addr`` to the bank registers with the
input budget and 1,910.3 ps from register to register. At P = 64 a block arrives in one cycle, so
the feed, the unload and the bank read have no phase select.

The unit meets timing at P = 64 with 411.3 ps, on the path of the forward transform above, and
67.2 ps of hold in the ack delay line of the unit top. The unit top keeps 993.0 ps with the port
budgets and the real arcs of the passes. Its worst path runs from the output of the bin multiply
to the parallel stage 0 of the inverse transform, and the next from the input ``cdg_wr_addr`` to
the banks (1,010.6 ps). The run time of the unit is the sum of the runs above.

Six twiddle multiplier classes have nets over the 320 ps slew limit of the library: four in the
forward transform (``sbr_cdc_twmul_v3``, ``_v28``, ``_v49`` and ``_v60``) and two in the inverse
transform (``sbr_cdc_twmul_v6`` and ``_v79``), by at most 69.0 ps. The timing above includes
these slews. abc does not fix them, and the layout flow buffers such nets. No other class has a
slew or capacitance violation apart from the unbuffered reset.

The feed and read phase counters of ``sbr_cdc`` exist only where a block takes more than one
cycle, and the phases are constant 0 at P = 64. A counter with one value is a register written
only in its reset branch, which ``read_slang`` reads as undefined, while the simulators keep it at
its reset value. In a run of the unit top on RTL that kept such counters at P = 64, synthesis took
``block_last`` as constant 0, so the swap request never reached the active bank and ``cdc_valid``
was tied low, and no test saw it. The figures above are from RTL with the constant phases.

In the phase search of ``sbr_cpr`` each test phase is a module of its own
(``sbr_cpr_bps_phase``), so the eight coarse phases, whose coefficients are constants, form eight
small classes and the eight fine phases one. The derotation and decision of one symbol is
``sbr_cpr_derot``. Each of the 128 window slots of the window collection ``sbr_cpr_gather`` is an
and-or select over the 32 offsets, each with a constant lane. Earlier RTL did not finish synthesis
at any size. Its phase search ``sbr_cpr_bps`` was one class with every test phase of both search
stages, 2,048 multipliers of 10 x 9 bits and 1,024 squarers in one netlist for abc, and at P = 64
the derotation and decision of all 130 lane and polarization pairs sat flat in the unit top. With
the test phases split, the window collection took over 5 GB in technology mapping at P = 64,
because it selected each slot with a lane index computed from the beat offset, which synthesis
maps to a shifter across the whole 2,600-bit beat. The documented unit is bit-exact with that RTL.

The fine stage of the phase search does not rotate the window itself. Its eight test phases
are the same offsets of 128 (2j - 7) around whichever coarse phase wins, so each coarse phase
class (``sbr_cpr_bps_phase``) hands on its rotated window, 12 bits per component, and
``sbr_cpr_bps`` holds the eight windows for five cycles until the coarse winner is registered in
cycle 6. The winner's window is selected in the same cycle, and eight fine classes
(``sbr_cpr_bps_fine``) turn it by their offsets with amplitude-256 constants, which are sums of
at most three shifted copies, and register the result. The level errors, squares and window sum
of both stages are one class, ``sbr_cpr_bps_metric``. Against fine phases that rotate the window
with general multipliers, each search engine has 1,024 fewer multipliers of 10 x 9 bits, 37,376
more flip-flops in the hold and the registered fine rotations, and 23,296 fewer in the product
registers of the fine phases and the delayed input window. The fine rotation rounds a second
time, which the unit specification and the reference model follow, and the search has a latency
of 12 cycles. A unit has two engines at P = 8 and six at P = 64, and the engine has no ``P``
parameter, so its class is the same at both sizes. In the table, before is the fine stage with
general multipliers and after the documented one.

.. list-table::
   :header-rows: 1

   * - Build or class
     - Cells before
     - Cells after
     - Flip-flops before
     - Flip-flops after
   * - ``sbr_cpr``, P = 64
     - 7,593,282
     - 4,837,413
     - not recorded
     - 497,544
   * - ``sbr_cpr``, P = 8
     - not measured
     - 1,425,064
     - not measured
     - 142,869
   * - One fine test phase with its metric, P = 8
     - 84,892
     - 41,973
     - 3,590
     - 1,990

The P = 64 figure before is the Yosys count of a synthesis of the earlier unit that did not finish
(see Not run). At P = 8, the unit with general fine multipliers
(``SBR_UNITS=cpr SBR_SYN_DIR=build/syn bash syn/synth.sh metro_p8``), its engine alone
(``SBR_TOP=sbr_cpr_bps``) and the unit with constant fine rotations were each stopped by the
out-of-memory killer of the shared machine during synthesis, with 3.4 GB, 3.0 GB and 2.0 GB in
use. A run of the unit with constant fine rotations and the serial argmin described below did
finish (setup -924.1 ps, hold 43.1 ps), and its failures are the argmin paths of the engine.
The fine test phase was synthesized and timed on its own with ``metro_p8`` in both forms, as
``sbr_cpr_bps_phase`` with its general multipliers (``SBR_TOP=sbr_cpr_bps_phase``, default
parameters) and as ``sbr_cpr_bps_fine`` with the constants of j = 0, (255, -22), set as its
default parameters in a copy of the RTL (``SBR_TOP=sbr_cpr_bps_fine``). An engine holds eight
such phases. The hold, the winner select and the coarse phases are not in these figures. On its
own with the port budgets, the fine class keeps 202.7 ps with general multipliers and 457.5 ps
with constants, and 622.0 ps and 922.1 ps from register to register. The rotation follows the
winner select in cycle 6 and is registered in the fine class. A form that registered the winner's
window and formed the rotation and the level error in the next cycle failed the port budgets by
329.7 ps, because the shift-add rotation takes about 940 ps and the error registers of
``sbr_cpr_bps_metric`` need their input 840 ps before the clock.

With a serial argmin, which compares the eight 22-bit metrics one after the other (seven compares
and selects in one cycle, and the fine argmin before ``index_s12`` in the same form), the engine
alone (``SBR_TOP=sbr_cpr_bps``, ``metro_p8``, the same class at P = 64) has 733,244 cells and
72,900 flip-flops. Its classes meet timing, but its top fails by 862.0 ps from register to
register, from the coarse metric registers through the argmin to ``coarse_best_s6``.

The argmin is a compare tree that keeps the left operand on a tie. With the tree, and with coarse
phase classes that multiply the window by their constants in cycle 0, the top of the unit failed
its port budgets by 273.4 ps at P = 8. A run of the whole unit at P = 8 on that RTL
(``SBR_UNITS=cpr SBR_SYN_DIR=build/syn bash syn/synth.sh metro_p8``, 1,627,515 cells, 166,165
flip-flops, 58 minutes and 2.2 GB on the shared machine) gave -272.8 ps. The path starts at the
beat offset ``foe_index[4:0]``, an input port with the 30 % budget, runs through the window select
of ``sbr_cpr_gather`` (580.4 ps) and ends in the coarse phase classes of the first engine, which
needed the window 1,133.8 ps before the clock edge. Timed from the netlists of that run, the argmin
trees of the engine top keep 578.3 ps to ``coarse_best_s6``, 487.6 ps to ``coarse_x_s6`` and
599.5 ps to ``index_s12`` from register to register, and the worst path of the engine top is the
joint coarse sum (124.6 ps).

Each coarse phase class registers the window it receives and forms the rotation in cycle 1 ahead
of the level error, so cycle 0 holds only the collection select, and a class holds 640 flip-flops
of window where products formed in cycle 0 take 2,432. Two measures make room for the longer
cycle 1. The rotation of each component is written as one sum of the shifted copies given by the
non-adjacent form of the constants and the rounding constant, so synthesis builds one carry-save
tree with one carry chain, where two products and their sum have three. The level error in
``sbr_cpr_bps_metric`` forms no magnitude with a carry chain of its own: a negative component
enters as its complement with the missing one as a carry, the level is chosen from a compare on
the complement, and the distance is formed both ways round in parallel. This level error was
proved equal to one formed from the magnitude for all 2^14 inputs with a Yosys SAT miter, run
once outside the make targets. The rotation was not proved, and rests on the unit tests. The unit
has the latency and results of the form with products in cycle 0, and ``cpr_p8``, ``cpr_p64`` and
``cpr_loop_p8`` match the reference model in every output. The top-level tests ``top_model``,
``top_model_chain_qpsk``, ``top_model_chain_16qam``, ``top_slip`` and the sixteen
``top_ambiguity_*`` passed on RTL with the window registered and the rotation formed as two
products and their sum.

The classes were timed alone with ``SBR_TOP=sbr_cpr_bps_phase`` and the constants of one coarse
phase set as the default parameter in a copy of the RTL. The table gives the slack from register to
register, which in these classes is also the slack with port budgets. The unit top was timed on
RTL with the window registered and the rotation formed as two products, with engines reduced to
the real collection, one coarse class (c = 0) in all sixteen coarse places, one fine class in all
sixteen fine places and a register in place of the level errors, squares and sums. It met its port
budgets with 106.3 ps, and its worst path ran from ``foe_index[0]`` into the commit unit
``sbr_cpr_cmt``.

The whole unit with the rotation as one sum and the one-chain level error, but with the serial
offset update and the full index subtraction described below
(``SBR_UNITS=cpr SBR_JOBS=3 SBR_SYN_DIR=build/syn bash syn/synth.sh metro_p8``, 11.6 minutes,
0.7 GB), met timing at P = 8 with 1,425,064 cells and 142,869 flip-flops. Its worst path was in a
coarse phase class (``sbr_cpr_bps_phase``, c = 0, 35.6 ps), the unit top kept 137.6 ps with its
port budgets, the engine top 277.3 ps, the window collection 286.2 ps and the commit unit
153.3 ps, and the worst hold slack was 43.1 ps.

.. list-table:: Coarse phase class with its metric, setup slack in ps
   :header-rows: 1

   * - Form
     - c = 0
     - c = 1
     - c = 2
     - c = 3
     - c = 7
   * - Products registered in cycle 0 (before)
     - 433.1
     - not run
     - not run
     - not run
     - not run
   * - Window registered, products, former level error
     - 58.5
     - not run
     - not run
     - not run
     - not run
   * - Window registered, products, one-chain level error
     - 109.2
     - 250.6
     - -13.8
     - 202.5
     - 125.0
   * - Window registered, one sum, one-chain level error (final)
     - 132.8
     - 288.0
     - 179.4
     - 362.2
     - 131.9

In the whole-unit run with products registered in cycle 0, the eight coarse classes kept 396.3 to
492.0 ps from register to register. The class with the constants of c = 0 has 55,398 cells in that
form and 43,331 in the final one, and the metric class 27,134 and 26,048.

The P-dependent classes of the unit were timed one by one at P = 64 on the documented RTL, each
with ``SBR_TOP=<class>`` and ``metro_p64`` as for the slip detector below.

.. list-table::
   :header-rows: 1

   * - Class
     - Cells
     - Flip-flops
     - Setup slack with port budgets
     - Setup slack, register to register
     - Hold slack
   * - ``sbr_cpr_hold``
     - 24,445
     - 3,216
     - 853.4
     - 853.4
     - 48.7
   * - ``sbr_cpr_derot`` (with ``sbr_cmul`` and ``sbr_sincos``)
     - 6,363
     - 516
     - 358.8
     - 807.6
     - 73.8
   * - ``sbr_cpr_unwrap``
     - 1,793
     - 193
     - 470.4
     - 964.4
     - 79.4
   * - ``sbr_cpr_pilot``
     - 1,224
     - 145
     - 440.6
     - 1,170.9
     - 67.2
   * - ``sbr_cpr_cmt``
     - 1,045
     - 118
     - 139.9
     - 663.9
     - 89.4
   * - ``sbr_cpr_gather`` (40-bit lanes)
     - 67,070
     - 1,241
     - 279.1
     - 1,898.0
     - 103.9

The slip detector at P = 64 is in the next table. ``sbr_cpr_bps`` has no ``P`` parameter, and
the unit top with its delay lines and history reads is timed only in a run of the whole unit.

The whole unit was run at P = 64 in steps, the classes under 1 MB of RTLIL first and the
hold, the unit top and the two window collections after them:

.. code-block:: sh

   SBR_UNITS=cpr SBR_STEPS=elab SBR_SYN_DIR=build/syn bash syn/synth.sh metro_p64
   SBR_UNITS=cpr SBR_JOBS=2 SBR_STEPS=synth SBR_CLASSES="<25 classes>" SBR_SYN_DIR=build/syn \
     bash syn/synth.sh metro_p64
   SBR_UNITS=cpr SBR_STEPS=synth SBR_CLASSES="sbr_cpr_hold sbr_cpr" SBR_SYN_DIR=build/syn \
     bash syn/synth.sh metro_p64
   SBR_UNITS=cpr SBR_STEPS=synth SBR_CLASSES="sbr_cpr_gather_v1 sbr_cpr_gather" \
     SBR_SYN_DIR=build/syn bash syn/synth.sh metro_p64
   SBR_UNITS=cpr SBR_JOBS=2 SBR_STEPS=time SBR_SYN_DIR=build/syn bash syn/synth.sh metro_p64

The elaboration took 59 s with 0.8 GB and gave 31 classes. The class syntheses took 9.7 minutes
in all with at most 0.47 GB in one process (``sbr_cpr_gather``) and 0.66 GB summed, and the
timing 6.5 minutes with at most 1.0 GB. With the serial offset update and the full index
subtraction described below, the unit had 4,837,413 cells and 497,544 flip-flops and failed timing
at P = 64 on the paths below, all of which ended in the Y offset registers ``offset_q`` and
``offset_acc`` of ``sbr_cpr_unwrap``. The last column gives the slack of the same start and end on
the documented RTL.

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Timed in
     - Setup slack before (ps)
     - Setup slack after (ps)
   * - ``seq_cpr_en`` (unit input, 625 ps budget)
     - ``offset_q`` through ``u_unwrap/enable``
     - ``sbr_cpr``
     - -234.8
     - 1,074.8
   * - ``out_coarse_x[1]`` of the first engine (a register of ``sbr_cpr_bps``)
     - ``offset_q`` through ``u_unwrap/est_coarse_x[1]``
     - ``sbr_cpr``
     - -82.7
     - 1,003.5
   * - ``offset_q[1]``
     - ``offset_q[4]``
     - ``sbr_cpr_unwrap``
     - -102.7
     - 970.9
   * - ``est_coarse_x[1]`` (class input, 625 ps budget)
     - ``offset_q[4]``
     - ``sbr_cpr_unwrap`` alone
     - -605.9
     - 482.4

At P = 64 a beat can finish three windows, and the serial ``sbr_cpr_unwrap`` took them one after
the other in one cycle. For each window it formed the residual of the coarse estimates less the
offset so
far, added it to the 10-bit accumulator and, at the 64th window, added the rounded mean to the
5-bit offset that the next window of the same beat used. The three steps in series took 45 cells
and 2,081 ps after the register from ``offset_q[1]`` to ``offset_q[4]``. ``seq_cpr_en`` gated the
first condition of every window and so headed the same chain. At P = 8 a beat finishes one window
and the unit met timing.

In the documented unit every window of a beat is measured against the offset held at the start of
the beat, and the
offset moves at most once per beat. The residuals of the windows are formed side by side, and
their sums up to the 64th window and after it go to the rounded mean and to the new accumulator.
The 64th window is found by comparing the window count with 63 less the number of earlier windows
of the beat. The lock counts are formed from the run lengths held at the start of the beat and the
number of good and bad windows in it, in place of up to three 5-bit increments in series. The
enable gates only the history entries, the report and the next state. The unit has the registers
of the serial form and no more. A window of the same beat that follows the 64th is therefore
measured against the offset before the move, which the unit specification (Polarization offset)
and the reference model follow. A Yosys equivalence check of every register (``equiv_make``,
``equiv_simple``, ``equiv_induct``), run once outside the make targets, found the class equal to
the serial form at P = 8, and at P = 32 and 64 equal to the serial form with only its residual
changed to use the offset of the start of the beat.

Alone at P = 64 (``SBR_UNITS=cpr SBR_TOP=sbr_cpr_unwrap SBR_PARAMS="P=64" SBR_SYN_DIR=build/syn
bash syn/synth.sh metro_p64``, 16 s) the class has 1,793 cells and 193 flip-flops. It keeps
470.4 ps with its port budgets, from ``done[0]`` to ``offset_q[4]``, and 964.4 ps from register to
register, from ``offset_q[0]`` to ``offset_q[4]`` through 24 cells. From ``enable`` it keeps
1,080.3 ps with the port budget. At P = 8 (the whole-unit runs below) the class has 966 cells and
keeps 706.0 ps with its port budgets and 1,207.9 ps from register to register.

With the parallel offset update and the full index subtraction, the whole unit was run at P = 64
with the elaboration first and then the class syntheses and the timing together:

.. code-block:: sh

   SBR_UNITS=cpr SBR_STEPS=elab SBR_SYN_DIR=build/syn bash syn/synth.sh metro_p64
   SBR_UNITS=cpr SBR_JOBS=2 SBR_STEPS="synth time" SBR_SYN_DIR=build/syn bash syn/synth.sh metro_p64

The elaboration took 46 s with 0.79 GB, and the syntheses and the timing 16.4 minutes with at most
1.0 GB summed. The unit had 4,837,311 cells and 497,544 flip-flops. No path to the offset
registers failed, and from ``seq_cpr_en`` the worst path ended at the enable of the slip detector
``u_slip_x`` (537.5 ps). The unit failed by 11.4 ps with its port budgets, from the beat index
``foe_index[0]`` into the commit unit ``u_cmt``, which needed its input 1,448.5 ps before the
clock edge. This is the path of the commit unit alone (9.6 ps with its port budgets), with the
load of the four destinations of ``foe_index[0]`` in the unit top.

The commit unit forms, for each of the 65 lanes, the sign of the beat index plus the lane less the
switch index. It subtracts the low seven bits on their own and, in parallel, the upper 25 bits in
three versions, with -1, 0 and +1 added. The borrow of the low part and the carry of the lane into
bit 7 pick one of the three signs for each lane, because a lane adds less than 2^7. A full
subtraction of the two 32-bit indices, followed by the add of each lane and the OR of the 65
results, is mapped by abc as a ripple chain of about 960 ps from ``foe_index[0]``. The split form
computes exactly what the full subtraction does, proved for every register at P = 8 and 64 by the
same kind of equivalence check, and ``cpr_p8``, ``cpr_p64`` and ``cpr_loop_p8`` pass with it. A
form that took the sign of each lane from the carry out of the low seven bits of the full
difference and decided the switch from the two end lanes kept only -38.5 ps alone, because abc,
which does not see the input budget, chained the full subtraction further. Alone at P = 64
(``SBR_TOP=sbr_cpr_cmt SBR_PARAMS="P=64"``) the class keeps 139.9 ps with its port budgets and
663.9 ps from register to register, with 1,045 cells.

The whole unit on the documented RTL, run in the same two steps (13.8 minutes in all, at most
1.0 GB summed), meets timing at P = 64 with 4,837,353 cells and 497,544 flip-flops. Its worst path
is in
the coarse phase class with the constants of c = 0 (35.6 ps, as at P = 8) and its worst hold slack
is 43.1 ps. The unit top keeps 118.1 ps with its port budgets, from ``foe_index[7]`` into
``u_cmt``, and 434.6 ps from register to register. The engine top keeps 277.3 ps, the window
collection ``sbr_cpr_gather`` 279.1 ps with its port budgets, the unwrap 964.4 ps and the commit
unit 663.9 ps from register to register. The elaboration took 51 s with 0.79 GB.

At P = 8 the whole unit on the documented RTL (``SBR_UNITS=cpr SBR_JOBS=2 SBR_SYN_DIR=build/syn
bash syn/synth.sh metro_p8``, 4.5 minutes, 0.69 GB) meets timing with 1,424,997 cells and 142,869
flip-flops, 67 cells fewer than with the serial offset update and the full index subtraction. The
worst path is in the coarse phase class of c = 0 (35.6 ps) and the worst hold slack is 43.1 ps.
The unit top keeps 207.3 ps with its port budgets (137.6 ps with the serial forms), from
``foe_index[7]`` into ``u_cmt``. The unwrap has 966 cells and keeps 706.0 ps with its port
budgets, and the commit unit 224.3 ps (153.3 ps with the full subtraction). With the parallel
offset update and the full subtraction, the unit had 1,425,042 cells and the same worst setup and
hold slack (6.2 minutes, 0.69 GB).

Every lane of ``sbr_dmap`` registers its own copy of the two gains from the same select, which
costs each lane 40 flip-flops and leaves the latency and the results as they are with one copy in
the top. Synthesis merges duplicate registers inside one module, which is why the copies are in
the lane and not in the top. With one copy in the top (837,180 cells) the unit failed at P = 64 by
36.0 ps. That path started at the gain registers ``gain_x_d2`` and ``gain_y_d2`` in the unit top,
each bit of which drove the multipliers of all 65 lanes (501.5 ps to the lane inputs), and ended
after the 12 x 21 multiply in ``sbr_dmap_lane``. With the copies in the lanes the unit meets timing
with 278.0 ps from register to register inside the lane and 389.9 ps in the top (the run of the
table above). On its own the lane class fails only through the port budget, by 141.9 ps from the
symbol input ``yi``, which the top drives from a register.

In the slip detector ``sbr_cpr_slip`` the lane select of every pilot slot, its estimate flag, its
expected quadrant less Qc_read and its start window are registered from the cycle-17 copies of the
slot signals, and a slot selects among its own 32 lanes only, because the pilots of a beat are 32
symbols apart. The signs of the derotated pilots are taken in cycle 18 from the whole derotated
beat. A run needs at least three pilots, so no pilot before a slip sees a correction of the same
cycle. The declared slip is therefore found from the uncorrected offsets, and only the next run
state takes the corrected offsets of the pilots after it. The quadrant of every slot less its
expected quadrant and Qc_read is registered, and the runs are judged in cycle 19. The event and the
corrected Qc show from cycle 20, a beat up to H - 1 cycles before the deciding one is still
corrected in the hold buffer, and the unit specification and the reference model follow. Qc is
kept in the detector itself, which also takes the quadrant loads of the frame grid, and the enable
gates only the results, so the run logic starts from registers.

Three earlier forms failed the port budgets at P = 64. With each of the three pilot slots
selecting its lane from the whole beat and each pilot's offset taking the quadrant correction
declared by the pilots before it in the same cycle, the class failed by 1,090.1 ps, from
``slot_lane`` to ``declared`` through its pilot chain. Registering the slot signals left latency
and results as they were. With the slot signals registered but the runs judged in cycle 18, the
class failed by 142.5 ps, from the sign inputs ``lane_neg_i`` and ``lane_neg_q`` through the lane
select of each pilot slot, the run logic and the limit compare to ``start_window``, ``corr`` and
``declared``. Judging in cycle 19 declares a slip one cycle later than judging in cycle 18. With
the runs judged in cycle 19 and Qc_now taken from a port, the class failed by 277.3 ps from
``qc_now`` through the run logic, and by 5.3 ps with the runs formed for all four values of Qc_now
and picked at the end, because abc does not see the input budget and moved the pick back into the
logic. The class alone was timed with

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
   * - ``sbr_cpr_slip``, judged in cycle 18
     - 64
     - 742
     - 111
     - -142.5
     - 846.1
     - 109.4
   * - ``sbr_cpr_slip``, judged in cycle 18
     - 8
     - 184
     - 33
     - 283.6
     - 1,382.6
     - 79.3
   * - ``sbr_cpr_slip``, judged in cycle 19
     - 64
     - 835
     - 146
     - 433.1
     - 804.0
     - 67.2
   * - ``sbr_cpr_slip``, judged in cycle 19
     - 8
     - 216
     - 46
     - 580.4
     - 1,484.9
     - 67.2

The input level measurement ``sbr_eqa_level``, the X peak search ``sbr_eqa_peak`` and the kick
``sbr_eqa_kick`` of the adaptation unit were each timed alone, under the lock of the heavy jobs:

.. code-block:: sh

   SBR_UNITS=eqa SBR_TOP=sbr_eqa_level SBR_PARAMS="P=64" SBR_SYN_DIR=build/syn bash syn/synth.sh metro_p64
   SBR_UNITS=eqa SBR_TOP=sbr_eqa_peak SBR_PARAMS="NTAPS=15" SBR_SYN_DIR=build/syn bash syn/synth.sh metro_p64
   SBR_UNITS=eqa SBR_TOP=sbr_eqa_kick SBR_PARAMS="NTAPS=15" SBR_SYN_DIR=build/syn bash syn/synth.sh metro_p64

and the same with ``metro_p8`` (``P=8`` for ``sbr_eqa_level``). The kick of the campus build was
run with ``SBR_PARAMS="NTAPS=31"`` and ``campus_p64``. Each run took 14 to 39 s. The peak search
and the kick do not depend on ``P``, and both builds gave the same netlist. All three meet setup
at 480 MHz at the slow corner, so no register was added.

.. list-table::
   :header-rows: 1

   * - Module
     - P
     - Cells
     - Flip-flops
     - Setup slack with port budgets
     - Setup slack, register to register
     - Hold slack
   * - ``sbr_eqa_level``
     - 64
     - 3,689
     - 232
     - 341.6
     - 778.2
     - -10.7
   * - ``sbr_eqa_level``
     - 8
     - 3,705
     - 238
     - 329.9
     - 769.2
     - -10.7
   * - ``sbr_eqa_peak``
     - 8 and 64
     - 4,349
     - 242
     - 683.2
     - 876.1
     - -12.2
   * - ``sbr_eqa_kick``
     - 8 and 64
     - 10,117
     - 0
     - 86.5
     - ``-``
     - 38.6
   * - ``sbr_eqa_kick``, 31 taps
     - 64
     - 20,838
     - 0
     - 77.3
     - ``-``
     - 38.6

The worst path of ``sbr_eqa_level`` with the port budgets runs from the input ``samples`` through
a square into ``squares_r1``, and from register to register the sum of the eight squares of a beat
in one stage, from ``squares_r1`` to ``beat_sum_r2``, keeps 778.2 ps at P = 64. The peak search
keeps its worst path from ``x_taps`` into the magnitude register ``magnitude_r1``, and 876.1 ps
from ``magnitude_r1`` to ``group_best_r2``. The kick has its worst path from ``odd`` through a
chain of ten buffers that carry it to the 120 adders (248 with 31 taps), to ``kick_acc``. In the unit ``odd`` comes
from the register ``kick_odd_q``, well before the 625 ps of the input budget. The negative hold
slacks are those of the registered outputs ``level_shift`` and ``peak`` (93.5 ps and 91.9 ps
from the clock against 104.2 ps), timed here against the output budget of ``syn/sbr.sdc`` before
``syn/sbr_sta.tcl`` timed output hold against the flip-flop alone.

An earlier run synthesized the whole adaptation unit at P = 64 with the separation verdict, the single
deep flag, the singularity sums built from the separation sums, the kick, the level shift down to
-1 and the peak search (``SBR_UNITS=eqa SBR_SYN_DIR=build/syn bash syn/synth.sh metro_p64``, and
``campus_p64``), on RTL whose singularity sums had no reset. The metro unit was timed a second
time with ``SBR_STEPS=time`` after the change of the output hold in ``syn/sbr_sta.tcl``, and the
campus unit ran with it. Both met 480 MHz at the slow corner, metro with 306.0 ps in
``sbr_eqa_sing`` and campus with 216.5 ps at its top, and the table above gives the run of the
documented RTL. The classes then new kept, in the metro and
campus units, ``sbr_eqa_sing`` 306.0 and 330.1 ps, ``sbr_eqa_level`` 341.6 ps, ``sbr_eqa_peak``
683.2 ps and ``sbr_eqa_kick`` 86.5 and 77.3 ps (port to port), with hold slack of 67.2 ps or more.
``sbr_eqa_sing`` of the documented RTL, with the fourth moments, the auto cumulants and the odd
flag of the verdict, timed alone (``SBR_UNITS=eqa SBR_TOP=sbr_eqa_sing SBR_PARAMS= bash
syn/synth.sh metro_p64``), has 25,108 cells and 1,551 flip-flops and keeps 328.6 ps of setup and
71.5 ps of hold slack. Its worst path runs from a mean product to the sum of the auto cumulants.
The module has no parameter, so campus gives the same netlist. The level-scaled start set was timed at
``P`` = 64 in its classes. ``sbr_eqa_taps`` keeps 137.9 ps (metro, 90,893 cells) and 121.0 ps
(campus, 181,254 cells) with 75.6 ps of hold or more. ``sbr_eqa_start`` (campus, 3,841 cells in the unit run, a
constant table indexed by the level shift and the row) has no register, so timed alone it is
charged the port budget at both ends and reads -256.5 ps. The path it lies on, from the
``ctl_cd_target`` register through the table to the accumulators of ``sbr_eqa_taps``, was timed
by linking the two netlists with the port budgets of ``syn/sbr.sdc`` and keeps 309.3 ps (631.7 ps
from the level shift) in that run. The campus unit run of the documented RTL times the same path
with the timing models of the classes inside the unit, where it meets the clock.

Elaboration checks at P = 64
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every elaboration check also fails on a register bit that never changes. ``read_slang`` ties a
variable without a next state, such as a register written only in its reset branch, to x, so the
check reports each such variable that logic reads after ``proc``. It also reports each flip-flop
bit whose next state is its own output or a constant after ``opt_expr -mux_undef`` and
``opt_clean``, which remove no flip-flop that drives logic. Findings are given per build by
module, register and bits, with generate indices shown as ``[*]`` and an unpacked array as one
vector with element 0 in the top word, and each fails unless a line of ``syn/elab_waivers.tsv``
names its builds, module, register and bits with a reason. The waived bits are first stages that
load 1 after reset, zero extensions, fraction bits and products with constants that have zero low
bits, the rotation flags of compensator passes with a fixed twiddle, the lanes of
``sbr_tr_mupow`` that always carry an interpolant, and in campus the dispersion and scan
registers, which ignore writes, and the tied scan-done status. With the register check ``make
elab`` took 111 s against 74 s without it, one run each at a load average near 7.

``make elab-full`` checks each unit of the P = 64 builds flat on its own and the top with the
units as black boxes. Each check was run as a job of its own, for example

.. code-block:: sh

   SBR_UNITS=eq bash syn/elab.sh campus_p64

with the checks that need over 1.5 GB run in the memory slot of the shared machine. Every check
that ran is clean: no latch, combinational loop, undriven or multiply driven net. The table
gives the wall-clock time (minutes and seconds) and the largest resident set. The ``sbr_cdc``
row (``SBR_UNITS=cdc make elab-full BUILDS=metro_p64``) comes from RTL that kept the phase
counters at P = 64 (``sbr_cdc`` under Units at P = 64), checked without the register check, which
would not pass the undefined counters. With the register check that RTL fails on
``feed_phase[0]`` and ``read_phase[0]`` of ``sbr_cdc``, which have no next state and are read as
undefined (241 s, 9.30 GB).
With the register check, the documented RTL passes for every unit and the top of ``campus_p64``
(``make elab-full BUILDS=campus_p64``, 323 s, at most 3.75 GB) and of ``metro_p64`` apart from
``sbr_cdc`` (290 s, at most 6.1 GB), and for ``sbr_cdc`` with the constant phases
(``SBR_UNITS=cdc make elab-full BUILDS=metro_p64``, 3:51, 9.22 GB). Both parts pass in every
check, with the bits that never change all waived.
With its units as black boxes the campus top (``SBR_UNITS=top bash syn/elab.sh campus_p64``)
holds the nine unit instances and one register. Its check was run in a slot of 8 GB, the size of
the metro check, and took 0.78 GB.

.. list-table::
   :header-rows: 1

   * - Unit
     - ``metro_p64``
     - ``campus_p64``
   * - ``sbr_fe``
     - 0:23, 0.50 GB
     - 0:26, 0.50 GB
   * - ``sbr_cdc``
     - 4:20, 8.92 GB
     - (none)
   * - ``sbr_cdg``
     - 0:01, 0.05 GB
     - (none)
   * - ``sbr_tr``
     - 0:38, 0.93 GB
     - 0:49, 1.13 GB
   * - ``sbr_eq``
     - 0:47, 1.42 GB
     - 1:52, 2.80 GB
   * - ``sbr_eqa``
     - 0:27, 0.76 GB
     - 0:59, 1.55 GB
   * - ``sbr_foe``
     - 0:26, 0.56 GB
     - 0:24, 0.56 GB
   * - ``sbr_cpr``
     - 5:45, 3.98 GB
     - 4:53, 3.91 GB
   * - ``sbr_fs``
     - 0:37, 1.04 GB
     - 0:39, 1.04 GB
   * - ``sbr_dmap``
     - 0:42, 0.72 GB
     - 0:45, 0.71 GB
   * - ``sbr_ctl``
     - 0:01, 0.06 GB
     - 0:01, 0.05 GB
   * - top, units as black boxes
     - 318 s, 6.1 GB (earlier run)
     - 0:05, 0.78 GB

Not run
~~~~~~~

- ``sbr_cdc`` whole at P = 64, with every class in one run. The read of the unit by ``make
  elab-full`` took 8.92 GB, and the elaboration with the hierarchy kept was not measured. The run
  in steps (``SBR_UNITS=cdc SBR_STEPS=elab``, then ``SBR_STEPS=synth`` and ``SBR_STEPS=time``) waited
  83 minutes for 9 GB of the shared machine. The slot then went to the ``make elab-full`` check,
  because the synthesis and timing of the whole unit would not have finished in the time left, so
  the unit was timed by pass (``sbr_cdc`` above). The passes and the unit top were therefore synthesized in separate runs,
  and abc may map a class differently in a run of the whole unit.
- The timing of metro ``sbr_tr`` at P = 64 with the frequency condition of the lock indicator.
  Its 23 class netlists were written from the documented RTL
  (``SBR_UNITS=tr SBR_JOBS=3 SBR_STEPS=synth``, 13.8 minutes, at most 2.19 GB in one process), but
  the timing, which took 42 minutes on the earlier RTL, was not started, so the metro row comes
  from the earlier RTL.
- The timing of ``sbr_tr_ted`` and the top of campus ``sbr_tr`` at P = 64, and the
  register-to-register slack of ``sbr_tr_lag``. Every class has a netlist, and OpenSTA on
  ``sbr_tr_lag`` was stopped after 43 minutes without its timing model (``sbr_tr`` above).
- The campus variant of ``sbr_eqa`` (31 taps) at P = 8. Its timing was stopped before the
  gradient class finished.
- Timing with wire load or parasitics in ``make synth``. The layout flow is the only check with
  placement, clock tree and routing.
