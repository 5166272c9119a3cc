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
- Timing recovery: Godard clock-tone detector, second-order loop with wider gains until lock, NCO
  and cubic Farrow interpolator with an elastic buffer that emits `P + 1`-symbol beats tagged with a
  32-bit symbol index.
- 2x2 T/2-spaced butterfly equalizer (15 taps metro, 31 campus on a tap grid twice as fine) with
  block CMA and decision-directed adaptation (RDE selectable), a matched-filter start (in campus
  combined with the inverse dispersion of CD_TARGET), an acquisition and a tracking step (two
  shifts faster for DP-16QAM, one in campus), gain correction of the decision-directed error,
  rollback, singularity recovery (in campus a rebuild of the Y filters that keeps the dispersion)
  and a tap shift that aligns the two polarizations.
- Fourth-power coarse frequency estimate with fine tracking, two-stage blind phase search over the
  summed metrics of both polarizations with unwrap
  and pilot-aided slip correction, training-based frame sync with frame-number read, and a max-log
  demapper with noise-variance scaling.
- Control: AXI4-Lite registers, frame-scheduled commits of modulation, tap count and step sizes,
  an acquisition sequencer with its times in units of 2,048 symbols at every `P`, a low-SNR health
  condition in TRACK that raises an interrupt and can restart acquisition, monitors, the ambiguity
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
| `make target1`, `make target2` | Targets 1 and 2 over 2^20 symbols per point at five Es/N0 points, with the float receiver on the same channel records; `VARIANT=campus make target1` for campus (outside CI, about 20 minutes each) |
| `make test-campus` | The top-level tests on the campus build (outside CI, about 15 minutes) |
| `bash dv/model/run_closed_loop.sh sweep FIRST LAST` | The receiver and control models in a closed loop on the campus DGD channel of `make test-campus` at +-1,000 ps/nm, seeds FIRST to LAST, with a count of the runs in TRACK by cycle 32,000 (about 4 s per run; other arguments run one channel with its events printed) |
| `make test-p64` | Model, error-rate and loop tests on the metro and campus builds at P = 64 (outside CI: on this release 32 and 15 minutes of builds, then 154 s and 217 s of runs with `P64_JOBS=4`) |
| `make elab-full` | The elaboration check on all four shipped builds, the P = 64 ones unit by unit with the top checked against black-box units (outside CI) |
| `make synth` | Bottom-up synthesis and OpenSTA timing of the P = 64 builds, unit by unit (hours; outside CI) |
| `make pnr`, `make gate` | The stock OpenROAD flow on one unit at P = 8 (`SBR_UNIT`, `sbr_ctl` by default; `SBR_TOP` and `SBR_PARAMS` pick one module of the unit), then the reset check and own test of the routed netlist in Icarus (outside CI, 1.5 to 2 hours); `bash syn/pnr/gate.sh <piece> rtl` runs the same checks on the RTL |

`.ci/run` runs `make lint`, `make elab` and `make formal` beside `make test` with coverage, then
the coverage report and `make mutants`. The lint of the metro P = 64 build takes about 7.5 GB, so
`make elab` waits for it and then runs beside the lint of the campus P = 64 build. Measured on its
own on a shared machine at a load average near 10, that part (`make lint BUILDS=campus_p64` and
`make elab`) took 200 s side by side against 395 s one after the other. With `COVERAGE=1`, six
mutants of `sbr_ctl` took 95 s against 126 s (`bash dv/mutants/run_mutants.sh`, `JOBS=2`).
The whole of `.ci/run` took 1,752 s on this release beside synthesis runs. The other targets stay outside CI
because of their run time.

The run lists of the top-level groups are in `tests/cases/`, one file per group with one test per
line (the name, then the harness options). A test is added by adding its line to the list.

## Measured results

All figures are from the P = 8 metro build in simulation unless a row says otherwise.

| Check | Result | Measured by |
| --- | --- | --- |
| Unit tests (18 under `dv/unit`, for timing recovery, adaptation, carrier phase, the dispersion compensator and control) | all pass; every output is compared in every cycle with the classes of `dv/model` through DPI-C, the control unit with its cycle model (`CtlUnit`), which found a commit sent in the cycle in which the grid was lost or a soft reset began (fixed, `ctl_grid_drop_p8`, `ctl_reset_send_p8`). Carrier phase: an offset drift across the 7/0 boundary of K, a swap and a conjugation of the link in traffic, two slips in one cycle, N = 7 at the hold limit and a reset with offset state give no error and every output equal to the model, and the Y offset, its accumulator and its window count equal the model after every edge, with 7 windows at P = 64 that follow an offset move in their own beat (`cpr_p8`, `cpr_p64`) | `make test` |
| Unit cases of the front end, frequency estimator, coefficient generator, demapper, equalizer and frame sync at the top level (42 in `tests/cases/units.txt`) | all pass, each against the reference model at the unit boundaries and a stated result | `make test` |
| Channel model self-checks | all pass | `make test` (`dv/top/run_top.sh`) |
| Top-level unit-boundary comparison against the reference model | all ten units match bit-exactly on a DP-QPSK run to tracking | `make test` (`top_model_*`) |
| Every LLR beat against the closed-loop reference model | equal for four frames of DP-QPSK and of DP-16QAM | `make test` (`top_model_chain`) |
| Reference model self-checks (closed loop at P = 8 to 64, metro and campus) | all pass | `make test` (`dv/model/run_model_tests.sh`) |
| Register map, resets, commits, monitors and interrupts through the AXI4-Lite port | every interrupt source raised by a real event, seen on `irq` and cleared by a write of one; MON_FOE, MON_TR and MON_CD within their stated accuracy at five points; MON_NVAR and MON_SNR within it against the decision-point SNR of each frame at all five (DP-QPSK 7.3, 12 and 16 dB, DP-16QAM 14 and 20 dB), where the decision-point SNR is 0.11 to 0.63 dB below the channel Es/N0 | `make test` (`make control`, `top_monitor_*`) |
| Each impairment alone (dispersion 0, +-2,500, +-5,000 ps/nm, 200 kHz, +-2 GHz, +-200 ppm, 50 krad/s), offsets at and past +-2.5 GHz, all 16 swap, conjugation and quadrant transforms of the link (read back from FS_STATUS) | all pass | `make test` (`top_imp_*`, `top_foe_*`, `top_ambiguity_*`) |
| Polarization singularity during CMA (one source on both inputs), cycle slips on and just before a pilot, single turned pilots in DP-QPSK | detected, counted, raised, corrected once each; turned pilots not corrected; every LLR equal to the model | `make test` (`top_sing_shared`, `top_slip`) |
| Differential group delay of 0.5, 1.23, 2.5 and 3 symbols | timing locked (on the determinant detector at 0.5 and 2.5 symbols), skew found, tap shift, frames in sequence, every LLR equal to the model | `make test` (`top_dgd_0p5`, `top_dgd`, `top_dgd_2p5`, `top_dgd_3`) |
| Forced divergence, random `adc_valid` drops in tracking and from reset through acquisition, a P + 1 symbol block at a bank swap | rollback and restart as specified; acquisition within 2^18 symbols with 1 % drops, symbols conserved and LLRs equal to the model; four coincidences confirmed by a probe with no mixed block | `make test` (`top_divergence*`, `top_adc_drops*`, `top_long_cycle_swap*`) |
| Target 1, DP-QPSK, 2^20 symbols per point | 0.106 dB from theory (target 0.2 dB), 0.024 dB from the float receiver (target 0.1 dB), the same BER at every point after the campus tap grid change | `make target1` |
| Target 1, DP-16QAM, 2^20 symbols per point | 0.170 dB from theory (target 0.2 dB), 0.077 dB from the float receiver (target 0.1 dB); the float receiver is 0.093 dB from theory | `make target1` |
| Stage breakdown of the DP-16QAM loss at BER 1e-2, with the joint phase search and before the Gram-Schmidt step change | metro RTL timing 0.037 dB (float 0.003), equalizer 0.053 dB (float 0.008), carrier phase 0.078 dB (float 0.061); campus RTL equalizer 0.129 dB (float 0.013). After the change the metro RTL timing stage is 0.039 dB at 13.9 dB against 0.060 dB before. With the finer campus tap grid: campus RTL timing 0.014 dB (float 0.001), equalizer 0.068 dB (float 0.013), carrier phase 0.070 dB (float 0.057) (`doc/verification.rst`) | `python3 dv/float/stages.py run --mods 1` |
| Target 1, campus, 2^20 symbols per point | DP-QPSK 0.107 dB from theory and 0.040 dB from the float receiver; DP-16QAM 0.172 dB and 0.095 dB (targets 0.2 dB and 0.1 dB), with the finer campus tap grid and the campus 16QAM tracking step of 9. On this release before that change: DP-QPSK 0.116 dB and 0.049 dB, DP-16QAM 0.231 dB and 0.154 dB (missed) | `VARIANT=campus make target1` |
| Target 1 at P = 64, metro, 2^20 symbols per point | DP-QPSK 0.117 dB from theory and 0.036 dB from the float receiver, DP-16QAM 0.141 dB and 0.048 dB (both met), measured before the frame-sync and sequencer changes for campus differential group delay | `P=64 JOBS=4 python3 dv/float/targets.py target1 --no-build` on the harness of `VARIANT=metro P=64 bash dv/top/run_top.sh --build-only` |
| Target 2, DP-16QAM with all impairments, 2^20 symbols per point | 0.342 dB from the float receiver's AWGN result (target 0.5 dB), measured with the joint phase search before the float receiver took the decision-directed gain | `make target2` |
| Target 3, reconfiguration under traffic | 21 modulation switches, tap-count and step-size commits, 20 dispersion changes of 400 ps/nm in 50 ps/nm steps: no lost, repeated or shifted symbol, no slip; the same for campus switches and tap-count and step commits | `make target3`, `make test` (`top_campus_mod_switch`, `top_campus_taps_step`) |
| Dispersion swept from -5,000 to +5,000 ps/nm and back under traffic, channel following each step | 200 steps each way, one swap per step, grid held, no error or slip | `make sweep` |
| Target 4, acquisition from reset at 0, +-2,500 and +-5,000 ps/nm (DP-QPSK and DP-16QAM) and with the blind scan at three dispersions, and relock | worst 144,808 symbols with known dispersion (limit 2^18) and relock 151,160 (`make target4` on this release before the overlapped scan fill); with the scan 1,204,288 (limit 2^21), with the scan window opened the settle time after each swap acknowledge, every tone update counted in a window computed from compensator blocks of its candidate's bank and MON_CD.SCAN_BEST within one scan step of the channel (-3,810, 1,290 and 4,860 ps/nm for -3,700, 1,200 and 4,900) | `make target4` |
| Timing pull-in from reset at 7.3 dB, reference model, 1,440 runs per size, with the frequency condition of the lock indicator | no loss of lock after pull-in at either size. P = 64: median 9,280 symbols, 99th percentile 15,936, slowest 26,496, 10 over 2^14 (listed); P = 8: median 4,024, slowest 13,688, none over 2^14 | `make tr-pullin-sweep`, `TR_PULLIN_P=8 make tr-pullin-sweep` |
| Commit held over a 32,800-frame outage | applied late at frame 45,386, 32,831 frames on, relock in 155,136 symbols (before the last change of the commit output) | `make outage` |
| False slips, DP-QPSK at 7.3 dB | 6 in 4,800 frames, 1.25e-3 per frame, below 2.47e-3 at 95 % confidence, every frame in sequence | `make slips` |
| Campus dispersion 0, +-500 and +-1,000 ps/nm | first frame after 138,648 to 182,872 symbols (limit 2^18), every LLR beat equal to the model | `make test` (`top_campus_cd_p500`, `top_campus_cd_p1000`), `make test-campus` |
| Campus at +-1,000 ps/nm with 2.5 symbols of differential group delay (lag 15), seven seeds | timing locked on the determinant detector in all seven, four acquire within 2^18 symbols (first frame after 156,208 to 249,152 symbols) with every LLR beat equal to the model, three miss (listed) and reach their first frame after 428,152 to 444,168 symbols in a longer window | `make test-campus` (`top_campus_cd_dgd_*`, each run alone with `dv/top/run_top.sh --one`) |
| Top level at P = 64, metro | on this release's RTL before the carrier-phase, compensator and timing-register changes, and again on the final RTL with the same results (39 passed and 1 failed in 185 s): ten units equal to the model over 14,000 cycles at 0 and +-200 ppm, the LLR chain equal for DP-QPSK, DP-16QAM and +200 ppm, DP-QPSK 0.155 dB and DP-16QAM 0.191 dB over 8 frames, +-200 ppm pass, worst first frame 232,064 symbols (`top_p64_acquisition`), `top_p64_loops_m200` passes and `top_p64_loops_p200` fails on a timing pull-in of 19,008 symbols against 2^14 (listed), 39 passed and 1 failed in 154 s at four jobs. The harness build, verilated and compiled in two steps, took 32 minutes with a peak of 7.6 GB in Verilator | `make test-p64` (metro part, run as `HARNESS_STATUS=0 P64_JOBS=4 bash dv/top/run_p64.sh metro` on the harness of `VARIANT=metro P=64 bash dv/top/run_top.sh --build-only`) |
| Target 4 at P = 64, metro | on this release's RTL before the carrier-phase, compensator and timing-register changes all 104 runs of `target4_p64` pass. On the final RTL seed 1 of each of the 13 points passes with the same worst counts (236,480 and 1,400,384 symbols); seeds 2 to 8 have not run on it. Seeds 1 to 8 of the ten known-dispersion points (80 runs): worst 236,480 symbols (limit 2^18, DP-QPSK at 0 ps/nm). Seeds 1 to 8 of the scan at -3,700, +1,200 and +4,900 ps/nm (24 runs): worst 1,400,384 symbols (limit 2^21), the scan choosing the nearest candidate or, at +1,200 ps/nm with seven seeds, its neighbour. With the settle time of the scan window, seeds 1 and 2 of the three scan points (6 runs) pass with every counted tone update from the candidate's bank: worst 1,658,432 symbols, MON_CD.SCAN_BEST within one scan step; the other runs of the group have not run on that RTL | `HARNESS_STATUS=0 CONTROL_JOBS=4 bash dv/top/run_control.sh target4_p64`, the P = 64 metro part of `make target4` |
| Top level and target 4 at P = 64, campus | on this release's RTL before the carrier-phase and timing-register changes, and for the campus part of `make test-p64` and seeds 1 and 2 at 0 ps/nm also on the final RTL with the same results: eight units equal to the model over 14,000 cycles at 0 and +-200 ppm, the LLR chain equal for DP-QPSK, DP-16QAM and +200 ppm, DP-QPSK 0.106 dB and DP-16QAM 0.184 dB over 8 frames, +-200 ppm pass, worst first frame 210,112 symbols (`top_campus_p64_acquisition`, off the known failures), 32 passed. `target4_campus_p64`: 8 of 8 runs at 0 ps/nm pass (worst 203,264 symbols, limit 2^18), and all 16 runs at +-1,000 ps/nm stall in CPR (listed). The harness build took about 15 minutes with a peak of 2.6 GB | `HARNESS_STATUS=0 P64_JOBS=4 bash dv/top/run_p64.sh campus` (campus part of `make test-p64`), `HARNESS_STATUS=0 CONTROL_JOBS=4 bash dv/top/run_control.sh target4_campus_p64` (`make target4`) |
| Latency, ADC to LLR port | metro 219 to 220 cycles (limit 217 to 222), campus 113 to 114 cycles (limit 110 to 115) | `make test` (`top_latency`, `top_campus_latency`) |
| Line and branch coverage and the cover points of the test plan | every unit at 91.0 % of lines or more and 90.5 % of branches or more (goal 90 %; the lowest is `sbr_cpr`, all RTL 97.9 % of lines and 96.4 % of branches), the units with a testbench from their P = 8 unit tests and the other six and `rtl/common` from the metro top-level harness; 24 of 25 cover points hit, the last listed below | `.ci/run` (`COVERAGE=1 make test`, `make coverage-report`) |
| Formal proofs | the interpolator emits one symbol per NCO symbol interval in order (P = 2, unbounded) and the elastic buffer conserves symbols in order with bounded fill and delay (abc pdr, unbounded); no compensator block mixes coefficient banks and a swap takes effect at one block boundary for both polarizations (P = 8, transform replaced by its tag path, unbounded); every used LLR of the demapper lane has the sign of the hard decision and is never zero, for both modulations (unbounded, level bits with gains below 4,096); register port answers every request once; one commit in flight, each applied once. The same properties run as concurrent assertions in the Verilator tests | `make formal` |
| Mutants, 30 one-line faults over all eleven units | 24 killed, 5 proved equivalent (`dv/mutants/equivalent.tsv`), 1 waived (`dv/mutants/waivers.tsv`). m10 is killed by `top_reset_pulse_dmap`, a short `rst_n` pulse under traffic at the demapper. Mutants of the six units without a testbench run against top-level tests, each on a rebuilt harness | `make mutants`, `make mutant-proofs` |
| Lint, four shipped builds | clean, waivers with reasons in `syn/lint_waivers.vlt` | `make lint` |
| Elaboration, metro and campus at P = 8 | no latch, loop, undriven or multiply driven net | `make elab` |
| Elaboration at P = 64 | unit checks clean for every unit of both builds, the largest metro `sbr_cdc` (4.3 minutes, 8.9 GB, before the correction of its phase counters), `sbr_cpr` (5.8 minutes, 4.0 GB) and campus `sbr_eq` (112 s, 2.8 GB); campus whole build clean (17 minutes, 13.5 GB); top with black-box units clean in metro (318 s, 6.1 GB) and campus (5 s, 0.78 GB) | `make elab-full` (`SBR_UNITS=<unit>`, `doc/implementation.rst`) |
| Layout at P = 8, slow and fast corners | `sbr_cdg`: 8,172 cells, setup slack 525.3 ps (slow) and 1,048.5 ps (fast), hold 18.4 ps (slow) and 26.3 ps (fast), reset check and `test_cdg` pass on the routed netlist. `sbr_ctl`: 9,635 cells, setup 688.5 ps, hold 18.9 ps, reset and register-port check pass. One demapper lane (`sbr_dmap_lane`): 11,693 cells, setup 194.3 ps, hold 24.0 ps. The timing-loop piece (`sbr_tr_loop`, before the frequency condition of the lock indicator): 5,437 cells, setup 570.6 ps, hold 12.8 ps (slow) and 30.7 ps (fast). One frame-sync lane (`sbr_fs_lane`): 14,628 cells, setup 495.3 ps, hold 83.8 ps (slow) and 51.2 ps (fast). The singularity detector of the adaptation (`sbr_eqa_sing`): 10,175 cells, setup 332.8 ps (slow) and 950.9 ps (fast), hold 12.6 ps (slow) and 28.9 ps (fast). The cordic of the frequency estimator (`sbr_foe_angle`): 11,813 cells, setup 741.2 ps (slow) and 1,151.7 ps (fast), hold 36.5 ps (slow) and 30.5 ps (fast). One radix-2^3 group lane of the compensator (`sbr_cdc_group`): 14,091 cells, setup 468.4 ps (slow) and 1,037.1 ps (fast), hold 26.3 ps (slow) and 27.5 ps (fast). One group of eight complex products of the equalizer filter (`sbr_eq_group`): 26,739 cells, setup 187.8 ps (slow) and 888.7 ps (fast), hold 79.8 ps (slow) and 40.7 ps (fast). All with every net routed and no routing or antenna violation. Both gate-level checks pass on the routed netlists of `sbr_cdg` and of the last six pieces. The interpolator and mean removal of one front-end lane (`sbr_fe_interp_dc`): 40,652 cells, setup 377.9 ps (slow) and 990.1 ps (fast), hold 45.0 ps (slow) and 25.1 ps (fast), every net routed with no routing or antenna violation, and the reset check and `test_fe_interp_dc` pass on the routed netlist. The earlier run of the whole front-end lane (`sbr_fe_lane`, 46,308 cells in the synthesis step of the flow, over the limit) stopped after global routing and has no routed netlist. The carrier-phase piece (`sbr_cpr_bps_metric`) stopped after global routing with 34,140 cells, setup 422.2 ps and hold 36.2 ps on estimated parasitics, and has no routed netlist (listed). The pieces and the reason for each are in `doc/implementation.rst` | `make pnr`, `make gate`, `python3 syn/pnr/report.py` |
| Synthesis and timing at 480 MHz, slow corner | every unit at P = 64 in one table (`doc/implementation.rst`, Units at P = 64). Met by `sbr_fe`, `sbr_cdc` (411.3 ps, 11,344,277 cells, timed by pass with the passes as models of the unit top), `sbr_cdg`, `sbr_tr` metro (342.3 ps, before the frequency condition of the lock indicator, with which `sbr_tr_lf` alone keeps 279.0 ps), `sbr_eq` (metro 314.3 ps, campus 55.2 ps), `sbr_eqa` (metro 347.6 ps, campus 219.5 ps), `sbr_foe` (424.2 ps), `sbr_fs` (276.2 ps in both), `sbr_dmap` (278.0 ps), `sbr_ctl` (483.8 ps) and `sbr_cpr` (35.6 ps, 4,837,353 cells, after the Y offset update and the commit switch were restructured). Campus `sbr_tr` has every class synthesized (`sbr_tr_lag` in 28 minutes with 5.8 GB) and every class but `sbr_tr_ted` and the top timed, `sbr_tr_lag` only with its port budgets (-91.5 ps, listed). Every unit at P = 8, `sbr_cpr` with 35.6 ps and 1,424,997 cells. `SBR_JOBS`, `SBR_STEPS` and `SBR_CLASSES` split a run into steps and class syntheses, and `SBR_MODELS` times a unit from the runs of its modules | `make synth` |
| CI on a clean clone | on this release's RTL and tests (the commits after it change documents and the driver of `dv/model/run_closed_loop.sh` only), with an empty home folder and the machine's warm compiler cache, beside synthesis and P = 64 harness builds: lint of the four builds, elaboration, formal and coverage pass, the tests give 234 passed, 0 failed and 1 known failure (`top_monitor_16qam_20`), the coverage report 36 passed and 1 known (`cover_commit_outage_late`), every unit at 91.0 % of lines and 90.5 % of branches or more (`sbr_cpr` lowest), and 24 of 30 mutants are killed with none unresolved; 1,752 s in all (tests 1,019 s, lint 1,182 s beside them, mutants 721 s after them) | `.ci/run` |

## Known issues

Each line is a missed target, a failing test that stays in the suite, or a feature not built yet.
Failing tests listed in `dv/tests/known_failures.txt` are reported by `make test` as known failures.

- The 16-frame campus runs `top_campus_awgn_qpsk` (0.222 dB) and `top_campus_awgn_16qam`
  (0.282 dB) fail against their 0.2 dB limit. Their frames follow the first frame, while the
  equalizer taps still relax from the acquisition steps. Over 2^20 symbols campus meets target 1
  (`VARIANT=campus make target1`), DP-16QAM with 0.005 dB of margin against the float receiver.
  Target 2 has not been measured on the campus build, whose 16QAM tracking step of 9 lags a
  50 krad/s rotation twice as far as the metro step of 8. `top_awgn_16qam` passes exactly at its
  limit (0.200 dB over 16 frames).

- Of the review of the joint phase search (`doc/design_review.rst`), R1 and R6 are fixed (the Y
  offset is held over a whole turn) and R3 to R5 are stated and tested. R2 is not fixed: the
  shared estimate lies between the X and Y minima, so a mismatch of the difference and K leaves
  each output off by up to half a coarse step, and a move of K moves the estimate and both phase
  reports by about half its change. With the phase of transmitted Y moving against X, DP-16QAM at
  13.9 dB loses 1.006 dB over 64 frames for a quarter turn and back in 4 frames each way
  (`top_phase_move_16qam`, 102 moves of K) and 0.121 dB for a steady ramp of 1/64 turn per frame
  (`top_phase_ramp_16qam`, 31 moves), against 0.05 dB allowed (both listed). Even a quarter turn
  over 64 frames costs 0.140 dB. No slip occurs, and the phase reports step by 0.077 to 0.093 rad
  at each move (`doc/verification.rst`, Joint phase search under a moving Y phase). The saturation
  of the slip count is not reached by any test.

- At P = 64 the campus build stalled in CPR at +-1,000 ps/nm with the matched-filter start,
  because the convergence test took the CMA plateau for convergence. With the start from the
  inverse dispersion of CD_TARGET all 24 runs of `target4_campus_p64` pass (worst first frame
  210,048 symbols at +1,000 ps/nm, limit 2^18), and `top_campus_cd_p1000` and
  `top_campus_cd_m1000` pass on the P = 64 harness with every LLR beat equal to the model. The
  rest of `make test-p64` has not run with the change, and the campus build at P = 64 has not
  been simulated with differential group delay.
- The scan at P = 64 takes 1,182,912 to 1,184,832 symbols in state CD, as the reference model
  gives, and the scan runs reach their first frame within 1,400,384 symbols (limit 2^21). The
  metric window opens in the cycle after the swap acknowledge while the compensator output follows
  the swap by 89 cycles at P = 64, so the first third of each window still carries the previous
  candidate. With noise the scan chose the second nearest candidate at +1,200 ps/nm (1,290 against
  1,120 ps/nm) with seven of eight seeds, which the test allows. At P = 64 the reset settle time
  (SETTLE, 1,024 cycles) takes 2^16 symbols against 2^14 in the acquisition plan, and the worst
  known-dispersion acquisition of the metro build keeps 25,664 symbols of margin (seeds 1 to 8).
  Target 1 at P = 64 has run only on the metro build and only before the frame-sync and sequencer
  changes for campus differential group delay.
  The carrier-phase unit now measures a window that follows the 64th of the offset count in the
  same beat against the offset before the move. At P = 64 that has run in `cpr_p64` and, on the final RTL, in
  the metro and campus parts of `make test-p64` and a few seeds of `target4_p64` and
  `target4_campus_p64`. `make lint` of all four builds passes with it (`.ci/run`), and `make elab-full` of
  `sbr_cpr` has not run with it.
- Timing pull-in at P = 64 misses the 2^14 symbols of the acquisition plan in 10 of the 1,440 runs
  of `make tr-pullin-sweep` (reference model at 7.3 dB, slowest 26,496 symbols at +200 ppm with a
  start half a symbol off). The lock bit now rises only when the phase drift is small and the
  unwrapped phase error has not been at its limit for 48 loop blocks, and the sweep has no loss of
  lock at P = 8 or 64. Two changes for faster pull-in were tried in the model and not kept: a rise
  after the first small error sum instead of the fourth (still 10 runs over 2^14) and a halved
  integral gain until lock (150 runs over 2^14).
  `tr_p64` (24 pull-ins) and `make test-tr-p64-long` (108, slowest 16,128) pass. At the top level
  `top_p64_loops_p200` (seed 31, +200 ppm, +2 GHz) locks timing after 19,008 symbols and fails on
  the 2^14-symbol limit of the loop test (listed), while every other check of that run passes with
  the limit raised. On the RTL before this release's timing changes it locked after 13,248.
  `top_p64_loops_m200` locks after 13,312 symbols and passes. At P = 8 only `top_model`, the two
  `top_model_chain` tests, `top_dgd_2p5`, five lines of `target4` and `top_campus_cd_p500` have run
  with the new rule (`doc/verification.rst`, Timing pull-in sweep), all passing with the same
  acquisition times as before it.
- Timing at 480 MHz at P = 64 is not known for campus `sbr_tr`, and `sbr_cdc` is timed by pass.
  `sbr_cdc` at P = 64 was not synthesized in one run, because its elaboration needs about 9 GB.
  Each pass was timed on its own and the unit top with the passes as timing models (411.3 ps,
  met). Six of its twiddle multiplier classes exceed the 320 ps slew limit by up to 69.0 ps
  before layout. The unit top had lost its bank swap and valid logic in synthesis at P = 64,
  because its phase counters were registers written only under reset, which `read_slang` reads
  as undefined. The RTL is corrected, and `cdc_p8`, `cdc_p16`, the bank proof, `top_model`
  and `top_model_chain_qpsk` pass with it at P = 8 and 16, and at P = 64 `top_p64_model_cdc` and
  the rest of the metro part of `make test-p64` pass with it. No `make elab-full` check of the
  unit has run with the correction, and the elaboration checks do not flag such a register.
  Campus `sbr_tr` at P = 64 is not timed as a unit: every class is synthesized, `sbr_tr_lag`
  with 5.8 GB, but OpenSTA on `sbr_tr_lag` was stopped after 43 minutes without its timing model,
  so `sbr_tr_ted` and the top are not timed. Alone, `sbr_tr_lag` fails its input budget by
  91.5 ps from `in_xq`, which the interpolator registers drive in the unit. Metro
  `sbr_tr` at P = 64 has not been timed again with the frequency condition of the lock indicator
  (its netlists were written, the timing was not run). `sbr_tr_det` and `sbr_tr_ted` of metro
  fail alone by 55.4 ps and 67.3 ps through their input budget from `in_yq` and pass inside
  `sbr_tr`.
- MON_NVAR and MON_SNR give the SNR at the decision point, not the channel Es/N0, so they read
  lower by the receiver's own noise (0.48 to 0.63 dB at DP-16QAM 20 dB).
- Campus with a clock-tone lag of 15 and 2.5 symbols of differential group delay locks timing on
  the determinant detector and gives its first frame within 2^18 symbols in all seven runs of
  `make test-campus` (164,400 to 198,408 symbols), since the campus equalizer starts from the
  inverse dispersion of CD_TARGET and a singularity rebuilds the Y filters with the dispersion kept.
  Over the seeds 21 to 48 at +-1,000 ps/nm (56 runs of the dispersion test) one run still misses
  the limit: at -1,000 ps/nm with seed 44 timing lock takes longer than TR_TO, the sequencer
  restarts from SETTLE, and after a singularity in FS the first frame comes after 314,992 symbols.
  In the closed loop of the models (`dv/model/run_closed_loop.sh sweep 21 44`) 47 of 48 runs
  reach TRACK by cycle 32,000, and the one that misses (-1,000 ps/nm, seed 24, TRACK at cycle
  32,850) also restarts after a TR time-out. The rebuilt Y output carries about -30 dB of ISI at
  +-1,000 ps/nm from the 31-tap truncation, and no test has a singularity in TRACK, where DD
  adapts on the rebuilt output. Details are in `doc/verification.rst` (Campus dispersion start
  and rebuild).
  The campus detector at P = 64 has been linted, elaborated and synthesized class by class
  (the timing of `sbr_tr_lag` did not finish). It has been simulated at the top level with the lag of +-1,000 ps/nm
  (`target4_campus_p64`, where timing locks in every run), but not with differential group delay.

- The false-slip rate at the DP-QPSK operating point is not zero: 6 slips in 4,800 frames
  (`make slips`). The run cannot tell a corrected slip of the phase estimate from a false
  declaration by the pilots.
- The control unit document leaves some timing open (when each interrupt bit is set, the scan
  condition of state CD, the send cycle of a commit, the end of the restart gap of a soft reset,
  FRAME.KNOWN, CMT_STATUS after completion). The readings of the model are listed in
  `doc/verification.rst` (Control unit model); four of them (step-timer saturation, a CD_TARGET
  write with WSTRB zero, the dropped frame increment when the grid returns, the campus gear rule)
  are reached by no test.

- The interpolator proof runs at P = 2 (blocks of 1 to 3 symbols), because it did not finish at
  P = 64 in ten minutes. Blocks of 63 to 65 symbols are checked by the concurrent assertions in
  `tr_p64` only. The demapper proofs of the level bits hold for gains below 4,096; the sign bits
  are proved for every gain.
- Layout covers `sbr_ctl`, `sbr_cdg`, one demapper lane, the timing-loop piece, one frame-sync lane,
  the singularity detector of the adaptation (`sbr_eqa_sing`), the cordic of the frequency estimator
  (`sbr_foe_angle`), one group lane of the compensator (`sbr_cdc_group`) and one group of the
  equalizer filter (`sbr_eq_group`), and the interpolator and mean removal of one front-end lane
  (`sbr_fe_interp_dc`). The `sbr_cpr_bps_metric` run stopped after global routing (422.2 ps setup
  and 36.2 ps hold slack with estimated parasitics), because the 10 GB slot for its detailed router
  was not free in time on the shared machine, so `syn/pnr/report.py` fails it and `make gate` has
  not run on it; its reset check and test pass on the RTL (`bash syn/pnr/gate.sh <piece> rtl`). The
  front-end lane counts 46,308 cells in the synthesis step of the flow, over the 40,000-cell limit,
  and its history with the interpolator 43,088, so the front-end piece is the interpolator with the
  mean removal and overrange counter of one lane (`sbr_fe_interp_dc`, 38,986), which leaves out the
  history and integer delay. The Gram-Schmidt stage (`sbr_fe_gs`) counts 56,122 and has not been
  laid out. The detailed routers of `sbr_cdc_group` and `sbr_eq_group` peaked at 7.1 GB and that of
  `sbr_fe_interp_dc` at 11.6 GB. `reset_dmap_lane` and `test_dmap_lane` have run on the RTL only,
  because the earlier netlist of that run is not kept. The fourth-power lanes and the accumulator of
  `sbr_foe_est` are written inline and cannot be laid out alone, so the frequency estimator's piece
  is its CORDIC. The `sbr_ctl` layout predates the masking of `cmt_valid`.

- One cover point is not reached in CI: a commit held over an outage of half the frame-number
  range (`cover_commit_outage_late`). It is reached by `top_commit_long_outage` under `make outage`,
  which passed once in full (6,383 s) on this release's RTL before the last change of the commit
  output, and in CI `top_commit_outage_jump` reaches the same late apply with a 16-frame outage.

- The 1,752 s of `.ci/run` on this release keep little margin on the half hour aimed at. The
  tests and the lint of the P = 64 builds take about 20 minutes each side by side, and the mutants
  run after them.

- The coarse frequency estimator returns about +2.13 GHz on all-zero input. The sequencer starts it
  only after data flows.
