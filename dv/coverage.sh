#!/usr/bin/env bash
# =============================================================================
# coverage.sh
# Line, branch and cover-point coverage under Verilator
# =============================================================================

set -u
root=$(cd "$(dirname "$0")/.." && pwd)
top_list=$root/${1:-build/sim/top.f}
seed=${SEED:-1}
sim_makefile=$(cocotb-config --makefiles)/Makefile.sim
export VMT_XINGS=${VMT_XINGS:-2000}
export CAL_XINGS=${CAL_XINGS:-3000}
export BUILD_ARGS=-j${JOBS:-8}
build=${BUILD:-build}
[[ $build == /* ]] || build=$root/$build

# Modules named in split_tests run case by case, and the cases in left_out
# are not run at all.
split_tests=""
left_out=""

# block: muon processor by default, BLOCK=cal for the calorimeter trigger and
# BLOCK=pix for the pixel readout
rtl_dir=$root/rtl/
checkers=""
opt_args=()
if [[ ${BLOCK:-muon} == cal ]]; then
  out=$build/cal/coverage
  tb_path=$root/dv/cal/model:$root/dv/cal/tb
  top=vmt_cal_top
  test_dir=$root/dv/cal/tb
  test_glob='test_cal_*.py'
  known=$root/dv/cal/known_issues.txt
  unit_dir=$root/dv/cal/unit
  unit_prefix=vmt_cal_
  units=$(cd "$unit_dir" 2>/dev/null && ls)
  checkers="$root/dv/checkers/vmt_cal_*.sv"
  # The top's input logic becomes one C++ function of about 18,000 lines,
  # which takes the compiler a quarter of an hour unless it is split.
  split_args=" --output-split-cfuncs 2000"
  # Verilator also starts the clock input at random, so a clock that starts
  # low turns the first write of the testbench into a rising edge at time 0.
  # The checkers hold off until they have seen a reset, so the random state
  # of that edge is never checked.
  start_state=2
  # cover properties of the bound checkers
  export COMPILE_ARGS=--coverage-user
  # The runs of the targets, the random run and the depth run reach no line,
  # branch or cover point that the other runs miss, so coverage leaves them
  # out. They still run in make cal-test.
  split_tests="test_cal_targets test_cal_recovery test_cal_random test_cal_depth"
  left_out="test_targets_l64 test_targets_l200 test_target_recovery test_random_l200 test_depth"
elif [[ ${BLOCK:-muon} == pix ]]; then
  out=$build/pix/coverage
  tb_path=$root/dv/pix/model:$root/dv/pix/tb
  top=vmt_pix_top
  test_dir=$root/dv/pix/tb
  test_glob='test_pix_*.py'
  known=$root/dv/pix/known_issues.txt
  unit_dir=$root/dv/pix/unit
  unit_prefix=vmt_pix_
  units=$(cd "$unit_dir" 2>/dev/null && ls)
  checkers="$root/dv/checkers/vmt_pix_*.sv"
  # the shared reset synchronizer and RAM wrapper are counted with the processor
  rtl_dir=$root/rtl/pix/
  # The logic of every region and of its bound checker is written out once
  # for each of the 1,024 instances, which inlined into the cores comes to
  # some 300 MB of C++ and hours of compiling. The regions stay modules, the
  # region checker stays out of this build, and the C++ is compiled without
  # optimization, which the short runs do not notice. The region checker's
  # assertions run in every simulation of make pix-test and in the core
  # bench here.
  split_args=" -fno-inline"
  opt_args=(OPT_FAST=-O0 OPT_SLOW=-O0)
  # The counter assertions of the register file checker take $past inside a
  # generate loop, which Verilator 5.052 evaluates wrongly, so that checker
  # stays out of this build too. It runs in every simulation of make pix-test.
  skip_sources=$'dv/checkers/vmt_pix_region_chk.sv\ndv/checkers/vmt_pix_regs_chk.sv'
  start_state=2
  export COMPILE_ARGS=--coverage-user
  # The four target runs and the four longest directed cases reach no line,
  # branch or cover point that the other runs miss, so coverage leaves them
  # out. They still run in make pix-test. PIX_LEFT_OUT= runs them all.
  split_tests="test_pix_targets test_pix_review test_pix_modes test_pix_strobe"
  left_out=${PIX_LEFT_OUT-test_target_l16 test_target_l500 test_target_loss_l500 \
    test_target_backlog test_pr4_triggers_after_reset test_pr5_two_cores_one_column \
    test_mask_window test_strobe_early_and_late}
else
  out=$build/coverage
  tb_path=$root/dv/model:$root/dv/tb:$root/dv/unit
  top=vmt_top
  test_dir=$root/dv/tb
  test_glob='test_top_*.py'
  known=$root/dv/known_issues.txt
  units=""
  # every checker of the block, as the Makefile's CHECKERS
  checkers=$(ls "$root"/dv/checkers/vmt_*.sv | grep -v -e '/vmt_cal_' -e '/vmt_pix_')
  split_args=""
  start_state=2
  export COMPILE_ARGS=--coverage-user
  # The runs of random or target traffic reach no line, branch or cover point
  # that the directed runs miss, so they are left out here. They still run in
  # make test.
  split_tests="test_top_targets test_top_recovery test_top_review test_top_random"
  left_out="test_target1_latency_80 test_target1_latency_200 test_target2_no_timeout \
    test_target3_flag_mismatch_and_recovery test_target3_full_skew test_random_l80 \
    test_random_l200 test_jitter_never_sync"
fi

# -----------------------------------------------------------------------------
# cocotb on Verilator: run dir, file list, top, test module, python path, goal
# -----------------------------------------------------------------------------
# The signal name near is renamed for C++ once it is public, so the
# SYMRSVDWORD warning is waived. The makefile ignores the simulator's exit
# code, so the suffix keeps it in sim.rc as make test does.
keep_build=()
cocotb_verilator() {
  # Under make -j each run holds a token of make's jobserver, and the
  # Verilator build inside draws on the same jobserver instead of its own -j.
  # The script itself only waits, so the first run from the main shell lends
  # the script's job slot to the jobserver as one more token, and the script
  # takes it back on exit. Otherwise two scripts under -j2 would hold both
  # slots while their runs wait for tokens. The fifo is opened for each read
  # or write alone, so that a wait ends if make has gone.
  local jobserver token=''
  local -a build_args=()
  jobserver=$(sed -n 's/.*--jobserver-auth=fifo:\([^ ]*\).*/\1/p' <<< "${MAKEFLAGS:-}")
  if [[ -n $jobserver ]]; then
    if [[ $BASHPID == "$$" && -z ${lent_fifo:-} ]]; then
      lent_fifo=$jobserver
      printf + > "$lent_fifo"
      trap '[[ -p $lent_fifo ]] && read -r -N 1 _ < "$lent_fifo"' EXIT
    fi
    read -r -N 1 token < "$jobserver" || return 1
    build_args=(BUILD_ARGS=)
  fi

  mkdir -p "$1"
  local begin=$SECONDS
  PYTHONPATH=$5 make -s "${keep_build[@]}" "${build_args[@]}" "${opt_args[@]}" -C "$1" -f "$sim_makefile" "$6" \
    SIM=verilator TOPLEVEL_LANG=verilog SIM_BUILD="$out/obj/$3" \
    COCOTB_TOPLEVEL="$3" COCOTB_TEST_MODULES="$4" COCOTB_RANDOM_SEED="$seed" \
    COCOTB_HDL_TIMEUNIT=1ns COCOTB_HDL_TIMEPRECISION=1ps \
    VERILOG_SOURCES="$(sed "s|^|$root/|" "$2" | tr '\n' ' ')" \
    EXTRA_ARGS="--coverage-line --assert --x-assign unique --x-initial unique -Wno-SYMRSVDWORD$split_args" \
    COCOTB_PLUSARGS="+verilator+rand+reset+$start_state +verilator+seed+$seed" \
    SIM_CMD_SUFFIX='; echo $$? > sim.rc' > "$1/sim.log" 2>&1
  local status=$?
  echo $(( SECONDS - begin )) > "$1/sim.seconds"

  if [[ -n $jobserver && -p $jobserver ]]; then
    printf '%s' "$token" > "$jobserver"
  fi
  return $status
}

rm -rf "$out/obj" "$out/unit" "$out/top" "$out/annotated"
mkdir -p "$out/obj"
if [[ -n ${skip_sources:-} ]]; then
  grep -v -x -F "$skip_sources" "$top_list" > "$out/top.f"
  top_list=$out/top.f
fi
start=$(date +%s)

# -----------------------------------------------------------------------------
# Unit benches and the top build
# -----------------------------------------------------------------------------
if [[ $top == vmt_top ]]; then
  cocotb_verilator "$out/unit/ident" dv/unit/ident/files.f vmt_ident test_ident \
    "$root/dv/unit/ident:$tb_path" sim &
  cocotb_verilator "$out/unit/track" dv/unit/track/files.f vmt_track_pool test_track_pool \
    "$root/dv/unit/track:$tb_path" sim &
  cocotb_verilator "$out/unit/gather" dv/unit/gather/files.f vmt_gather test_gather \
    "$root/dv/unit/gather:$tb_path" sim &
  unit_results="unit/ident/results.xml unit/track/results.xml unit/gather/results.xml"
else
  unit_results=""
  for unit in $units; do
    # A bench's parameter overrides go to Verilator apart from its sources.
    list=$unit_dir/$unit/files.f
    mkdir -p "$out/unit/$unit"
    grep -v '^-G' "$list" > "$out/unit/$unit/files.f"
    COMPILE_ARGS="$COMPILE_ARGS $(grep '^-G' "$list" | tr '\n' ' ')" \
      cocotb_verilator "$out/unit/$unit" "$out/unit/$unit/files.f" "$unit_prefix$unit" "test_$unit" \
      "$unit_dir/$unit:$tb_path" sim &
    unit_results="$unit_results unit/$unit/results.xml"
  done
fi
cocotb_verilator "$out/obj/build_top" "$top_list" $top none "$tb_path" "$out/obj/$top/Vtop" \
  || { echo "coverage: $top build failed, see $out/obj/build_top/sim.log"; wait; exit 1; }

# -----------------------------------------------------------------------------
# Top-level modules on the shared model
# -----------------------------------------------------------------------------
# A source saved during the run would make every top-level run verilate the
# shared build again at once, into the same folder, so the runs take the top
# build as it is.
keep_build=(-o "$out/obj/$top/Vtop.mk" -o "$out/obj/$top/Vtop")
tests=$(cd "$test_dir" && ls $test_glob | sed 's/\.py$//')
runs=()
for test in $tests; do
  if [[ " $split_tests " != *" $test "* ]]; then
    cocotb_verilator "$out/top/$test" "$top_list" $top "$test" "$tb_path" sim &
    runs+=("top/$test")
    continue
  fi
  for case in $(sed -n '/^@cocotb.test/{n;s/^async def \(test_[A-Za-z0-9_]*\).*/\1/p;}' "$test_dir/$test.py"); do
    [[ " $left_out " == *" $case "* ]] && continue
    COCOTB_TEST_FILTER="[.]$case\$" \
      cocotb_verilator "$out/top/$test/$case" "$top_list" $top "$test" "$tb_path" sim &
    runs+=("top/$test/$case")
  done
done
wait
echo "coverage: simulation took $(( $(date +%s) - start )) s"

# -----------------------------------------------------------------------------
# Merge and report
# -----------------------------------------------------------------------------
# Drop the instance and specialised page names from every point, so that a
# source line counts once however many instances and benches reach it.
cd "$out"
sed -e "s/\x01page\x02[^\x01']*//" -e "s/\x01h\x02[^\x01']*//" \
  unit/*/coverage.dat $(printf '%s/coverage.dat ' "${runs[@]}") > points.dat
verilator_coverage --write merged.dat points.dat
grep -a -e '^#' -e "f.$rtl_dir" merged.dat > rtl.dat
verilator_coverage --annotate annotated --annotate-all --annotate-min 1 rtl.dat > annotated.log
verilator_coverage --write-info rtl.info rtl.dat
verilator_coverage --report summary rtl.dat | tee summary.txt

# Points by file
awk -F"[\001\002']" '/^C/ {
    for (i = 3; i < NF; i += 2) key[$i] = $(i + 1)
    file = key["f"]; sub(".*/", "", file); kind = key["t"]
    total[file, kind]++; covered[file, kind] += $NF > 0; files[file] = 1
  }
  END {
    printf "%-28s %17s %17s\n", "file", "line", "branch"
    for (file in files) {
      printf "%-28s", file
      for (k = 1; k <= 2; k++) {
        kind = k == 1 ? "line" : "branch"
        hit = covered[file, kind]; all = total[file, kind]
        if (all) printf " %6.1f%% %4d/%-4d", 100 * hit / all, hit, all
        else printf " %17s", "-"
      }
      printf "\n"
    }
  }' rtl.dat | (read -r head; echo "$head"; sort) | tee files.txt

# Cover points: every labelled cover property of the block's checkers, with
# its count from the database and the runs that hit it. A point the database
# lacks counts as missed.
covers_status=0
if [[ -n $checkers ]]; then
  awk -F"[\001\002']" '/^C/ {
      delete key
      for (i = 3; i < NF; i += 2) key[$i] = $(i + 1)
      if (key["t"] != "user") next
      file = key["f"]; sub(".*/", "", file); point = file " " key["o"]
      hits[point] += $NF
      # a case run of a split module counts under its module
      run = FILENAME; sub("/coverage.dat$", "", run)
      if (run ~ /^top\//) { sub("^top/", "", run); sub("/.*", "", run) } else sub(".*/", "", run)
      if ($NF > 0 && !((point, run) in seen)) {
        seen[point, run] = 1; separator = point in runs ? "," : ""
        runs[point] = runs[point] separator run
      }
    }
    END { for (point in hits) print point, hits[point], point in runs ? runs[point] : "-" }' \
    unit/*/coverage.dat $(printf '%s/coverage.dat ' "${runs[@]}") | sort > user.txt
  awk '/cover property/ {
      label = $0 ~ /^ *[A-Za-z_][A-Za-z0-9_]* *:/ ? $0 : previous
      if (match(label, /^ *[A-Za-z_][A-Za-z0-9_]* *:/)) {
        label = substr(label, RSTART, RLENGTH); gsub(/[ :]/, "", label)
        file = FILENAME; sub(".*/", "", file); print file, label
      } else print FILENAME, "unlabelled"
    }
    NF { previous = $0 }' $checkers | sort -u > expected.txt
  awk 'NR == FNR { hits[$1 " " $2] = $3; runs[$1 " " $2] = $4; next }
    { point = $1 " " $2; count = point in hits ? hits[point] : 0
      printf "%-20s %-30s %9d  %s\n", $1, $2, count, point in runs ? runs[point] : "-"
      if (count == 0) { print "coverage: cover point " $2 " of " $1 " not hit" > "/dev/stderr"; missed++ }
      total++ }
    END { printf "cover points: %d of %d hit\n", total - missed, total; exit missed > 0 || total == 0 }' \
    user.txt expected.txt | tee covers.txt
  covers_status=${PIPESTATUS[0]}
fi

echo $(( $(date +%s) - start )) > job.seconds

# Tests and the coverage floor
python3 "$root/dv/check_results.py" --known "$known" \
  $unit_results $(printf '%s/results.xml ' "${runs[@]}")
tests_status=$?
awk -v floor="${COVERAGE_MIN:-90}" '/^ *(line|branch) *:/ { if ($3 + 0 < floor) low = 1 }
  END { exit low }' summary.txt || { echo "coverage: below ${COVERAGE_MIN:-90}% of ${rtl_dir#$root/} lines or branches"; exit 1; }
(( covers_status == 0 )) || { echo "coverage: cover points missed"; exit 1; }
exit $tests_status
