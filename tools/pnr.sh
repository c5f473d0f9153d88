#!/usr/bin/env bash
# Release flow of one block: pnr.sh TOP FILE_LIST STEP...
# STEP is synth, layout, equivalence (of the routed netlist), synth-equivalence
# (of the synthesis netlist) or gate. Each step's wall time and exit status go
# to TOP.times under the build folder.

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
# Proof settings. EQ_RESET holds NAME=LEVEL words, for example i_rst_n=0, and
# is left out of the job when empty.
eq_mode=${EQ_MODE:-replace}
eq_reset=${EQ_RESET:-}
eq_reset_cycles=${EQ_RESET_CYCLES:-}
# Parameters of the top, as NAME=VALUE words (UCI_EN=1 for the base-station
# build). PNR_BUILD is then a folder of that build's own.
read -r -a params <<<"${PNR_PARAMS:-}"

# A block's folders and step record carry its name, which is the top's name
# unless BLOCK_NAME gives another (the glue of a top that is also laid out
# whole)
name=${BLOCK_NAME:-$top}
synth_dir=$build/synth/$name
work=$build/layout
results=$work/results/asap7/$top/base
reports=$work/reports/asap7/$top/base
logs=$work/logs/asap7/$top/base
times=$build/$name.times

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
  if [[ -n "${SYNTH_BLACKBOX:-}" ]]; then
    run_boxed_synth
    return
  fi
  # The build is set by PNR_PARAMS alone, whatever SYNTH_PARAMS the caller has
  SYNTH_PARAMS="${params[*]}" SYNTH_PROOF=1 SYNTH_OUT=$synth_dir \
    bash "$root/tools/synth.sh" "$top" "$file_list" "$sdc"
}

# Synthesis of a block's own glue, with the units of SYNTH_BLACKBOX left as
# black boxes in the netlist and in the reference alike. Its netlist is only
# proved, never laid out, so no timing report is read here.
run_boxed_synth() {
  local gatesyn=${GATESYN:-gatesyn}
  local threads=${SYNTH_THREADS:-4}
  local lib_dir=$platform/lib/NLDM
  local dont_use='*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*'
  local libs="$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  local lefs="$platform/lef/asap7_tech_1x_201209.lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef"
  command -v "$gatesyn" >/dev/null || fail "$gatesyn not found"

  # Sources, one a line, with nested -f lists counted from the current folder.
  # Our macro models are left out, as in the full synthesis, and their
  # Liberty views read instead.
  local sources=() macro_libs=()
  read_list() {
    local list=$1 line path option module
    while IFS= read -r line || [[ -n "$line" ]]; do
      line=${line%%//*}
      line=${line%%#*}
      read -r option path _ <<<"$line" || true
      [[ -n "${option:-}" ]] || continue
      if [[ $option == -f ]]; then
        [[ -f "${path:-}" ]] || fail "$list: missing list ${path:-}"
        read_list "$path"
        continue
      fi
      [[ $option != -* ]] || fail "$list: option not handled: $line"
      path=$option
      [[ -f "$path" ]] || fail "$list: missing source $path"
      module=$(basename "$path" .sv)
      if [[ -f "$lib_dir/$module.lib" ]]; then
        [[ " ${macro_libs[*]} " == *" $lib_dir/$module.lib "* ]] || macro_libs+=("$lib_dir/$module.lib")
      else
        [[ " ${sources[*]} " == *" $root/$path "* ]] || sources+=("$root/$path")
      fi
    done <"$list"
  }
  read_list "$file_list"

  rm -rf "$synth_dir"
  mkdir -p "$synth_dir"
  local script=$synth_dir/synth.tcl box
  {
    echo "set_thread_count $threads"
    echo "read_liberty -dont_use {$dont_use} {$libs}"
    [[ ${#macro_libs[@]} -eq 0 ]] || echo "read_liberty {${macro_libs[*]}}"
    echo "read_lef {$lefs}"
    printf 'read_rtl -top %s' "$top"
    for param in "${params[@]}"; do
      printf ' -parameter %s' "$param"
    done
    for box in $SYNTH_BLACKBOX; do
      printf ' -blackbox %s' "$box"
    done
    printf ' %s' "${sources[@]}"
    echo
    echo "set_reset_inputs ${SYNTH_RESET:-i_rst_n}"
    echo "set_design_rules -same_polarity"
    echo "read_sdc $sdc"
    echo "write_reference -findings $synth_dir/ref.findings $synth_dir/ref.v"
    echo "synthesize -stages $synth_dir/stages"
    echo "report_results > $synth_dir/results.rpt"
    echo "report_cell_usage > $synth_dir/cells.rpt"
    echo "write_netlist $synth_dir/$top.v"
  } >"$script"
  "$gatesyn" "$script" >"$synth_dir/synth.log" 2>&1 || fail "synthesis of $top exited with $?, see $synth_dir/synth.log"
  for file in ref.v ref.v.boxes stages/ladder.txt "$top.v" results.rpt; do
    [[ -s "$synth_dir/$file" ]] || fail "synthesis of $top left no $synth_dir/$file"
  done
  for box in $SYNTH_BLACKBOX; do
    grep -q "^[[:space:]]*$box[[:space:]]" "$synth_dir/$top.v" || fail "$box is no box of the netlist of $top"
  done
  unset_box_parameters
  cat "$synth_dir/results.rpt"
}

# The netlist sets the parameters of a box instance (UCI_EN of the SCL
# sub-units), the reference does not, and the checker refuses parameters on an
# instance. Each value is checked against the build first (the value that
# PNR_PARAMS gives the parameter of that name, 0 when it names none, as every
# top parameter is an enable bit that is off by default), and the list is then
# taken off. The netlist as gatesyn wrote it stays as TOP.box_parameters.v.
unset_box_parameters() {
  local netlist=$synth_dir/$top.v
  cp "$netlist" "$synth_dir/$top.box_parameters.v"
  python3 - "$netlist" "${PNR_PARAMS:-}" $SYNTH_BLACKBOX <<'PYTHON' || fail "a box of $top has a parameter that the build does not give it"
import re, sys
netlist, params, boxes = sys.argv[1], sys.argv[2], set(sys.argv[3:])
expected = {}
for word in params.split():
    name, value = word.split("=")
    expected[name] = int(value)
instance = re.compile(r"^(\s*)(\w+)\s+#\((.*)\)\s+(\S+\s*\(.*)$")
setting = re.compile(r"\.(\w+)\(\s*(?:\d+'[sS]?([bdhBDH]))?\s*([0-9a-fA-F_]+)\s*\)")
bases = {"b": 2, "d": 10, "h": 16}
lines = open(netlist).read().split("\n")
bad = 0
for number, line in enumerate(lines):
    match = instance.match(line)
    if not match or match.group(2) not in boxes:
        continue
    found = setting.findall(match.group(3))
    if not found or len(found) != len(re.findall(r"\.\w+\(", match.group(3))):
        print(f"{netlist}:{number + 1}: parameters not understood: {match.group(3)}")
        bad += 1
    for name, base, digits in found:
        value = int(digits.replace("_", ""), bases[(base or "d").lower()])
        if value != expected.get(name, 0):
            print(f"{netlist}:{number + 1}: {match.group(2)} has {name} = {value}, "
                  f"the build gives {expected.get(name, 0)}")
            bad += 1
    print(f"box {match.group(4).split()[0]} ({match.group(2)}): parameters "
          + ", ".join(f"{name}" for name, _, _ in found) + " checked and taken off")
    lines[number] = f"{match.group(1)}{match.group(2)} {match.group(4)}"
open(netlist, "w").write("\n".join(lines))
sys.exit(1 if bad else 0)
PYTHON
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
  # The flow's make runs on its own: a job server or variables of ours passed
  # down by "make -j pnr" would make it start a stage before the one that
  # writes its inputs
  (
    cd "$work"
    env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u MAKEOVERRIDES \
      SIGNOFF_WIRING_TCL="$root/tools/signoff_wiring.tcl" \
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

  # The databases of the stages before the last, some 40 GB for the whole
  # instance, would fill the disk before a run of both builds ends. The final
  # layout, its netlist, constraints, parasitics and GDS, the reports and the
  # logs stay.
  rm -f "$results"/[1-5]_*.odb "$results"/6_1_*.odb "$results/6_1_merged.gds" "$results/route.guide"
}

# Equivalence of a netlist and the RTL: prove NETLIST FOLDER. The checker
# refuses inputs in its working folder and paths through links, so the inputs
# are copied one folder below a real one. The result file keeps the exit
# status, the netlist's hash and the figures of the report, for the check.
prove() {
  local netlist=$1
  local eq=$2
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

  # A block without a clock input (the PE array) is compared as logic alone
  local clock_line=
  if grep -q "^[[:space:]]*input[[:space:]]\+\(wire[[:space:]]\+\)\?i_clk[[:space:]]*;" "$eq/in/ref.v"; then
    clock_line="clock: ['i_clk']"
  fi
  local reset_line= word
  if [[ -n "$eq_reset" ]]; then
    reset_line="reset: {"
    for word in $eq_reset; do
      reset_line+="${word%%=*}: ${word#*=}, "
    done
    reset_line="${reset_line%, }}"
  fi

  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files: [${lib_list%, }]"
    echo "mode: $eq_mode"
    echo "golden_x: free"
    echo "coarse_cells: true"
    [[ -z "$clock_line" ]] || echo "$clock_line"
    [[ -z "$reset_line" ]] || echo "$reset_line"
    [[ -z "$eq_reset_cycles" ]] || echo "reset_cycles: $eq_reset_cycles"
    echo "hints: ['in/stages']"
    echo "budget_wall_s: $eq_budget"
    echo "threads: $cores"
    echo "report_json: eq.json"
    echo "log_file: eq.log"
  } >"$eq/job.yaml"

  local status=0 start=$SECONDS
  (cd "$eq" && "$eqcheck" --config job.yaml) >"$eq/eqcheck.out" 2>&1 || status=$?
  local wall=$((SECONDS - start))
  tail -5 "$eq/eqcheck.out"

  # Only exit 0 is a proof. 1 is a difference, 2 no answer within the
  # budget, and anything else a refused input or a crash.
  local verdict
  case $status in
    0) verdict="equivalent" ;;
    1) verdict="different" ;;
    2) verdict="no answer" ;;
    *) verdict="not checked" ;;
  esac
  {
    echo "verdict $verdict"
    echo "exit $status"
    echo "netlist $(sha256sum "$netlist" | cut -d' ' -f1) $netlist"
    echo "wall_s $wall"
    echo "budget_s $eq_budget"
    echo "threads $cores"
    echo "mode $eq_mode"
    echo "reset ${eq_reset:-none}"
    summarize_report "$eq/eq.json"
  } >"$eq/result"
  [[ $status -eq 0 ]] || fail "equivalence of $top: $verdict (exit $status), see $eq/eqcheck.out"
}

# Figures of the checker's JSON report: the verdict line, the keys that weaken
# the claim, and the compare points decided
summarize_report() {
  local report=$1
  [[ -s "$report" ]] || { echo "report missing"; return 0; }
  python3 - "$report" <<'PYTHON'
import json, sys
try:
    with open(sys.argv[1]) as handle:
        report = json.load(handle)
except (OSError, ValueError) as error:
    print(f"report unreadable {error}")
    sys.exit(0)
comparison = report.get("comparison") or {}
counted = report.get("counted") or {}
print("report_verdict", report.get("verdict") or "none")
print("report_end", report.get("end") or "none")
print("points_compared", comparison.get("compare_points_compared", "none"))
print("points_comparable", comparison.get("compare_points_comparable", "none"))
print("outputs_compared", counted.get("outputs_compared", "none"))
print("box_pins_compared", counted.get("box_pins_compared", "none"))
print("claim", " ".join(str(report.get("claim") or "").split()) or "none")
PYTHON
}

run_equivalence() {
  local netlist=$results/6_final.v
  [[ -s "$netlist" ]] || fail "no routed netlist $netlist: run the layout step first"
  prove "$netlist" "$build/eq/$top"
}

# Proof of the synthesis netlist alone, for a block that is not laid out by
# itself and to learn the proof's size before a layout
run_synth_equivalence() {
  local netlist=$synth_dir/$top.v
  [[ -s "$netlist" ]] || fail "no netlist $netlist: run the synth step first"
  prove "$netlist" "$build/eq-synth/$name"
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
    synth-equivalence) timed synth-equivalence run_synth_equivalence ;;
    gate) timed gate run_gate ;;
    *) fail "unknown step $step" ;;
  esac
done
