# Sambar-DSP

Sambar-DSP is a dual-polarization coherent receiver for 200G pluggable optics. It takes four 8-bit ADC
lanes at two samples per symbol and delivers 6-bit max-log LLRs for DP-QPSK and DP-16QAM at 30.72 GBd
on an AXI4-Stream port, with an AXI4-Lite register port for control. It is written in Verilog-2005 for
one 480 MHz core clock in ASAP7 and is parameterized by the number of symbols per cycle `P`.

```
            +------+   +------+   +------+   +------+   +-------+   +------+   +------+   +------+
 adc_xi/xq  |      |   | cdc  |   |      |   |      |   |       |   |      |   |      |   |      |  m_axis
 adc_yi/yq->|  fe  |-->| (1)  |-->|  tr  |-->|  eq  |-->|  foe  |-->| cpr  |-->|  fs  |-->| dmap |-------->
            +------+   +------+   +------+   +------+   +-------+   +------+   +------+   +------+
                          ^          |  tone    ^  taps              | decisions    |
                       +------+      |          |                   |              | frame grid
                       | cdg  |<-----+       +------+               |              v
                       | (1)  |              | eqa  |<--------------+       (all post-interpolator
                       +------+              +------+                        units)
            s_axil <-> ctl: registers, shadow commit, acquisition sequencer, monitors, irq
 (1) metro only
```

## Features

- Lane front end: integer and fractional deskew, DC removal, adaptive Gram-Schmidt I/Q
  orthogonalization, overrange counters.
- Bulk dispersion compensation (metro): 256-point overlap-save FFT and IFFT per polarization in
  radix-2^3 groups, with double-buffered coefficient banks swapped at a block boundary, and a
  quadratic-phase coefficient generator, limited to the signal band, that steps setting changes
  under traffic and loads the acquisition setting in one step.
- Timing recovery: Godard clock-tone detector (in campus on sample pairs lagged by the dispersion
  setting, turned back so that the lock point does not move with the lag), second-order loop with
  wider gains until lock, NCO and cubic Farrow interpolator with an elastic buffer that emits `P + 1`-symbol beats tagged with a
  32-bit symbol index.
- 2x2 T/2-spaced butterfly equalizer (15 taps metro, 31 campus on a tap grid twice as fine) with
  block CMA and decision-directed adaptation (RDE selectable), a matched-filter start (in campus
  combined with the inverse dispersion of CD_TARGET) scaled by the measured input level, a
  convergence test that asks for outputs of constellation shape and separated by their fourth-order
  cumulants, a kick of even mixtures whose type the same statistics choose, an acquisition and a tracking step (two
  shifts faster for DP-16QAM, one in campus) with one more shift per doubling of the measured
  input power and one less below 26.9 codes RMS, gain correction of the decision-directed error, rollback, singularity recovery
  (the Y filters rebuilt at the delay of the X peak, in campus with the dispersion kept)
  and a tap shift that aligns the two polarizations.
- Fourth-power coarse frequency estimate with fine tracking, two-stage blind phase search over the
  summed metrics of both polarizations with unwrap
  and pilot-aided slip correction, training-based frame sync with frame-number read, and a max-log
  demapper with noise-variance scaling.
- Control: AXI4-Lite registers, frame-scheduled commits of modulation, tap count and step sizes,
  an acquisition sequencer with its times in units of 2,048 symbols at every `P` that enters
  TRACK only with the adaptation converged and restarts from CMA when TRACK runs CMA_TO without
  it, a low-SNR health condition in TRACK that raises an interrupt and can restart acquisition,
  monitors, the ambiguity
  state of the link (FS_STATUS), a datapath soft reset and interrupts. In campus the dispersion
  step and scan fields read zero and ignore writes, and CD_TARGET sets the lag of the timing
  clock-tone detector and the equalizer start.

The specification is in `doc/`: `interface.rst` (ports, resets, latency), `registers.rst`
(register map), `frame.rst` (frame format), `units/*.rst` (each unit bit-exactly),
`verification.rst` (test plan and results), `implementation.rst` (synthesis, timing and layout)
and `design_review.rst`. Software includes `sw/sbr_regs.h`.

## Layout of the repository

| Folder | Content |
| --- | --- |
| `rtl/` | RTL, one folder per unit, shared include files in `rtl/include`, primitives in `rtl/common`, one `.f` list per shipped build (`sbr_metro_p8.f`, `sbr_metro_p64.f`, `sbr_campus_p8.f`, `sbr_campus_p64.f`) |
| `dv/` | Unit testbenches (`dv/unit`), bound checkers (`dv/checkers`), the C++ Verilator harness with channel model (`dv/top`), the reference model (`dv/model`), the float receiver (`dv/float`), coverage (`dv/coverage`), proofs (`dv/formal`), gate-level checks (`dv/gate`), mutants (`dv/mutants`) |
| `tests/cases/` | Run lists of the top-level test groups, one test per line (name, then harness options) |
| `doc/` | Specification and review record |
| `syn/` | Lint, elaboration, synthesis and layout scripts, constraints and lint waivers |
| `sw/` | Register header |

## Building and testing

The flow image provides Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Icarus
Verilog, the OpenROAD flow, g++ and Python 3 with NumPy. `.ci/run` installs ccache, NumPy and
SciPy if they are missing, from Debian's packages first and with pip for an interpreter that is
not the system one.

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the four shipped builds; waivers with reasons in `syn/lint_waivers.vlt` |
| `make test` | Every unit test, the top-level tests of `dv/top/run_top.sh`, the `control` and `target3` groups, a short campus group and the reference model self-checks, printing one PASS or FAIL line each and a tally; `COVERAGE=1` builds with coverage |
| `make coverage` | `make test` with coverage, then the report: line and branch coverage per unit against 90 %, exclusions with reasons in `dv/coverage/exclusions.tsv`, and the cover points of `dv/coverage/cover_points.tsv` |
| `make formal` | SymbiYosys proofs of `dv/formal`: the three correctness properties (interpolator and elastic buffer conserve symbols, no compensator block mixes banks, LLR sign and hard decision agree), the register port and the commit |
| `make elab` | Yosys reads the P = 8 builds flat, side by side, and fails on a latch, a combinational loop, an undriven or a multiply driven net, and on a register bit that never changes unless `syn/elab_waivers.tsv` gives the reason |
| `make mutants` | Runs the 30 mutants of `dv/mutants/mutants.tsv` against their tests, a unit test or, for the six units without a testbench, a top-level test on a mutated copy of the harness. `COVERAGE=1` builds them with the coverage instrumentation of the tests, as CI does, to reuse their compiled objects |
| `make control`, `make target3`, `make target4`, `make sweep` | One group of control tests each: resets, commits, monitors against their stated accuracy, interrupts, divergence and valid drops; reconfiguration under traffic (target 3); acquisition and relock (target 4, with two P = 64 groups, `target4_p64` and `target4_campus_p64`, that need P = 64 harness builds and stay outside CI); dispersion swept over the full range under traffic |
| `make slips` | False slips of DP-QPSK at 7.3 dB over 4,800 frames with a 95 % bound (outside CI, about 7 minutes) |
| `make monitor-tolerance` | The float64 derivation of the monitor tolerances of the control document |
| `make test-tr-p64-long` | `tr_p64` with 108 pull-in resets (outside CI, about 12 minutes) |
| `make tr-pullin-sweep` | Pull-in of the timing model of `dv/model` over the 120 seeds of `tests/cases/tr_pullin_seeds.txt` at 7.3 dB, 1,440 runs, with the time distribution and every loss of lock (outside CI; `JOBS` sets the processes, `TR_PULLIN_P` the size, 64 by default) |
| `make outage` | A commit held over a 32,800-frame outage at the top level and applied late on relock (outside CI, 6,383 s on a shared machine) |
| `make target1`, `make target2` | Targets 1 and 2 over 2^20 symbols per point at five Es/N0 points, with the float receiver on the same channel records; target 2 runs again at 24 codes RMS at three points; target 1 adds DP-16QAM at 14.10 dB with Y 45 degrees behind X and the link tests of `tests/cases/target1.txt`; `VARIANT=campus make target1` for campus (outside CI, about 20 minutes each) |
| `make test-campus` | The top-level tests on the campus build (outside CI, about 15 minutes) |
| `bash dv/model/run_closed_loop.sh sweep FIRST LAST` | The receiver and control models in a closed loop on the campus DGD channel of `make test-campus` at +-1,000 ps/nm, seeds FIRST to LAST, with a count of the runs in TRACK by cycle 32,000 (about 4 s per run; `level FIRST LAST` runs the metro build at ADC levels of 24 to 48 codes RMS instead, `awgn FIRST LAST MOD ESN0_DB` the channel of the harness AWGN tests with the BER of each run and of each frame position, `rotation FIRST LAST` the metro build at P = 64 on the static channels of `tests/cases/closed_loop_rotation.txt` with the kicks and first frame of each run, `static FIRST LAST` the metro build at P = 64 on the channel of the harness acquisition test with `+random_static=1` at 24, 32 and 48 codes RMS, and other arguments run one channel with its events printed, with QUIET = 2 also every separation verdict, error power period and level shift) |
| `make test-p64` | Model, error-rate and loop tests on the metro and campus builds at P = 64 (outside CI: the two harness builds take about 15 to 30 minutes each, with a peak of 7.6 GB in Verilator) |
| `make elab-full` | The elaboration check on all four shipped builds, the P = 64 ones unit by unit with the top checked against black-box units (outside CI) |
| `make synth` | Bottom-up synthesis and OpenSTA timing of the P = 64 builds, unit by unit (hours; outside CI) |
| `make pnr`, `make gate` | The stock OpenROAD flow on one unit at P = 8 (`SBR_UNIT`, `sbr_ctl` by default; `SBR_TOP` and `SBR_PARAMS` pick one module of the unit), then the reset check and own test of the routed netlist in Icarus (outside CI, 1.5 to 2 hours); `bash syn/pnr/gate.sh <piece> rtl` runs the same checks on the RTL |

`.ci/run` runs `make lint`, `make elab` and `make formal` beside `make test` with coverage, then
the coverage report and `make mutants`. The lint of the metro P = 64 build takes about 7.5 GB, so
`make elab` waits for it and then runs beside the lint of the campus P = 64 build. Measured on its
own on a shared machine at a load average near 10, that part (`make lint BUILDS=campus_p64` and
`make elab`) took 200 s side by side against 395 s one after the other. With `COVERAGE=1`, six
mutants of `sbr_ctl` took 95 s against 126 s (`bash dv/mutants/run_mutants.sh`, `JOBS=2`).
The whole of `.ci/run` took 1,171 s on this revision on a machine with eight cores. The other targets
stay outside CI because of their run time.

The run lists of the top-level groups are in `tests/cases/`, one file per group with one test per
line (the name, then the harness options). A test is added by adding its line to the list.

## Measured results

Figures are from simulation of the metro build at P = 8 on this revision unless the row says
otherwise. Rows marked "earlier revision" were measured on RTL without the present sequencer time
unit, scan window, campus adaptation, separation verdict and kick of the adaptation, level shift,
sign product of the front-end correlation and DC step gear, and were not repeated. The step gear of
the front-end DC removal changes the datapath at P = 8 (not at P = 64) from 8,192 cycles after
reset, and `make test` (in the CI run below), the target 1 curves of both builds and `make
test-campus` were run with it. The RTL of this revision keeps the convergence judgement of the
adaptation across a change of error type, initializes the adaptation again when the first input
level arrives after the start of CMA, and removes every skew of the equalizer outputs up to 7
symbols by moving both outputs. `make test`, the unit tests, `make target4` at P = 8 and the
closed-loop rows marked "this revision" were run on it. The P = 64 lines of `make target4`, `make
test-p64` and the monitor port readings were run on the same RTL without the wider alignment, which
acts only on skews of 4 to 7 symbols in metro. The target 1 and target 2 rows, `make test-campus`
and the closed-loop rows without that mark were run on RTL without the changes of this revision and
without the campus lag turn of the timing detector, the fourth-moment separation verdict, the
level-scaled start set, the kick choice and the FS completion on convergence.

| Check | Result | Measured by |
| --- | --- | --- |
| Unit tests (19 in `dv/unit`: timing recovery, adaptation, carrier phase, compensator, control) | all pass, every output compared in every cycle with `dv/model` through DPI-C | `make test` |
| Unit cases of the other six units at the top level (`tests/cases/units.txt`) | all pass against the reference model at the unit boundaries | `make test` |
| Unit boundaries and LLR beats against the reference model | all ten units bit-exact to tracking; every LLR beat equal for DP-QPSK and DP-16QAM | `make test` (`top_model_*`, `top_model_chain_*`) |
| Registers, commits, resets, interrupts, time-outs, health condition | every interrupt source from a real event; a CPR stall ends at CPR_TO x 2,048 symbols and acquisition completes (`top_acq_stall` 223,824 symbols at P = 8, `top_p64_acq_stall` 250,240 at P = 64); a low SNR raises LOW_SNR and with RESTART_EN restarts from CMA and relocks, also when FRAMES is written below a running count (`top_health_*`); loss of signal and a step time-out also when LOS_CFG or the time-out is written below a running count, once per run (`top_los_*`, `top_timeout_below_timer`), and a restart from CMA when TRACK runs CMA_TO x 2,048 symbols without convergence (`top_unconverged_track`) | `make control` |
| Monitors | MON_NVAR and MON_SNR within their tolerance against the decision-point SNR at five points; MON_FOE, MON_TR and MON_CD within theirs | `make control` (`top_monitor_*`) |
| Impairments alone, link transforms, singularity, slips, DGD of 0.5 to 3 symbols, divergence, valid drops | all pass | `make test` |
| Target 1, metro, 2^20 symbols per point | DP-QPSK 0.107 dB from theory, 0.025 dB from the float receiver; DP-16QAM 0.158 dB and 0.064 dB (targets 0.2 dB and 0.1 dB) | `make target1` |
| Target 1, metro, DP-16QAM with Y 45 degrees behind X | BER 9.735e-3 at 14.10 dB over 2^20 symbols (limit 1e-2); `top_target1_16qam_pol45` and `top_target1_16qam_pol45_c42` give 9.707e-3 and 9.796e-3 over 66 frames; with the DC step gear `top_pol_phase45_16qam` gave 9.770e-3 | `make target1`, `make test` |
| Target 1, campus | DP-QPSK 0.109 dB and 0.041 dB; DP-16QAM 0.164 dB and 0.087 dB; with Y 45 degrees behind X BER 9.701e-3 over 2^20 symbols, and over 66 frames 9.833e-3 and 1.008e-2 (`top_target1_16qam_pol45_c42`, listed) | `VARIANT=campus make target1` |
| Target 1, metro at P = 64 | DP-QPSK 0.110 dB and 0.029 dB; DP-16QAM 0.143 dB and 0.050 dB | `P=64 python3 dv/float/targets.py target1 --no-build` on the P = 64 harness |
| Target 1, campus at P = 64 | DP-QPSK 0.109 dB and 0.042 dB; DP-16QAM 0.145 dB and 0.067 dB | `VARIANT=campus P=64 python3 dv/float/targets.py target1 --no-build` on the P = 64 harness |
| Target 2, metro | 0.320 dB from the float receiver's AWGN result (target 0.5 dB); at 24 codes RMS 0.302 dB, 0.401 dB before the level shift could lower the step | `make target2` |
| Target 2, campus, 1,000 ps/nm with the other impairments | 0.524 dB at P = 8 and 0.592 dB at P = 64 (target 0.5 dB, both listed) | `VARIANT=campus make target2` |
| Target 3 | modulation switches, tap-count and step-size commits and stepped dispersion changes under traffic: no lost, repeated or shifted symbol, no slip, metro and campus | `make target3`, `make test` |
| Dispersion swept over +-5,000 ps/nm under traffic (earlier revision) | 200 steps each way, grid held, no error or slip | `make sweep` |
| Target 4, metro at P = 8 | all 54 runs of group `target4` pass (limit 2^18 with known dispersion): at the nominal level the ten points give their first frame after at most 144,808 symbols and TRACK after at most 141,448, and `top_acq_foe_entry_t45` 155,712 and 152,368; with the scan the first frame comes after at most 1,204,288 symbols and TRACK after 1,200,952 (limit 2^21), every tone update of a window from its candidate's bank, MON_CD.SCAN_BEST within one scan step | `make target4` |
| Acquisition over the ADC input level, metro at P = 8 | 24 to 48 codes RMS per component (the range of `doc/interface.rst`): the 37 runs of `top_acq_level*` give their first frame after at most 172,056 symbols and TRACK after at most 192,624; 240 of 240 harness runs of DP-QPSK at 25 dB and 48 codes on the random static channel of the acquisition test (seeds 1 to 240) acquire within 2^18 symbols, against 229 on the RTL without the level start and the wide alignment; in the closed loop of the models 240 of 240 at 48 codes and 80 of 80 at 40 codes (225 and 78 before), and `level 1 4` gives 72 of 72 | `make target4`, `make control` (`top_acq_level48_*`), `bash dv/model/run_closed_loop.sh level 1 4` |
| Kick of an even mixture, metro at P = 64, closed loop of the models (this revision) | static rotation of pi/4 and 2.333 rad, seeds 1 to 8: one kick of the chosen type in each of the 32 rotated runs of DP-QPSK at 7.3 dB and DP-16QAM at 13.9 and 27 dB, first frame within 2^18 symbols in all 48 runs (latest 226,112 symbols); no kick without rotation | `bash dv/model/run_closed_loop.sh rotation 1 8` |
| Random static channels, metro at P = 64, closed loop of the models (this revision) | DP-QPSK at 25 dB and DP-16QAM at 27 dB at 24, 32 and 48 codes RMS: 94 of 96 runs give their first frame within 2^18 symbols (listed) | `bash dv/model/run_closed_loop.sh static 217 232` |
| Acquisition at the campus dispersion edge and at 48 codes, campus at P = 64 | the 17 lines of `target4_campus_p64` with `+check_frames=12` at 637 to 953 ps/nm of either sign, on random static channels at 0 ps/nm and at 48 codes RMS, give their first frame after 136,896 to 234,240 symbols and TRACK after 133,568 to 231,040, no bit error in the 12 frames after TRACK, and a coarse estimate at the first CPR entry within 11.6 MHz where checked; the three DP-QPSK lines `top_campus_p64_acq_track4_*` at 959 and 0 ps/nm give their first frame after at most 235,520 symbols and TRACK after 232,384 (TRACK after 265,088 for `_cd0` on the RTL without the kept convergence flag) | `make target4` (group `target4_campus_p64`) |
| Target 4, metro at P = 64 | all 113 lines with known dispersion pass (limit 2^18): the ten points of eight seeds each give their first frame after at most 172,032 symbols and TRACK after at most 168,832, the 24- and 48-code lines at most 225,216 and 221,760, the DP-QPSK lines at 7.3 dB under a static rotation 226,496 and 223,168, and `top_p64_acq_stall` 250,240 with TRACK at 246,784; seed 1 of each of the three scan points passes (first frame at most 1,594,176 symbols, TRACK 1,590,976, limit 2^21), and seeds 2 to 8 of the scan points were not run on this revision; the metro part of `make test-p64` gives 45 passed and 1 known failure | `make target4` (group `target4_p64`), `make test-p64` |
| Target 4, campus at P = 64 | all 68 lines of `target4_campus_p64` pass: the three points of eight seeds at -1,000, 0 and +1,000 ps/nm give their first frame after at most 154,240 symbols and TRACK after at most 151,040, the 24- and 48-code lines at most 188,288 and 184,832 (limit 2^18); the campus part of `make test-p64` gives 38 passed | `make target4` (group `target4_campus_p64`), `make test-p64` |
| Coarse frequency estimate under a static polarization rotation, P = 64 | DP-16QAM at 27 dB from reset registers, rotation of pi/4 and 2.333 rad, 16 runs per build: MON_FOE at CPR entry within 12.3 MHz on metro and 13.6 MHz on campus (limit 50 MHz), first frame after at most 216,768 symbols and TRACK after at most 213,440 on metro, 197,568 and 194,240 on campus (limit 2^18) | `make target4` (`acq_foe_entry` lines) |
| Singularity at P = 64 with one source on both outputs from the start of CMA | `top_p64_sing_shared_s1` and `_s2` on both builds: one singularity 1,048 cycles after the CMA entry (limit 2,000), TRACK, every tap load and LLR beat equal to the model | `make test-p64` |
| Campus at +-1,000 ps/nm with 2.5 symbols of DGD | all seven runs give their first frame within 2^18 symbols (156,208 to 198,776); 200 frames after a singularity in FS at BER 4.4e-5 (`top_campus_cd_dgd_m1000_s28_long`) | `make test-campus` |
| Campus closed loop of the models, seeds 21 to 44 at +-1,000 ps/nm with DGD | 47 of 48 in TRACK by 2^18 symbols (listed) | `bash dv/model/run_closed_loop.sh sweep 21 44` |
| Timing pull-in, reference model, 1,440 runs per size | no loss of lock; P = 64 slowest 26,496 symbols, 10 over 2^14 (listed); P = 8 slowest 13,688 | `make tr-pullin-sweep` |
| Commit over a 32,800-frame outage (earlier revision) | applied late at frame 45,386, relock in 155,136 symbols | `make outage` |
| False slips, DP-QPSK at 7.3 dB (earlier revision) | 6 in 4,800 frames, below 2.47e-3 per frame at 95 % confidence | `make slips` |
| Latency, ADC to LLR port | metro 219 to 220 cycles, campus 113 to 114 | `make test` (`top_latency`, `top_campus_latency`) |
| Coverage | every unit at 91.0 % of lines and 90.5 % of branches or more (goal 90 %, `sbr_cpr` lowest), 24 of 25 cover points hit in CI (the last listed); the campus start rows of the level shifts 1 and 2 are excluded with the reason | `.ci/run` (`make coverage`) |
| Formal proofs | interpolator and elastic buffer conserve symbols, no compensator block mixes banks, LLR sign matches the hard decision, register port and commit (unbounded, sizes in `doc/verification.rst`) | `make formal` |
| Mutants, 30 one-line faults | 24 killed, 5 proved equivalent (`dv/mutants/equivalent.tsv`), 1 waived (`dv/mutants/waivers.tsv`) | `make mutants` |
| Lint and elaboration | clean on the four builds (P = 64 elaboration unit by unit, `sbr_cdc` 3.9 minutes and 9.2 GB); no register bit that never changes unless waived with a reason | `make lint`, `make elab`, `make elab-full` |
| Layout at P = 8, eleven pieces | every net routed, no DRC or antenna violation, positive setup and hold slack at both corners, both gate checks on the routed netlist, every piece on this revision with its constraints (`sbr_ctl` 583.3 ps setup and 16.0 ps hold, `sbr_eqa_sing` 35,433 cells, 344.3 ps and 32.2 ps), as `doc/implementation.rst` gives with their figures | `make pnr`, `make gate`, `python3 syn/pnr/report.py` |
| Synthesis at P = 64, 480 MHz, slow corner | met by every unit timed (table in `doc/implementation.rst`): on this revision `sbr_eqa` (324.9 ps metro, 241.0 ps campus, with `sbr_eqa_stat` 128.0 and 120.5 ps, `sbr_eqa_level` 328.1 ps and `sbr_eqa_shift` 576.3 and 494.9 ps) and `sbr_fs` (276.2 ps, both builds); `sbr_ctl` (420.3 ps metro, 461.6 ps campus), campus `sbr_tr_det` (182.2 ps), `sbr_cdg` (387.6 ps) and the others on earlier RTL; campus `sbr_tr` is not timed as a unit (listed); the start table `sbr_eqa_start` has no register and reads -256.5 ps alone against the port budgets at both ends | `make synth` |
| CI on a clean clone | with an empty home folder: lint, elaboration, formal, tests (276 passed, 4 known failures), coverage (every unit at 91.0 % of lines and 90.5 % of branches or more) and mutants (24 killed, 5 proved equivalent, 1 waived; m26 proved again on this revision) pass, 1,171 s in all | `.ci/run` |

## Known issues

Failing tests listed in `dv/tests/known_failures.txt` are reported by `make test` as known failures.

- Campus misses target 2: 0.524 dB at P = 8 and 0.592 dB at P = 64 against 0.5 dB
  (`VARIANT=campus make target2`, at P = 64 on the P = 64 harness). Its DP-16QAM tracking step of 9
  lags a 50 krad/s rotation twice as far as the metro step of 8, which is the likely cause, and at
  P = 64 the loop delay spans eight times more symbols. No change has been tried.
- The 16-frame campus AWGN runs `top_campus_awgn_qpsk` (0.210 dB) and `top_campus_awgn_16qam`
  (0.282 dB) miss their 0.2 dB limit while the taps still relax after acquisition.
- The 16-frame metro run `top_awgn_16qam` gives 0.21 dB against its 0.2 dB limit (listed; 0.198 dB
  on the RTL before this revision's changes to acquisition). In the closed loop of the models 25 of 60 seeds of its channel lie above 0.2 dB
  (`bash dv/model/run_closed_loop.sh awgn 1 60 1 13.90`), mostly from the first three frames,
  while the equalizer relaxes from its acquisition step.
- On the campus build at P = 8 `top_target1_16qam_pol45_c42` (group `target1` of
  `VARIANT=campus make target1`) gives BER 1.008e-2 against 1e-2, and before the DC step gear its
  channel without the phases gave 1.003e-2. Campus at P = 64 was not run with the sign product of
  the front-end correlation.
- The joint phase search leaves each output up to half a coarse step off when the phase difference
  of the outputs moves against the tracked offset (review row R2). DP-16QAM at 13.9 dB loses
  0.772 dB for a quarter turn of Y in 4 frames (`top_phase_move_16qam`) and 0.176 dB for a ramp of
  1/64 turn per frame (`top_phase_ramp_16qam`), against 0.05 dB, with no slip.
- Timing pull-in at P = 64 exceeds the 2^14 symbols of the acquisition plan in 10 of 1,440 model
  runs (slowest 26,496 symbols), and `top_p64_loops_p200` locks after 18,752 symbols.
- Campus at +-1,000 ps/nm with 2.5 symbols of DGD, on the RTL before the lag turn of the clock
  tone: after a timing time-out one closed-loop model
  run reaches TRACK after 262,800 symbols (seed 24) and one harness run gives its first frame after
  314,992 (seed 44), over 2^18.
- No test makes a singularity in TRACK or during a stepped dispersion load. The metro rebuild
  doubles any residual dispersion of the X taps (-14.4 dB of ISI at 50 ps/nm, review row E9), and
  the campus rebuild leaves about -30 dB of ISI at +-1,000 ps/nm.
- Design review rows S2 to S4 are not fixed, and no test covers them. The singularity lines at
  P = 64 (`top_p64_sing_shared_*`) cover the case of S1 but were not run on RTL without its fix.
  The metro rebuild can mirror taps rewritten by a shift, rollback
  or kick about a peak from before the write (S2), and campus still mirrors about the centre tap,
  which leaves 8 or more symbols of skew after an X shift of 4 (S3).
- In metro a tap-count change that becomes active in the cycle of a singularity leaves the outer X
  taps of the loaded set non-zero for one load, where the reference model zeroes them. No test
  reaches that cycle, and the equalizer masks inactive taps itself.
- The front-end lane of this revision has no P = 64 synthesis figure. Campus `sbr_tr` at P = 64 is not timed as a unit (`sbr_tr_lag` alone fails its input budget by
  91.5 ps), and `sbr_cdc` is timed by pass, with six twiddle classes over the slew limit by up to
  69.0 ps before layout.
- The release of the datapath soft reset (`dp_rst_n`) is timed for recovery and removal by no
  run, because no layout or timing run contains the net from the control unit to the other ten
  units. Every sink must leave reset in the cycle after the release. This sign-off item is not met.
- Acquisition at P = 64 on random static channels: the closed loop of the models gives 94 of 96
  metro runs within 2^18 symbols at 24, 32 and 48 codes (`bash dv/model/run_closed_loop.sh static
  217 232`). DP-QPSK at 32 codes with seed 230 gives its first frame after 269,440 symbols, because
  the deep flag read a mixture of about 18 % that CMA was already leaving and the kick set it back,
  and DP-16QAM at 48 codes with seed 226 after 276,352 symbols, because one output settled slowly
  without a kick. No change has been tried for these two.
- Campus at 48 codes RMS with DP-QPSK at 25 dB, closed loop of the models on the random static
  channel of the harness acquisition test: at P = 8 34 of 40 runs give their first frame within
  2^18 symbols (seeds 1 to 40). The six others take a singularity in FS, then a rebuild for one
  source on both outputs (code -8), and frame sync then sees skews of 10 to 14 symbols, beyond the
  7 that it aligns, until FS times out. At P = 64 13 of 16 runs acquire within 2^18 symbols (seeds
  1 to 16), the others after 263,360 to 358,912 symbols, with CMA taking up to 2,874 cycles on
  seed 10. The campus P = 64 harness lines at 48 codes pass. No change has been tried for these.
- The adaptation keeps its convergence flag across the switch from CMA to decision-directed errors,
  and the periods of that switch count as good while the flag is high, so a snapshot can be taken
  while the DD error power still rings. No test shows a rollback to such a snapshot.
- The port readings of the SNR monitors on the campus build at P = 64 (`bash dv/top/run_control.sh
  monitor_ports_campus_p64`, by hand) lie above the decision-point tolerance of the control unit
  document at DP-QPSK 7.3 dB in the fourth to sixth frames after TRACK (60 of 96 MON_NVAR readings,
  by up to 0.52 dB, and 38 MON_SNR readings, by up to 0.31 dB), because the demapper input is then
  up to 10 % below its nominal level, and a few readings at DP-QPSK 9.5 dB and DP-16QAM 13.9 dB lie
  up to 0.03 dB outside it. MON_TR reads 16.8 and 19.5 ppm from the channel in two runs of that
  point, against its 12 ppm tolerance. These lines fail in the group and stay in it.
- The model self-check `tr_campus_dgd_lock` fails (listed): with the campus tone turned back by
  the lag, its run at -1,000 ps/nm with 2.5 symbols of DGD and the principal states at 22.5 degrees
  locks after 4,290 cycles against a limit of 4,096. Over 96 runs per start phase 6 lock after
  4,096 cycles, against 7 before the turn. `make test-campus` (the campus DGD runs) and the campus
  closed-loop sweep were not run again with the turn.
- The turn of the campus clock tone sits in `sbr_tr_ted`, which has no timing at P = 64 in
  campus.
- The synthesized netlists of the units have not run in the top-level test. Gate-level checks
  cover the layout pieces only.
- Layout does not cover the Gram-Schmidt stage (56,122 cells in the synthesis step of the flow,
  over the 40,000-cell limit), the deskew history of the front-end lane and the fourth-power lanes
  of the frequency estimator, which are written inline.
- The false-slip rate at the DP-QPSK operating point is 6 in 4,800 frames (`make slips`), and the
  run cannot tell a corrected slip of the estimate from a false declaration.
- Some timing of the control unit is left open by its document (`doc/verification.rst`, Control
  unit model), and four of the model's readings of it are reached by no test.
- The interpolator proof runs at P = 2, because it did not finish at P = 64 in ten minutes.
- `cover_commit_outage_late` is reached only by `make outage`, outside CI.
- The coarse frequency estimator returns about +2.13 GHz on all-zero input. The sequencer starts
  it only after data flows.
