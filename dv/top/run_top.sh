#!/usr/bin/env bash
# Build the top-level harness once, then run the channel self-checks and the top-level tests.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
P=${P:-8}
variant=${VARIANT:-metro}
flist=rtl/sbr_${variant}_p${P}.f
build=${BUILD_DIR:-$root/build}/dv/top_${variant}_p${P}
mkdir -p "$build/channel"
cxx="g++ -std=c++17 -O2 -Wall -Wextra -Idv/top"

# test lists: name, then the harness options
cases() {
  grep -hEv '^[[:space:]]*(#|$)' "$@"
}
for list in tests/cases/top.txt tests/cases/accuracy.txt tests/cases/units.txt; do
  [ -f "$list" ] || { echo "FAIL top_lists (no $list)"; exit 1; }
done
model_units="fe tr eq eqa foe cpr fs dmap"
[ "$variant" = metro ] && model_units="fe cdc cdg tr eq eqa foe cpr fs dmap"

# channel self-checks
channel_src="dv/top/channel/channel.cpp dv/top/channel/frame.cpp dv/top/channel/fft.cpp"
checks=$(ls dv/top/channel/check/check_*.cpp | xargs -n1 basename | sed 's/\.cpp$//')

# a caller that built the harness already passes the build status in HARNESS_STATUS
# With COVERAGE_DIR set the harness is instrumented. Only the units of dv/coverage/top_units.txt,
# which have no testbench of their own, are instrumented unless COVERAGE_TOP=1.
coverage_build=""
if [ -n "${COVERAGE_DIR:-}" ]; then
  coverage_build="--coverage-line --coverage-user"
  if [ "${COVERAGE_TOP:-0}" != 1 ]; then
    {
      echo '`verilator_config'
      for d in rtl/*/; do
        unit=$(basename "$d")
        grep -qx "$unit" dv/coverage/top_units.txt || echo "coverage_off -file \"*rtl/$unit/*\""
      done
    } >"$build/coverage_units.vlt"
    coverage_build="$coverage_build $build/coverage_units.vlt"
  fi
fi
if [ -n "${HARNESS_STATUS:-}" ]; then
  harness_ok=$HARNESS_STATUS
else
  [ "${1:-}" = --one ] && checks=""
  (
    for f in $channel_src; do
      $cxx -c -o "$build/channel/$(basename "$f" .cpp).o" "$f" || exit 1
    done
    for c in $checks; do
      $cxx -o "$build/channel/$c" "dv/top/channel/check/$c.cpp" "$build"/channel/{channel,frame,fft}.o
    done
    $cxx -o "$build/channel/chgen" dv/top/channel/chgen.cpp "$build"/channel/{channel,frame,fft}.o
  ) >"$build/channel/build.log" 2>&1 &

  # harness
  variant_num=0
  [ "$variant" = campus ] && variant_num=1
  checkers=$(ls dv/checkers/*.sv 2>/dev/null)
  # unit directories as libraries, so that submodules missing from a file list are still found
  libs=$(for d in rtl/*/; do printf -- '-y %s ' "${d%/}"; done)
  # objects whose dependency files still name the former dv/top/model sources are rebuilt
  grep -l 'dv/top/model/' "$build"/obj/*.d 2>/dev/null | sed 's/\.d$//' | while read -r stale; do rm -f "$stale.d" "$stale.o"; done
  # verilate and compile in two steps, so that verilator's memory (7.6 GB at P = 64) is released
  # before the compiler jobs start
  {
  verilator --cc --exe --assert --x-assign unique --x-initial unique $coverage_build \
    -Wno-fatal -Wno-lint -Wno-style -O2 --public-depth 1 \
    -f "$flist" $libs $checkers --top-module sbr_top -Mdir "$build/obj" -o sbr_tb \
    -CFLAGS "-std=c++17 -DSBR_P=$P -DSBR_VARIANT=$variant_num -I$root/dv/top -I$root/dv/model" \
    dv/top/tb_top.cpp dv/top/bench.cpp dv/top/llr_sink.cpp dv/top/ber.cpp dv/top/model_check.cpp \
    dv/top/test_dgd.cpp dv/top/tests_control.cpp dv/top/accounting.cpp dv/top/tests_accuracy.cpp dv/top/tests_campus.cpp \
    dv/top/tests_corner.cpp dv/top/tests_loops.cpp dv/top/tests_units.cpp dv/top/tests_monitors.cpp \
    dv/model/*.cpp $channel_src &&
    make -C "$build/obj" -f Vsbr_top.mk -j 2 OPT_FAST="${OPT_FAST:--O1}" OPT_SLOW=-O0 OPT_GLOBAL=-O1 sbr_tb
  } >"$build/build.log" 2>&1
  harness_ok=$?
  wait
fi
# long runs (make target1 to target4) build here and run their own tests
[ "${1:-}" = --build-only ] && exit $harness_ok

# one test of any list by name, for the mutants
if [ "${1:-}" = --one ]; then
  name=$2
  [ $harness_ok -eq 0 ] || { echo "FAIL $name (harness build, see $build/build.log)"; exit 1; }
  line=$(grep -hE "^$name( |$)" tests/cases/*.txt | head -1)
  [ -n "$line" ] || { echo "FAIL $name (in no list of tests/cases)"; exit 1; }
  extra=""
  grep -qE "^$name( |$)" tests/cases/accuracy.txt && extra=+esn0=12
  seed=$(printf '%s\n' $line | sed -n 's/^+seed=//p')
  # shellcheck disable=SC2086
  timeout "${TEST_TIMEOUT:-2400}" "$build/obj/sbr_tb" +verilator+rand+reset+2 +verilator+seed+"${seed:-1}" $extra \
    ${line#"$name"} +name="$name" </dev/null >"$build/$name.log" 2>&1
  result=$(grep -E "^(PASS|FAIL) $name( |$)" "$build/$name.log" | tail -1)
  echo "${result:-FAIL $name (no result, see $build/$name.log)}"
  [ "${result%% *}" = PASS ]
  exit
fi

for c in $checks; do
  name=${c#check_}
  if [ ! -x "$build/channel/$c" ]; then
    echo "FAIL channel_$name (build, see $build/channel/build.log)"
  else
    "$build/channel/$c" 2>"$build/channel/$c.log" | grep -E '^(PASS|FAIL) ' ||
      echo "FAIL channel_$name (no result line)"
  fi
done

# results of the basic group; the smoke pair, the model units and the chain pair give folded lines
folded="top_smoke $(printf 'top_model_%s ' $model_units)top_model_chain"
plain=$(cases tests/cases/top.txt | awk '$1 !~ /^top_(smoke_[ab]|model|model_chain_qpsk|model_chain_16qam)$/ { print $1 }')
if [ $harness_ok -ne 0 ]; then
  for t in $folded $plain; do echo "FAIL $t (harness build, see $build/build.log)"; done
  cases tests/cases/accuracy.txt tests/cases/units.txt | while read -r t _; do
    echo "FAIL $t (harness build, see $build/build.log)"
  done
  exit 1
fi

run() {
  local name=$1
  shift
  timeout 2400 "$build/obj/sbr_tb" +verilator+rand+reset+2 "$@" +name="$name" \
    ${COVERAGE_DIR:++verilator+coverage+file+$COVERAGE_DIR/$name} </dev/null >"$build/$name.log" 2>&1
}

# basic group, one process per test, at most BASIC_JOBS at once
while read -r name options; do
  while [ "$(jobs -rp | wc -l)" -ge "${BASIC_JOBS:-9}" ]; do wait -n; done
  # shellcheck disable=SC2086
  run "$name" $options &
done < <(cases tests/cases/top.txt)
wait

result() {
  grep -E "^(PASS|FAIL) $1( |$)" "$build/$1.log" | tail -1
}

smoke_a=$(result top_smoke_a)
smoke_b=$(result top_smoke_b)
# the first 1000-cycle window in which the two runs differ, for control outputs and for all outputs
first_diff() {
  paste -d' ' <(grep '^INFO cycle .* control' "$build/top_smoke_a.log") \
    <(grep '^INFO cycle .* control' "$build/top_smoke_b.log") |
    awk -v f="$1" '$f != $(f + 7) { print $3; exit }'
}
control_diff=$(first_diff 5)
data_diff=$(first_diff 7)
if [ -z "$smoke_a" ]; then
  echo "FAIL top_smoke (no result, see $build/top_smoke_a.log)"
elif [ "${smoke_a%% *}" != PASS ]; then
  echo "${smoke_a/top_smoke_a/top_smoke}"
elif [ -z "$smoke_b" ] || [ "${smoke_b%% *}" != PASS ]; then
  echo "FAIL top_smoke (second initial state: ${smoke_b:-no result})"
elif [ -n "$control_diff" ]; then
  echo "FAIL top_smoke (control outputs depend on the random initial state, by cycle $control_diff)"
elif [ -n "$data_diff" ]; then
  # the first unit-boundary bus, in stream order, whose contents differ between the two runs
  bus=$(paste -d' ' <(grep '^INFO bus' "$build/top_smoke_a.log") <(grep '^INFO bus' "$build/top_smoke_b.log") |
    awk '$4 != $13 { print $3 " (valid from cycle " $9 ")"; exit }')
  echo "FAIL top_smoke (LLR or read data depend on the random initial state by cycle $data_diff, first bus ${bus:-none})"
else
  echo "PASS top_smoke"
fi
for unit in $model_units; do
  line=$(grep -E "^(PASS|FAIL) top_model_$unit( |$)" "$build/top_model.log" | tail -1)
  echo "${line:-FAIL top_model_$unit (no result, see $build/top_model.log)}"
done
chain=""
for m in qpsk 16qam; do
  line=$(result top_model_chain_$m)
  case $line in
    PASS*) ;;
    FAIL*) chain="$chain${chain:+; }$m: ${line#FAIL top_model_chain_$m }" ;;
    *) chain="$chain${chain:+; }$m: no result, see $build/top_model_chain_$m.log" ;;
  esac
done
if [ -z "$chain" ]; then echo "PASS top_model_chain"; else echo "FAIL top_model_chain ($chain)"; fi
for t in $plain; do
  line=$(result $t)
  echo "${line:-FAIL $t (no result, see $build/$t.log)}"
done

# impairment and corner tests from their list, at most TOP_JOBS at once
accuracy_tests=""
while read -r name options; do
  # dispersion beyond the campus range needs the compensator
  [ "$variant" = campus ] && case $name in top_imp_cd_[pm]*) continue ;; esac
  accuracy_tests="$accuracy_tests $name"
  while [ "$(jobs -rp | wc -l)" -ge "${TOP_JOBS:-4}" ]; do wait -n; done
  # shellcheck disable=SC2086
  run "$name" +esn0=12 $options &
done < <(cases tests/cases/accuracy.txt)

# the unit cases, at most TOP_JOBS at once; the metro units are left out of campus
while read -r name options; do
  [ "$variant" = campus ] && case $name in top_cdg_*) continue ;; esac
  # 4 symbols of skew lie within the campus shift reach of 7, so campus runs its own case
  [ "$variant" = campus ] && [ "$name" = top_fs_skew_large ] && continue
  accuracy_tests="$accuracy_tests $name"
  while [ "$(jobs -rp | wc -l)" -ge "${TOP_JOBS:-4}" ]; do wait -n; done
  # shellcheck disable=SC2086
  run "$name" $options &
done < <(cases tests/cases/units.txt)
wait
for t in $accuracy_tests; do
  line=$(result "$t")
  echo "${line:-FAIL $t (no result, see $build/$t.log)}"
done
