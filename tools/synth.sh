#!/usr/bin/env bash
# Synthesis with gatesyn at the slow ASAP7 corner: synth.sh TOP FILE_LIST [SDC]

set -euo pipefail

if [[ $# -lt 2 || $# -gt 3 ]]; then
  echo "usage: $0 TOP FILE_LIST [SDC]" >&2
  exit 2
fi

top=$1
file_list=$2
sdc=${3:-syn/cmr_top.sdc}
gatesyn=${GATESYN:-gatesyn}
threads=${SYNTH_THREADS:-8}
reset=${SYNTH_RESET:-i_rst_n}
# Parameters of the top, as NAME=VALUE words, for example UCI_EN=1. A run with
# parameters gets a folder of its own, so the default build is never overwritten.
read -r -a params <<<"${SYNTH_PARAMS:-}"
suffix=
for param in "${params[@]}"; do
  [[ $param =~ ^[A-Z][A-Z0-9_]*=[0-9]+$ ]] || { echo "synth: parameter not NAME=NUMBER: $param" >&2; exit 2; }
  suffix+="_${param/=/}"
done
out=${SYNTH_BUILD:-build/synth}/$top$suffix
# A caller with a folder of its own for the whole build (make pnr) names the
# output folder itself
out=${SYNTH_OUT:-$out}
# With SYNTH_PROOF=1 the run also keeps its inner stages and writes the
# reference of the RTL, both for the equivalence checker
proof=${SYNTH_PROOF:-0}

fail() {
  echo "synth: $*" >&2
  exit 1
}

# Platform
[[ -n "${FLOW_HOME:-}" ]] || fail "FLOW_HOME is not set"
platform=$FLOW_HOME/platforms/asap7
lib_dir=$platform/lib/NLDM
std_libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
std_lefs=(
  "$platform/lef/asap7_tech_1x_201209.lef"
  "$platform/lef/asap7sc7p5t_28_R_1x_220121a.lef"
)
# The platform's own list, to ease congestion and keep scan and gating cells out
dont_use='*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*'

for file in "${std_libs[@]}" "${std_lefs[@]}" "$sdc" "$file_list"; do
  [[ -f "$file" ]] || fail "missing input $file"
done
command -v "$gatesyn" >/dev/null || fail "$gatesyn not found"

# File list, expanded. Nested -f lists count from the current folder, -F lists
# from their own folder; any other option is refused so that nothing is dropped.
sources=()
expand_list() {
  local list=$1
  local line word path
  while IFS= read -r line || [[ -n "$line" ]]; do
    line=${line%%//*}
    line=${line%%#*}
    read -r -a word <<<"$line"
    [[ ${#word[@]} -eq 0 ]] && continue
    case ${word[0]} in
      -f) expand_list "${word[1]}" ;;
      -F) expand_list "$(dirname "$list")/${word[1]}" ;;
      -* | +*) fail "$list: option not handled: $line" ;;
      *)
        [[ ${#word[@]} -eq 1 ]] || fail "$list: one file a line expected: $line"
        path=${word[0]}
        [[ -f "$path" ]] || fail "$list: missing source $path"
        sources+=("$path")
        ;;
    esac
  done <"$list"
}
expand_list "$file_list"
[[ ${#sources[@]} -gt 0 ]] || fail "$file_list names no sources"

# Macros. A source module that has the name of a platform macro is our
# behavioural model of it. Its file is left out, so the instance stays a black
# box and the macro's Liberty view gives its timing. The macro views are read
# after the cells, because the first library sets the units (ps, fF).
logic_sources=()
macros=()
macro_libs=()
macro_lefs=()
for file in "${sources[@]}"; do
  mapfile -t declared < <(sed -n 's/^[[:space:]]*module[[:space:]]\+\([A-Za-z_][A-Za-z0-9_$]*\).*/\1/p' "$file")
  model=0
  for name in "${declared[@]}"; do
    if [[ -f "$lib_dir/$name.lib" ]]; then
      [[ ${#declared[@]} -eq 1 ]] || fail "$file: a macro model must be alone in its file"
      [[ -f "$platform/lef/$name.lef" ]] || fail "macro $name has no LEF"
      model=1
      macros+=("$name")
      macro_libs+=("$lib_dir/$name.lib")
      macro_lefs+=("$platform/lef/$name.lef")
    fi
  done
  [[ $model -eq 1 ]] || logic_sources+=("$file")
done

rm -rf "$out"
mkdir -p "$out"

# Tcl script for this run
script=$out/synth.tcl
{
  echo "set_thread_count $threads"
  echo "read_liberty -dont_use {$dont_use} {${std_libs[*]}}"
  if [[ ${#macro_libs[@]} -gt 0 ]]; then
    echo "read_liberty {${macro_libs[*]}}"
  fi
  echo "read_lef {${std_lefs[*]} ${macro_lefs[*]}}"
  printf 'read_rtl -top %s' "$top"
  for param in "${params[@]}"; do
    printf ' -parameter %s' "$param"
  done
  printf ' %s' "${logic_sources[@]}"
  echo
  echo "set_reset_inputs $reset"
  echo "set_design_rules -same_polarity"
  echo "read_sdc $sdc"
  # Buffer nets that reach four or more register and macro data pins here
  # rather than leave them to layout, so the netlist's own timing means something.
  echo "set_layout_estimate -figures {pin_trees 4}"
  if [[ $proof == 1 ]]; then
    echo "write_reference -findings $out/ref.findings $out/ref.v"
    echo "synthesize -stages $out/stages"
  else
    echo "synthesize"
  fi
  echo "report_results > $out/results.rpt"
  echo "report_checks -path_count 5 > $out/paths.rpt"
  echo "report_checks -path_count 5000 -format end > $out/endpoints.rpt"
  echo "report_estimate -path_count 4 > $out/estimate.rpt"
  echo "report_cell_usage > $out/cells.rpt"
  echo "report_memories > $out/memories.rpt"
  echo "report_check_types > $out/checks.rpt"
  echo "write_netlist $out/$top.v"
} >"$script"

# Run
start=$SECONDS
set +e
"$gatesyn" "$script" 2>&1 | tee "$out/synth.log"
status=${PIPESTATUS[0]}
set -e
elapsed=$((SECONDS - start))
[[ $status -eq 0 ]] || fail "gatesyn exited with $status, see $out/synth.log"

# Every report must be there and hold what the summary reads
for report in results paths endpoints estimate cells memories checks; do
  [[ -s "$out/$report.rpt" ]] || fail "report $out/$report.rpt is missing or empty"
done
[[ -s "$out/$top.v" ]] || fail "netlist $out/$top.v is missing"
if [[ $proof == 1 ]]; then
  for file in ref.v stages/ladder.txt; do
    [[ -s "$out/$file" ]] || fail "proof input $out/$file is missing"
  done
fi

flow_note=$(grep -o '\[FLOW-040\].*' "$out/synth.log" | head -1 || true)
[[ -n "$flow_note" ]] || fail "no result note (FLOW-040) in the log"
estimate=$(sed -n 's/.*the clock of [0-9.]* ps is \(.*\), by an estimate.*/\1/p' <<<"$flow_note")
[[ -n "$estimate" ]] || fail "cannot read the slack of the estimate from: $flow_note"
headroom=$(sed -n 's/.*\[FLOW-041\].*would have some \([0-9.]*\) ps to spare.*/\1 ps/p' "$out/synth.log" | head -1)
[[ -n "$headroom" ]] || headroom="not given"
out_of_reach=no
grep -q '\[FLOW-042\]' "$out/synth.log" && out_of_reach=yes

worst=$(sed -n 's/^worst slack //p' "$out/results.rpt")
tns=$(sed -n 's/^total negative slack //p' "$out/results.rpt")
area=$(sed -n 's/^area //p' "$out/results.rpt")
cells=$(sed -n 's/^cells //p' "$out/results.rpt")
registers=$(sed -n 's/^registers //p' "$out/results.rpt")
cpu=$(sed -n 's/^cpu //p' "$out/results.rpt")
for value in worst tns area cells registers cpu; do
  [[ -n "${!value}" ]] || fail "no '$value' in $out/results.rpt"
done
grep -q '^Endpoint ' "$out/paths.rpt" || fail "no timed path in $out/paths.rpt"
grep -q '^Path from ' "$out/estimate.rpt" || fail "no path in $out/estimate.rpt"
timed_ends=$(grep -c '^Endpoint ' "$out/endpoints.rpt" || true)
failing_ends=$(grep -c '^Endpoint .*, slack -' "$out/endpoints.rpt" || true)
[[ $timed_ends -lt 5000 || $failing_ends -lt 5000 ]] || failing_ends="5000 or more"

# Macro instances and their area, by cell
macro_count=0
macro_area=0
for name in $(printf '%s\n' "${macros[@]}" | sort -u); do
  count=
  read -r count cell_area < <(awk -v cell="$name" '$3 == cell { print $1, $2 }' "$out/cells.rpt") || true
  if [[ -n "$count" ]]; then
    macro_count=$((macro_count + count))
    macro_area=$(awk -v a="$macro_area" -v b="$cell_area" 'BEGIN { printf "%.3f", a + b }')
  fi
done

{
  echo "tool                 $(head -1 "$out/synth.log")"
  echo "top                  $top"
  echo "parameters           ${params[*]:-default}"
  echo "file list            $file_list"
  echo "constraints          $sdc"
  echo "estimate             $estimate"
  echo "speed build spare    $headroom"
  echo "clock out of reach   $out_of_reach"
  echo "netlist worst slack  $worst ps"
  echo "netlist TNS          $tns ps"
  echo "failing endpoints    $failing_ends"
  echo "cells                $cells"
  echo "area                 $area um2"
  echo "macro area           $macro_area um2"
  echo "registers            $registers"
  echo "macros               $macro_count"
  echo "cpu                  $cpu"
  echo "wall time            $elapsed s"
  echo
  echo "Worst netlist paths (slack, start, end):"
  awk '/^Endpoint /{ end = $2; sub(/,$/, "", end); slack = $4 }
       /^Startpoint /{ start = $2; sub(/,$/, "", start); printf "  %10s  %s -> %s\n", slack, start, end }' "$out/paths.rpt"
  echo
  echo "Failing endpoints by start and end register (worst slack, count):"
  sed -n 's/^Endpoint \(.*\), slack \(-[0-9.]*\), from \(.*\)$/\2 \3 \1/p' "$out/endpoints.rpt" |
    awk '{ start = $2; end = $3
           gsub(/\[[0-9]+\]/, "", start); gsub(/\[[0-9]+\]/, "", end)
           sub(/\$.*/, "", start); sub(/\$.*/, "", end)
           key = start " -> " end; count[key]++
           if (!(key in worst) || $1 < worst[key]) worst[key] = $1 }
         END { for (key in count) printf "  %10.1f %5d  %s\n", worst[key], count[key], key
               if (length(count) == 0) print "  none" }' |
    sort -n
  echo
  echo "Latest paths of the estimate:"
  sed -n 's/^Path from \(.*\) to \(.*\): starts.*slack \(.*\)$/  \3  \1 -> \2/p' "$out/estimate.rpt"
} >"$out/summary.txt"

cat "$out/summary.txt"

# With SYNTH_CHECK=1 (make synth) the netlist must meet the clock: a negative
# worst slack, a failing endpoint or a clock out of reach fails the run. The
# layout step of make pnr reads its own timing and leaves this off.
if [[ ${SYNTH_CHECK:-0} == 1 ]]; then
  miss=
  [[ $worst =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || miss+=" worst slack not a number ($worst);"
  awk -v w="$worst" 'BEGIN { exit !(w + 0 < 0) }' && miss+=" worst slack $worst ps;"
  grep -q 'the clock of 2500 ps ' <<<"$flow_note" || miss+=" the clock is not 2500 ps: $flow_note;"
  [[ $failing_ends == 0 ]] || miss+=" $failing_ends failing endpoints;"
  [[ $out_of_reach == no ]] || miss+=" clock out of reach (FLOW-042);"
  [[ $estimate == met* ]] || miss+=" the estimate of the layout: $estimate;"
  [[ -z "$miss" ]] || fail "$top (${params[*]:-default build}) misses the clock:$miss see $out/summary.txt"
  echo "synth: $top (${params[*]:-default build}) meets the clock, worst slack $worst ps"
fi
