#!/usr/bin/env bash
# usage: scripts/syn_flow.sh synth|pnr <module>
# RTL_REV=<revision> runs on a clean export of that revision instead of the
# working tree.
set -euo pipefail

stage=${1:?stage synth or pnr}
design=${2:?module name}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

fail() {
  echo "$stage $design: $*" >&2
  exit 1
}

case $stage in
  synth)
    folder=syn
    flow_target=synth
    report_stage=synth
    ;;
  pnr)
    folder=pnr
    flow_target=finish
    report_stage=final
    ;;
  *) fail "unknown stage" ;;
esac

# tools
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
[ -f "$FLOW_HOME/Makefile" ] || fail "no flow Makefile in FLOW_HOME"
for tool in openroad yosys git; do
  command -v $tool > /dev/null || fail "$tool is missing"
done

# abc hangs on a dumb terminal or a long temporary path
export TMPDIR=/tmp
if [ -z "${TERM:-}" ] || [ "$TERM" = dumb ]; then
  export TERM=xterm
fi

work="$root/build/$folder/$design"
mkdir -p "$work"

# sources
if [ -n "${RTL_REV:-}" ]; then
  revision=$(git rev-parse --short "$RTL_REV^{commit}") || fail "unknown revision $RTL_REV"
  source_dir="$root/build/$folder/source-$revision"
  if [ ! -d "$source_dir/rtl" ]; then
    mkdir -p "$source_dir"
    git archive "$revision" rtl | tar -x -C "$source_dir"
  fi
else
  revision="$(git rev-parse --short HEAD)"
  if [ -n "$(git status --porcelain -- rtl)" ]; then
    revision="$revision with local changes"
  fi
  source_dir="$root"
fi

# An exported revision carries its commit's file times, which can be older than
# the results of another revision in the same folder, so make would keep those.
if [ "$(cat "$work/source_revision" 2>/dev/null)" != "$revision" ]; then
  rm -rf "$work/results" "$work/logs" "$work/objects" "$work/reports" "$work/glue" "$work/summary.txt"
  echo "$revision" > "$work/source_revision"
fi

flow=(make -f "$FLOW_HOME/Makefile" --no-print-directory
  DESIGN_CONFIG="$root/syn/config.mk"
  DESIGN_NAME="$design"
  WORK_HOME="$work"
  RKB_SOURCE="$source_dir")

# A design whose parts are synthesized on their own is put together from
# their netlists of the same revision: the top from its twelve units, and a
# unit from the block it repeats, which is then mapped once instead of once per
# instance. The design's own logic is synthesized with the parts as black
# boxes, and the flow reads that netlist with the parts' netlists. A part
# without a netlist of this revision is synthesized first.
declare -A parts_of=(
  [rkb_top]="rkb_regfile rkb_afe_ingress rkb_iq_demod rkb_chan_buffer rkb_event_seq rkb_tx_seq
    rkb_delay_gen rkb_apod_gen rkb_lane_array rkb_summation rkb_compound_buf rkb_out_dma"
  [rkb_lane_array]=rkb_bf_lane
  [rkb_iq_demod]=rkb_demod_lane
  [rkb_delay_gen]=rkb_delay_slice
  [rkb_apod_gen]=rkb_apod_slice
)
if [ $stage = synth ] && [ -n "${parts_of[$design]:-}" ]; then
  read -r -a parts <<< "$(echo ${parts_of[$design]})"
  netlists=()
  for part in "${parts[@]}"; do
    part_work="$root/build/syn/$part"
    if ! grep -qxF "revision $revision" "$part_work/summary.txt" 2>/dev/null; then
      # a part that fails timing still leaves its netlist and summary
      "$0" synth "$part" || true
    fi
    grep -qxF "revision $revision" "$part_work/summary.txt" 2>/dev/null \
      || fail "no synthesis of $part at revision $revision"
    netlist="$part_work/results/asap7/$part/base/1_2_yosys.v"
    [ -f "$netlist" ] || fail "no netlist of $part"
    netlists+=("$netlist")
  done

  glue="$work/glue"
  echo "$stage $design: own logic with ${parts[*]} as black boxes, log in $glue/flow.log"
  mkdir -p "$glue"
  glue_netlist="$glue/results/asap7/$design/base/1_2_yosys.v"
  glue_flow=("${flow[@]}" WORK_HOME="$glue" SYNTH_BLACKBOXES="${parts[*]}" SYNTH_HIERARCHICAL=0)
  "${glue_flow[@]}" "$glue_netlist" > "$glue/flow.log" 2>&1 \
    || fail "synthesis of the own logic failed, see $glue/flow.log"

  # Parameter values are dropped, so that every instance binds to the part's
  # one netlist and its timing model. The delay and apodization slices take
  # their lane number as a parameter that only sets a constant compare, so
  # the slice netlist of lane 0 is right for timing but not for simulation.
  own_netlist="$glue/own.v"
  perl -0pe 's/\b(rkb_\w+)\s+#\((?:[^()]|\([^()]*\))*\)/$1/g' "$glue_netlist" > "$own_netlist"
  netlists+=("$own_netlist")
  results="$work/results/asap7/$design/base"
  mkdir -p "$results"
  cat "${netlists[@]}" > "$results/1_2_yosys.v"

  # The composed netlist is not loaded whole. Its own logic is timed in
  # OpenROAD with each part as its timing model, and rebuffered like a unit,
  # and each part has been timed on its own.
  models_wc=()
  models_bc=()
  for part in "${parts[@]}"; do
    part_results="$root/build/syn/$part/results/asap7/$part/base"
    models_wc+=("$part_results/${part}_WC.lib")
    models_bc+=("$part_results/${part}_BC.lib")
  done
  summary="$work/summary.txt"
  rm -f "$summary"
  echo "$stage $design: own logic timed with the parts' models, log in $work/report.log"
  "${flow[@]}" run RUN_SCRIPT="$root/syn/report.tcl" RUN_LOG_NAME_STEM=rkb_report \
    RKB_STAGE=hier RKB_SUMMARY="$summary" RKB_PATHS="$work/paths.txt" \
    RKB_NETLIST="$own_netlist" RKB_PARTS="${parts[*]}" RKB_PART_LEF="$glue/parts.lef" \
    RKB_MODELS_WC="${models_wc[*]}" RKB_MODELS_BC="${models_bc[*]}" \
    > "$work/report.log" 2>&1 || fail "timing report failed, see $work/report.log"
else
  echo "$stage $design: flow to $flow_target, log in $work/flow.log"
  "${flow[@]}" $flow_target > "$work/flow.log" 2>&1 || fail "flow failed, see $work/flow.log"

  summary="$work/summary.txt"
  rm -f "$summary"
  "${flow[@]}" run RUN_SCRIPT="$root/syn/report.tcl" RUN_LOG_NAME_STEM=rkb_report \
    RKB_STAGE=$report_stage RKB_SUMMARY="$summary" RKB_PATHS="$work/paths.txt" \
    > "$work/report.log" 2>&1 || fail "timing report failed, see $work/report.log"
fi

# figures
[ -f "$summary" ] || fail "no summary written, see $work/report.log"

keys=(cells macros area_um2 buffers setup_wns_wc_ps setup_tns_wc_ps setup_failing_endpoints
  setup_start setup_end setup_depth hold_wns_bc_ps)
declare -A value
if [ $stage = synth ]; then
  keys+=(setup_wns_synthesized_wc_ps)
else
  keys+=(recovery_wns_wc_ps removal_wns_bc_ps drc_violations)
fi
case $design in
  rkb_top | rkb_afe_ingress) keys+=(crossing_afe_clk_core_clk_wc_ps crossing_core_clk_afe_clk_wc_ps) ;;
esac
# the first of the given keys in a part's summary, totals ahead of own figures
part_figure() {
  local part=$1 key line
  shift
  for key in "$@"; do
    if line=$(grep -m1 "^$key " "$root/build/syn/$part/summary.txt"); then
      echo "${line#"$key "}"
      return
    fi
  done
  fail "no $* of $part"
}

# A composed top holds no crossing path of its own when the ingress FIFO is
# inside the ingress part's model, so it gives that part's crossing figures.
if [ -n "${glue:-}" ] && [ $design = rkb_top ]; then
  for key in crossing_afe_clk_core_clk_wc_ps crossing_core_clk_afe_clk_wc_ps; do
    if ! grep -q "^$key " "$summary"; then
      figure=$(part_figure rkb_afe_ingress $key) || exit 1
      echo "$key $figure" >> "$summary"
    fi
  done
fi
for key in "${keys[@]}"; do
  line=$(grep -m1 "^$key " "$summary") || fail "summary has no $key"
  value[$key]=${line#"$key "}
done
for key in "${keys[@]}"; do
  case $key in
    setup_start | setup_end) [ -n "${value[$key]}" ] || fail "summary has an empty $key" ;;
    *) [[ ${value[$key]} =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || fail "summary has no number for $key" ;;
  esac
done

# yosys statistics, for a composed design the sum of its parts
chip_area() {
  local stat="$1/reports/asap7/$design/base/synth_stat.txt" area
  [ -f "$stat" ] || fail "no synth_stat.txt in $1"
  area=$(sed -nE "s/^ *Chip area for (top )?module '.$design': *([0-9.]+).*/\2/p" "$stat" | tail -1)
  [ -n "$area" ] || fail "synth_stat.txt in $1 has no chip area for $design"
  echo "$area"
}
if [ -n "${glue:-}" ]; then
  yosys_area=$(chip_area "$glue")
  total_cells=${value[cells]}
  total_macros=${value[macros]}
  total_area=${value[area_um2]}
  parts_setup=1e9
  parts_hold=1e9
  for part in "${parts[@]}"; do
    count=$(grep -cE "^ *$part " "$own_netlist") || fail "no instance of $part in the own logic"
    sums=$(awk -v n="$count" -v a="$yosys_area" -v ya="$(part_figure $part yosys_area_um2)" \
      -v c="$total_cells" -v pc="$(part_figure $part total_cells cells)" \
      -v m="$total_macros" -v pm="$(part_figure $part total_macros macros)" \
      -v r="$total_area" -v pr="$(part_figure $part total_area_um2 area_um2)" \
      -v s="$parts_setup" -v ps="$(part_figure $part setup_wns_wc_ps)" \
      -v pps="$(part_figure $part parts_setup_wns_wc_ps setup_wns_wc_ps)" \
      -v h="$parts_hold" -v ph="$(part_figure $part hold_wns_bc_ps)" \
      -v pph="$(part_figure $part parts_hold_wns_bc_ps hold_wns_bc_ps)" \
      'function min(x, y) { return x < y ? x : y }
      BEGIN { printf "%.2f %d %d %.1f %s %s", a + n * ya, c + n * pc, m + n * pm, r + n * pr,
        min(s, min(ps, pps)), min(h, min(ph, pph)) }')
    read -r yosys_area total_cells total_macros total_area parts_setup parts_hold <<< "$sums"
  done
  {
    echo "total_cells $total_cells"
    echo "total_macros $total_macros"
    echo "total_area_um2 $total_area"
    echo "parts_setup_wns_wc_ps $parts_setup"
    echo "parts_hold_wns_bc_ps $parts_hold"
  } >> "$summary"
  printf '%s %s: with its parts %s cells, %s macros, %s um2, parts setup WNS %s ps at WC, hold WNS %s ps at BC\n' \
    "$stage" "$design" "$total_cells" "$total_macros" "$total_area" "$parts_setup" "$parts_hold"
else
  yosys_area=$(chip_area "$work")
fi

echo "yosys_area_um2 $yosys_area" >> "$summary"
echo "revision $revision" >> "$summary"
printf '%s %s: cells %s macros %s area %s um2 buffers %s, setup WNS %s ps (TNS %s, %s endpoints) at WC, hold WNS %s ps at BC\n' \
  "$stage" "$design" "${value[cells]}" "${value[macros]}" "${value[area_um2]}" "${value[buffers]}" \
  "${value[setup_wns_wc_ps]}" "${value[setup_tns_wc_ps]}" "${value[setup_failing_endpoints]}" \
  "${value[hold_wns_bc_ps]}"
printf '%s %s: worst setup path %s -> %s, depth %s\n' "$stage" "$design" \
  "${value[setup_start]}" "${value[setup_end]}" "${value[setup_depth]}"

# Hold is repaired after clock tree synthesis, so only the routed design is
# held to it.
status=0
if awk -v slack="${value[setup_wns_wc_ps]}" 'BEGIN { exit !(slack < 0) }'; then
  echo "$stage $design: setup violated"
  status=1
fi
if [ -n "${glue:-}" ] && awk -v slack="$parts_setup" 'BEGIN { exit !(slack < 0) }'; then
  echo "$stage $design: setup violated in a part"
  status=1
fi
if [ $stage = pnr ]; then
  printf '%s %s: recovery WNS %s ps at WC, removal WNS %s ps at BC, %s routing DRC violations\n' \
    "$stage" "$design" "${value[recovery_wns_wc_ps]}" "${value[removal_wns_bc_ps]}" "${value[drc_violations]}"
  for key in hold_wns_bc_ps recovery_wns_wc_ps removal_wns_bc_ps; do
    if awk -v slack="${value[$key]}" 'BEGIN { exit !(slack < 0) }'; then
      echo "$stage $design: $key negative"
      status=1
    fi
  done
  if [ "${value[drc_violations]}" != 0 ]; then
    echo "$stage $design: routing DRC violations"
    status=1
  fi
fi
exit $status
