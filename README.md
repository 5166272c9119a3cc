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
- 2x2 T/2-spaced butterfly equalizer (15 taps metro, 31 campus) with block CMA and decision-directed
  adaptation (RDE selectable), a matched-filter start, an acquisition and a tracking step (two
  shifts faster for DP-16QAM), gain correction of the decision-directed error, rollback,
  singularity recovery and a tap shift that aligns the two polarizations.
- Fourth-power coarse frequency estimate with fine tracking, two-stage blind phase search with unwrap
  and pilot-aided slip correction, training-based frame sync with frame-number read, and a max-log
  demapper with noise-variance scaling.
- Control: AXI4-Lite registers, frame-scheduled commits of modulation, tap count and step sizes,
  an acquisition sequencer, monitors, the ambiguity state of the link (FS_STATUS), a datapath soft
  reset and interrupts. In campus the dispersion step and scan fields read zero and ignore writes,
  and CD_TARGET sets the lag of the timing clock-tone detector.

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
| `make elab` | Yosys reads the P = 8 builds flat, side by side, and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make mutants` | Runs the 30 mutants of `dv/mutants/mutants.tsv` against their tests, a unit test or, for the six units without a testbench, a top-level test on a mutated copy of the harness. `COVERAGE=1` builds them with the coverage instrumentation of the tests, as CI does, to reuse their compiled objects |
| `make control`, `make target3`, `make target4`, `make sweep` | One group of control tests each: resets, commits, monitors against their stated accuracy, interrupts, divergence and valid drops; reconfiguration under traffic (target 3); acquisition and relock (target 4, with two P = 64 groups, `target4_p64` and `target4_campus_p64`, that need P = 64 harness builds and stay outside CI); dispersion swept over the full range under traffic |
| `make slips` | False slips of DP-QPSK at 7.3 dB over 4,800 frames with a 95 % bound (outside CI, about 7 minutes) |
| `make monitor-tolerance` | The float64 derivation of the monitor tolerances of the control document |
| `make test-tr-p64-long` | `tr_p64` with 108 pull-in resets (outside CI, about 12 minutes) |
| `make outage` | A commit held over a 32,800-frame outage at the top level and applied late on relock (outside CI, about two hours of processor time) |
| `make target1`, `make target2` | Targets 1 and 2 over 2^20 symbols per point at five Es/N0 points, with the float receiver on the same channel records; `VARIANT=campus make target1` for campus (outside CI, about 20 minutes each) |
| `make test-campus` | The top-level tests on the campus build (outside CI, about 15 minutes) |
| `make test-p64` | Model, error-rate and loop tests on the metro and campus builds at P = 64 (outside CI: about 45 minutes of builds and over an hour of runs) |
| `make elab-full` | The elaboration check on all four shipped builds, the P = 64 ones unit by unit with the top checked against black-box units (outside CI) |
| `make synth` | Bottom-up synthesis and OpenSTA timing of the P = 64 builds, unit by unit (hours; outside CI) |
| `make pnr`, `make gate` | The stock OpenROAD flow on one unit at P = 8 (`SBR_UNIT`, `sbr_ctl` by default; `SBR_TOP` and `SBR_PARAMS` pick one module of the unit), then the reset and unit test of the routed netlist in Icarus (outside CI, 1.5 to 2 hours) |

`.ci/run` runs `make lint`, `make elab` and `make formal` beside `make test` with coverage, then
the coverage report and `make mutants`. The lint of the metro P = 64 build takes about 7.5 GB, so
`make elab` waits for it and then runs beside the lint of the campus P = 64 build. Measured on its
own on a shared machine at a load average near 10, that part (`make lint BUILDS=campus_p64` and
`make elab`) took 200 s side by side against 395 s one after the other. With `COVERAGE=1`, six
mutants of `sbr_ctl` took 95 s against 126 s (`bash dv/mutants/run_mutants.sh`, `JOBS=2`).
The whole of `.ci/run` was not timed after these changes. The other targets stay outside CI
because of their run time.

The run lists of the top-level groups are in `tests/cases/`, one file per group with one test per
line (the name, then the harness options). A test is added by adding its line to the list.

## Measured results

All figures are from the P = 8 metro build in simulation unless a row says otherwise.

| Check | Result | Measured by |
| --- | --- | --- |
| Unit tests (26 under `dv/unit`, bit-exact against models in the testbenches) | all pass except `tr_p64` (timing pull-in at P = 64, listed below) | `make test` |
| Channel model self-checks | all pass | `make test` (`dv/top/run_top.sh`) |
| Top-level unit-boundary comparison against the reference model | all ten units match bit-exactly on a DP-QPSK run to tracking | `make test` (`top_model_*`) |
| Every LLR beat against the closed-loop reference model | equal for four frames of DP-QPSK and of DP-16QAM | `make test` (`top_model_chain`) |
| Reference model self-checks (closed loop at P = 8 to 64, metro and campus) | all pass | `make test` (`dv/model/run_model_tests.sh`) |
| Register map, resets, commits, monitors and interrupts through the AXI4-Lite port | every interrupt source raised by a real event, seen on `irq` and cleared by a write of one; monitors against the channel's offset, sampling offset and dispersion of both signs | `make test` (`make control`) |
| Each impairment alone (dispersion 0, +-2,500, +-5,000 ps/nm, 200 kHz, +-2 GHz, +-200 ppm, 50 krad/s), offsets at and past +-2.5 GHz, all 16 swap, conjugation and quadrant transforms of the link (read back from FS_STATUS) | all pass | `make test` (`top_imp_*`, `top_foe_*`, `top_ambiguity_*`) |
| Polarization singularity during CMA (one source on both inputs), cycle slips on and just before a pilot, single turned pilots in DP-QPSK | detected, counted, raised, corrected once each; turned pilots not corrected; every LLR equal to the model | `make test` (`top_sing_shared`, `top_slip`) |
| Differential group delay of 0.5, 1.23, 2.5 and 3 symbols | timing locked (on the determinant detector at 0.5 and 2.5 symbols), skew found, tap shift, frames in sequence, every LLR equal to the model | `make test` (`top_dgd_0p5`, `top_dgd`, `top_dgd_2p5`, `top_dgd_3`) |
| Forced divergence, random `adc_valid` drops in tracking and from reset through acquisition, a P + 1 symbol block at a bank swap | rollback and restart as specified; acquisition within 2^18 symbols with 1 % drops, symbols conserved and LLRs equal to the model; four coincidences confirmed by a probe with no mixed block | `make test` (`top_divergence*`, `top_adc_drops*`, `top_long_cycle_swap*`) |
| Target 1, DP-QPSK, 2^20 symbols per point | 0.164 dB from theory (target 0.2 dB), 0.025 dB from the float receiver (target 0.1 dB) | `make target1` |
| Target 1, DP-16QAM, 2^20 symbols per point | 0.245 dB from theory (target 0.2 dB, missed), 0.068 dB from the float receiver (target 0.1 dB) | `make target1` |
| Target 1, campus | DP-QPSK 0.175 dB from theory and 0.052 dB from the float receiver (met); DP-16QAM 0.280 dB and 0.114 dB (missed) | `VARIANT=campus make target1` |
| Target 2, DP-16QAM with all impairments, 2^20 symbols per point | 0.308 dB from the float receiver's AWGN result (target 0.5 dB) | `make target2` |
| Target 3, reconfiguration under traffic | 21 modulation switches, tap-count and step-size commits, 20 dispersion changes of 400 ps/nm in 50 ps/nm steps: no lost, repeated or shifted symbol, no slip; the same for campus switches and tap-count and step commits | `make target3`, `make test` (`top_campus_mod_switch`, `top_campus_taps_step`) |
| Dispersion swept from -5,000 to +5,000 ps/nm and back under traffic, channel following each step | 200 steps each way, one swap per step, grid held, no error or slip | `make sweep` |
| Target 4, acquisition from reset at 0, +-2,500 and +-5,000 ps/nm (DP-QPSK and DP-16QAM) and with the blind scan at three dispersions, and relock | worst 179,056 symbols with known dispersion (limit 2^18), 1,273,920 with the scan (limit 2^21) | `make target4` |
| Campus dispersion 0, +-500 and +-1,000 ps/nm | first frame after 138,648 to 182,872 symbols (limit 2^18), every LLR beat equal to the model | `make test` (`top_campus_cd_p500`, `top_campus_cd_p1000`), `make test-campus` |
| Top level at P = 64, metro and campus | metro with this release's RTL: 37 passed and 3 known failures (`make test-p64` metro part), ten units and the LLR chain equal to the model at 0 and +-200 ppm, DP-QPSK +-200 ppm runs pass, DP-QPSK at 7.33 dB 0.207 dB from theory (listed), timing, adaptation and carrier-phase loops held for 2^19 symbols at +-200 ppm with 2 GHz and 200 kHz, acquisition misses with two of four seeds (listed). Campus at P = 64 was last run before this release's changes | `make test-p64` |
| Latency, ADC to LLR port | metro 219 to 220 cycles (limit 217 to 222), campus 113 to 114 cycles (limit 110 to 115) | `make test` (`top_latency`, `top_campus_latency`) |
| Line and branch coverage of the P = 8 unit tests, and the cover points of the test plan | every unit at 95.1 % of lines or more and 94.9 % of branches or more (goal 90 %); 24 of 25 cover points hit, the last listed below | `.ci/run` (`COVERAGE=1 make test`, `make coverage-report`); `make coverage` adds the top-level tests |
| Formal proofs (abc pdr, unbounded) | elastic buffer conserves symbols in order with bounded fill and delay; register port answers every request once; one commit in flight, each applied once | `make formal` |
| Mutants, 30 one-line faults over all eleven units | 24 killed by their unit tests, 5 proved equivalent (`dv/mutants/equivalent.tsv`), 1 waived (`dv/mutants/waivers.tsv`) | `make mutants`, `make mutant-proofs` |
| Lint, four shipped builds | clean, waivers with reasons in `syn/lint_waivers.vlt` | `make lint` |
| Elaboration, metro and campus at P = 8 | no latch, loop, undriven or multiply driven net | `make elab` |
| Elaboration at P = 64 | campus whole build clean (17 minutes, 13.5 GB); metro top with black-box units clean (318 s, 6.1 GB), its units not yet run | `make elab-full` |
| Layout at P = 8, slow and fast corners | `sbr_cdg`: 7,952 cells, setup slack 505.8 ps, hold 15.4 ps, reset check and unit test pass on the routed netlist. `sbr_ctl`: 9,635 cells, setup 688.5 ps, hold 18.9 ps, reset and register-port check pass. One demapper lane (`sbr_dmap_lane`, a datapath piece): 11,693 cells, setup 194.3 ps, hold 24.0 ps, no gate-level check. All with every net routed and no routing or antenna violation | `make pnr`, `make gate` (`doc/implementation.rst`) |
| Synthesis and timing at 480 MHz, slow corner | met at P = 64 by `sbr_eq` (metro), `sbr_dmap`, `sbr_ctl`, `sbr_foe`, `sbr_cdg`, `sbr_tr` (before its determinant detector and campus tone; with them it meets at P = 8), `sbr_fs` (metro) and `sbr_fe`; every unit at P = 8 except `sbr_cpr`, which has not been timed (see known issues) | `make synth` (`doc/implementation.rst`) |
| CI on a clean clone | 185 passed, 0 failed, 2 known failures (`tr_p64`, `top_awgn_16qam`); lint, elaboration, proofs and mutants clean; coverage report passes with its one unreached cover point listed; 1,673 s with the compiler cache of earlier runs while a P = 64 harness run and a synthesis ran beside it | `.ci/run` |

## Known issues

Each line is a missed target, a failing test that stays in the suite, or a feature not built yet.
Failing tests listed in `dv/tests/known_failures.txt` are reported by `make test` as known failures.

- Target 1 misses on DP-16QAM: 0.245 dB from theory against 0.2 dB (`make target1`); the float
  receiver itself is 0.18 dB from theory. The 16QAM tracking step that brought target 2 inside its
  limit costs about 0.01 dB here (0.233 dB before). `top_awgn_16qam` (16 frames) measures 0.32 dB
  and fails, as does `top_p64_awgn_16qam` (0.25 dB). Campus DP-16QAM misses too (0.280 dB,
  `VARIANT=campus make target1`), and the 16-frame campus runs `top_campus_awgn_qpsk` (0.27 dB)
  and `top_campus_awgn_16qam` (0.48 dB) fail.
- Acquisition at P = 64 misses the 2^18 symbols of target 4 with DP-QPSK at 7.33 dB in two of
  four seeds (284,288 symbols with seed 3 in `top_p64_acquisition`, 271,040 with seed 7). The
  error power of the adaptation varies enough between its 128-block periods there to hold the
  convergence flag for ten or eleven periods. The other metro runs acquire within 225,536 to
  236,096 symbols. The campus figure of 491,776 symbols
  (`top_campus_p64_acquisition`) was measured before the error-power period became a fixed number
  of symbols.
- The campus determinant takes its power parts from the lagged campus products and its cross parts
  from unlagged samples, so it is matched to dispersion only at lag 0. No top-level run combines a
  campus lag above 0 with a channel that switches timing to the determinant, so the lagged parts
  are checked against the model only by the model's own self-check and the unit test.
- `top_p64_awgn_qpsk` measures 0.207 dB over 8 frames at P = 64 (limit 0.2 dB, seed 3), where the
  same seed gave 0.187 dB with the RTL before the determinant detector, the campus clock tone and
  the shorter slip-detector chain. Which change moved it has not been found.
- Timing recovery pull-in at P = 64 exceeds 2^14 symbols in about 2 % of runs (`tr_p64`), because
  the 17-cycle loop delay leaves no room for wider acquisition gains.
- Timing at P = 64 is not complete. `make synth` has not run `sbr_cdc`, `sbr_eqa`, campus `sbr_fs`
  and campus `sbr_eq` at P = 64. The error-power stage of `sbr_eqa` now adds 32 squares in one
  cycle at P = 64, a path that has not been timed. `sbr_cpr` synthesized at
  P = 64 before the last change of its slip class (7.6 million cells, 43 minutes) but has not been
  timed. On its own the slip class now fails by 142.5 ps with port budgets (846.1 ps register to
  register), and its slack in the unit is not known. `sbr_tr` with its determinant detector and
  campus clock tone is timed at P = 8 only (256.2 ps metro, 243.2 ps campus).
- One cover point is not reached in CI: a commit held over an outage of half the frame-number
  range at the top level (`cover_commit_outage_late`). `top_commit_outage_jump` in `make test`
  reaches the same late apply with a 16-frame outage and a jump of the transmitter's frame
  numbers, and the real 32,800-frame outage (`top_commit_long_outage`, `make outage`, about two
  hours) has not been run in full.
- The SNR monitor has no stated tolerance, so it is logged against the channel (15.81 dB for a
  16 dB channel) and not checked.
- Divergence is detected from the error power only. A tap-energy test was built and removed again,
  because with one source on both inputs it rolled back every period and starved the singularity
  detector.
- `.ci/run` took 28 minutes with a warm compiler cache on a busy machine (and 36 minutes with an
  empty cache in an earlier release), near or over the half hour that CI with coverage, proofs
  and mutants aims at, and far over the ten minutes aimed at for lint, test and elaboration. The
  lint of the metro P = 64 build followed by the rest of lint is the longest chain.
- The coarse frequency estimator returns about +2.13 GHz on all-zero input. The sequencer starts it
  only after data flows.
- The only datapath piece laid out is one demapper lane. No gate-level check runs on it, because it
  has no reset and no testbench of its own. The unit testbench of `sbr_ctl` reads internal
  signals, so only the reset and register-port check runs on its routed netlist.
