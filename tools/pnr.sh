#!/usr/bin/env bash
# Release flow of one block: pnr.sh TOP FILE_LIST STEP...
# STEP is synth, layout, equivalence or gate. Each step's wall time and exit
# status go to TOP.times under the build folder.

set -euo pipefail

if [[ $# -lt 3 ]]; then
  echo "usage: $0 TOP FILE_LIST STEP..." >&2
  exit 2
fi

top=$1
file_list=$2
shift 2

root=$(pwd -P)
build=$root/${PNR_BUILD:-build/pnr}
sdc=$root/syn/cmr_top.sdc
config=$root/syn/config.mk
cores=${NUM_CORES:-4}
laypnr=${LAYPNR:-laypnr}
eqcheck=${EQCHECK:-eqcheck}
eq_budget=${EQ_BUDGET_S:-3600}

synth_dir=$build/synth/$top
work=$build/layout
results=$work/results/asap7/$top/base
reports=$work/reports/asap7/$top/base
logs=$work/logs/asap7/$top/base
times=$build/$top.times

fail() {
  echo "pnr: $*" >&2
  exit 1
}

[[ -n "${FLOW_HOME:-}" ]] || fail "FLOW_HOME is not set"
platform=$FLOW_HOME/platforms/asap7
mkdir -p "$build"

# Wall time of one step, kept with its exit status
timed() {
  local step=$1
  shift
  local start=$SECONDS status
  set +e
  (
    set -e
    "$@"
  )
  status=$?
  set -e
  # A new netlist makes the later steps' times stale
  [[ $step == synth ]] && : >"$times"
  touch "$times"
  grep -v "^$step " "$times" >"$times.new" || true
  echo "$step $((SECONDS - start)) $status" >>"$times.new"
  mv "$times.new" "$times"
  [[ $status -eq 0 ]] || fail "step $step of $top exited with $status"
}

# Synthesis, keeping the stages and the RTL reference for the proof
run_synth() {
  SYNTH_PROOF=1 SYNTH_BUILD=$build/synth bash "$root/tools/synth.sh" "$top" "$file_list" "$sdc"
}

# Layout. The flow's own synthesis is skipped: its netlist and SDC stand in
# place, and make is told with -o that they are up to date.
run_layout() {
  local netlist=$synth_dir/$top.v
  [[ -s "$netlist" ]] || fail "no netlist $netlist: run the synth step first"
  command -v "$laypnr" >/dev/null || fail "$laypnr not found"
  rm -rf "$results" "$reports" "$logs" "$work/objects/asap7/$top"
  mkdir -p "$results"
  cp "$netlist" "$results/1_2_yosys.v"
  cp "$sdc" "$results/1_2_yosys.sdc"
  (
    cd "$work"
    make -f "$FLOW_HOME/Makefile" \
      DESIGN_CONFIG="$config" \
      DESIGN_NAME="$top" \
      PNR_BUILD="$build" \
      SYNTH_NETLIST_FILES="$netlist" \
      OPENROAD_EXE="$(command -v "$laypnr")" \
      NUM_CORES="$cores" \
      -o "$results/1_2_yosys.v" \
      -o "$results/1_2_yosys.sdc" \
      finish
  ) 2>&1 | tee "$build/$top.layout.log"
  local status=${PIPESTATUS[0]}
  [[ $status -eq 0 ]] || return "$status"
  [[ -s "$results/6_final.v" ]] || fail "no routed netlist $results/6_final.v"
}

# Equivalence of the routed netlist and the RTL. The checker refuses inputs in
# its working folder and paths through links, so the inputs are copied one
# folder below a real one.
run_equivalence() {
  local eq=$build/eq/$top
  local netlist=$results/6_final.v
  [[ -s "$netlist" ]] || fail "no routed netlist $netlist: run the layout step first"
  [[ -s "$synth_dir/ref.v" ]] || fail "no reference $synth_dir/ref.v: run the synth step first"
  command -v "$eqcheck" >/dev/null || fail "$eqcheck not found"
  rm -rf "$eq"
  mkdir -p "$eq/in"
  cp "$synth_dir/ref.v" "$eq/in/ref.v"
  if [[ -f "$synth_dir/ref.v.boxes" ]]; then
    cp "$synth_dir/ref.v.boxes" "$eq/in/ref.v.boxes"
  else
    : >"$eq/in/ref.v.boxes"
  fi
  cp "$netlist" "$eq/in/net.v"
  cp -r "$synth_dir/stages" "$eq/in/stages"

  local lib_dir=$platform/lib/NLDM
  local libs=(
    "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
    "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
    "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
    "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
    "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  )
  # The SRAM macros stay boxes compared at their pins, so the checker needs the
  # Liberty view of every macro that the reference instantiates
  local macro_lib macro
  for macro_lib in "$lib_dir"/fake*.lib; do
    macro=$(basename "$macro_lib" .lib)
    if grep -q "^[[:space:]]*$macro[[:space:]]" "$eq/in/ref.v"; then
      libs+=("$macro_lib")
    fi
  done
  local lib_list
  lib_list=$(printf "'%s', " "${libs[@]}")
  cat >"$eq/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['i_clk']
hints: ['in/stages']
budget_wall_s: $eq_budget
threads: $cores
report_json: eq.json
log_file: eq.log
EOF
  local status=0
  (cd "$eq" && "$eqcheck" --config job.yaml) >"$eq/eqcheck.out" 2>&1 || status=$?
  tail -5 "$eq/eqcheck.out"
  # Only exit 0 is a proof. 1 is a difference, 2 no answer within the
  # budget, and anything else a refused input or a crash.
  case $status in
    0) echo "equivalent" >"$eq/result" ;;
    1) echo "different (exit 1)" >"$eq/result" ;;
    2) echo "no answer within ${eq_budget} s (exit 2)" >"$eq/result" ;;
    *) echo "not checked (exit $status)" >"$eq/result" ;;
  esac
  [[ $status -eq 0 ]] || fail "equivalence of $top: $(cat "$eq/result"), see $eq/eqcheck.out"
}

# File list of the synthesized netlist with the platform's cell models and our
# own macro models, for the testbenches of dv/gate
run_gate() {
  local netlist=$synth_dir/$top.v
  [[ -s "$netlist" ]] || fail "no netlist $netlist: run the synth step first"
  mkdir -p "$build/gate"
  {
    echo "$netlist"
    ls "$platform"/verilog/stdcell/asap7sc7p5t_*_RVT_*.v
    echo "$platform/verilog/stdcell/empty.v"
    for model in "$root"/rtl/models/*.sv; do
      echo "$model"
    done
  } >"$build/gate/netlist.f"
}

for step in "$@"; do
  case $step in
    synth) timed synth run_synth ;;
    layout) timed layout run_layout ;;
    equivalence) timed equivalence run_equivalence ;;
    gate) timed gate run_gate ;;
    *) fail "unknown step $step" ;;
  esac
done
