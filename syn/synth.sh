#!/usr/bin/env bash
# ============================================================================
# synth.sh : synthesize one unit and time it at the slow corner
# ============================================================================
set -euo pipefail

# The whole script is one function, so that bash has read all of it before
# the first run starts. The call and the exit share the last line, so bash reads
# nothing after it, and an edit to the file during a long run cannot change it.
main() {
  unit=${1:?unit name, e.g. zm_inv}
  build=${2:-large}
  memory_limit_kb=${ZM_MEMORY_LIMIT_KB:-7000000}

  repo=$(pwd)
  top=${unit}_flat
  shell_file=$repo/syn/$top.sv
  filelist=$repo/rtl/zm_$build.f
  work=$repo/build/synth/$unit-$build

  [[ -f $shell_file ]] || { echo "synth: no flat-port shell $shell_file" >&2; exit 1; }
  [[ -f $filelist ]] || { echo "synth: no file list $filelist" >&2; exit 1; }
  [[ -d ${FLOW_HOME:?} ]] || { echo "synth: FLOW_HOME $FLOW_HOME missing" >&2; exit 1; }

  # ----------------------------------------------------------------------------
  # Sources and top parameters
  # ----------------------------------------------------------------------------
  expand_list() {
    local line
    while read -r line || [[ -n $line ]]; do
      case $line in
        '' | '#'* | '//'*) ;;
        -f\ *) expand_list "$repo/${line#-f }" ;;
        -G*) echo "param ${line#-G}" ;;
        *) echo "file $repo/$line" ;;
      esac
    done < "$1"
  }

  entries=$(expand_list "$filelist")
  files=$(awk '$1 == "file" && $2 !~ /\/rtl\/top\// { printf "%s ", $2 }' <<< "$entries")
  files+=$(awk '{ printf "'"$repo"'/%s ", $1 }' "$repo/rtl/common/macros.f")
  files+=$shell_file

  # Only the build parameters that a module declares are passed on to it
  build_params() {
    local assignment name list=""
    for assignment in $(awk '$1 == "param" { print $2 }' <<< "$entries"); do
      name=${assignment%%=*}
      if grep -Eq "parameter[^;]*\\b$name\\b" "$1"; then
        list+="$name ${assignment#*=} "
      fi
    done
    echo "$list"
  }
  params=$(build_params "$shell_file")

  # ----------------------------------------------------------------------------
  # Shell check
  # ----------------------------------------------------------------------------
  # Yosys leaves an unconnected input of the unit undriven and removes the logic
  # behind it, so a shell that misses a port of its unit stops the run here
  command -v slang > /dev/null || { echo "synth: slang not found for the shell check" >&2; exit 1; }
  slang_params=$(awk '{ for (i = 1; i < NF; i += 2) printf "-G %s=%s ", $i, $(i + 1) }' <<< "$params")
  mkdir -p "$work"
  slang --top "$top" -I "$repo/syn" $slang_params $files > "$work/shell_check.log" 2>&1 \
    || { cat "$work/shell_check.log" >&2; echo "synth: shell $shell_file does not elaborate" >&2; exit 1; }
  # Slang names the file relative to the working folder
  shell_warning="(^|/)$top\\.sv:[0-9]+:[0-9]+: warning"
  if grep -Eq "$shell_warning" "$work/shell_check.log"; then
    grep -E -A 2 "$shell_warning" "$work/shell_check.log" >&2
    echo "synth: shell $shell_file leaves a port of $unit open" >&2
    exit 1
  fi

  macros=$(awk '{ n = split($1, part, "/"); sub(/\.sv$/, "", part[n]); print part[n] }' \
    "$repo/rtl/common/macros.f")
  macro_lefs=""
  macro_libs=""
  for macro in $macros; do
    macro_lefs+="\$(PLATFORM_DIR)/lef/$macro.lef "
    macro_libs+="\$(PLATFORM_DIR)/lib/NLDM/$macro.lib "
  done

  # ----------------------------------------------------------------------------
  # Leaf blocks, synthesized once and black boxes in the unit
  # ----------------------------------------------------------------------------
  # A leaf used with several parameter sets is run once for each of them
  variants=()
  declare -A leaf_module leaf_params
  while read -r leaf_unit leaf_build leaf rest; do
    [[ $leaf_unit == "$unit" && ($leaf_build == all || $leaf_build == "$build") ]] || continue
    leaf_file=$(grep -l -E "^module $leaf\b" $files) \
      || { echo "synth: no source of leaf $leaf" >&2; exit 1; }
    variant=$leaf
    for assignment in $rest; do
      variant+="-${assignment/=/}"
    done
    variants+=("$variant")
    leaf_module[$variant]=$leaf
    leaf_params[$variant]="$(build_params "$leaf_file")$(tr '=' ' ' <<< "$rest")"
  done < <(grep -v '^#' "$repo/syn/leaves.txt")
  blackboxes=$(printf '%s\n' "${leaf_module[@]}" | sort -u | tr '\n' ' ')

  # ----------------------------------------------------------------------------
  # One flow run under a memory guard
  # ----------------------------------------------------------------------------
  run_flow() {
    local name=$1 design=$2 design_params=$3 blackboxes=$4
    local run=$work/$name
    rm -rf "$run"
    mkdir -p "$run"
    sed -e "s|@TOP@|$design|" \
        -e "s|@NICKNAME@|$name|" \
        -e "s|@FILES@|$files|" \
        -e "s|@INCLUDE_DIRS@|$repo/syn|" \
        -e "s|@PARAMS@|$design_params|" \
        -e "s|@BLACKBOXES@|$blackboxes|" \
        -e "s|@SDC@|$repo/syn/constraints.sdc|" \
        -e "s|@MACRO_LEFS@|$macro_lefs|" \
        -e "s|@MACRO_LIBS@|$macro_libs|" \
        "$repo/syn/config.mk.in" > "$run/config.mk"
    flow=(make --no-print-directory -f "$FLOW_HOME/Makefile"
          DESIGN_CONFIG="$run/config.mk" WORK_HOME="$run")

    local leader rss_kb peak_kb=0 stopped=0 status=0
    # The flow is asked for the netlist alone. Its database step cannot read
    # the parameters of a black-box instance, and the database is a layout input.
    local netlist=$run/results/asap7/$name/base/1_2_yosys.v
    setsid env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL /usr/bin/time -v -o "$run/time.txt" \
      "${flow[@]}" "$netlist" > "$run/flow.log" 2>&1 &
    leader=$!
    while kill -0 "$leader" 2> /dev/null; do
      # The group may end between the test above and ps, which then fails
      rss_kb=$(ps -o rss= -g "$leader" 2> /dev/null | awk '{ sum += $1 } END { print sum + 0 }') \
        || rss_kb=0
      (( rss_kb > peak_kb )) && peak_kb=$rss_kb
      if (( rss_kb > memory_limit_kb )); then
        echo "synth: $name stopped at $((rss_kb / 1024)) MB resident" >&2
        kill -- "-$leader" 2> /dev/null || true
        stopped=1
      fi
      sleep 2
    done
    wait "$leader" || status=$?
    (( stopped == 0 )) || exit 1
    if (( status != 0 )); then
      tail -n 30 "$run/flow.log" >&2
      echo "synth: flow failed for $name, see $run/flow.log" >&2
      exit 1
    fi
    echo "synth: $name done, $((peak_kb / 1024)) MB resident at most" >&2
  }

  # With ZM_TIMING_ONLY=1 the netlists of the last runs are timed again
  timing_only=${ZM_TIMING_ONLY:-0}
  mkdir -p "$work"
  rm -f "$work"/*.txt "$work"/*.rpt "$work"/*.log "$work"/*.v "$work"/*.lib
  for variant in "${variants[@]}"; do
    (( timing_only )) || run_flow "$variant" "${leaf_module[$variant]}" "${leaf_params[$variant]}" ""
  done
  (( timing_only )) || run_flow "$unit-$build" "$top" "$params" "$blackboxes"

  # ----------------------------------------------------------------------------
  # Slow-corner timing
  # ----------------------------------------------------------------------------
  # Each leaf is timed on its own for its internal paths, and the unit is timed
  # with a model of each leaf for every other path. Timing the joined netlist
  # of several million cells at once does not fit the machine.
  flow_of() {
    echo make --no-print-directory -f "$FLOW_HOME/Makefile" \
      DESIGN_CONFIG="$work/$1/config.mk" WORK_HOME="$work/$1"
  }
  lib_files=$(env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(flow_of "$unit-$build") print-LIB_FILES \
    | sed -n 's/^LIB_FILES: //p')
  run_sta() {
    local name=$1 script=$2
    shift 2
    env "$@" ZM_LIBS="$lib_files" ZM_SDC="$repo/syn/constraints.sdc" \
      /usr/bin/time -v -o "$work/$name.sta_time.txt" \
      sta -no_init -no_splash -exit "$repo/syn/$script" > "$work/$name.sta.log" 2>&1 \
      || { tail -n 30 "$work/$name.sta.log" >&2; echo "synth: timing of $name failed" >&2; exit 1; }
  }

  leaf_args=()
  bind_args=()
  models=""
  for variant in "${variants[@]}"; do
    leaf=${leaf_module[$variant]}
    cell=${variant//[^A-Za-z0-9_]/_}
    netlist=$work/$variant/results/asap7/$variant/base/1_2_yosys.v
    [[ -f $netlist ]] || { echo "synth: no netlist $netlist" >&2; exit 1; }
    run_sta "$cell" leaf_sta.tcl ZM_TOP="$leaf" ZM_NETLIST="$netlist" ZM_CELL="$cell" \
      ZM_MODEL="$work/$cell.lib" ZM_REPORT="$work/$cell.rpt"
    models+="$work/$cell.lib "
    leaf_args+=(--leaf "$cell" "$work/$variant/reports/asap7/$variant/base/synth_stat.txt"
      "$work/$variant/time.txt" "$work/$cell.rpt" "$work/$cell.sta_time.txt")
    bind_args+=(--leaf "$variant" "$leaf"
      "$(awk '{ for (i = 1; i < NF; i += 2) printf "%s=%s ", $i, $(i + 1) }' <<< "${leaf_params[$variant]}")")
  done

  results=$work/$unit-$build/results/asap7/$unit-$build/base
  python3 "$repo/syn/bind_leaves.py" --out "$work/netlist.v" --counts "$work/leaf_counts.txt" \
    "${bind_args[@]}" "$results/1_2_yosys.v"
  run_sta "$unit-$build" sta.tcl ZM_TOP="$top" ZM_NETLIST="$work/netlist.v" ZM_MODELS="$models" \
    ZM_REPORT="$work/timing.rpt"

  # ----------------------------------------------------------------------------
  # Summary
  # ----------------------------------------------------------------------------
  stat=$work/$unit-$build/reports/asap7/$unit-$build/base/synth_stat.txt
  python3 "$repo/syn/summary.py" --unit "$unit" --build "$build" --stat "$stat" \
    --time "$work/$unit-$build/time.txt" --timing "$work/timing.rpt" \
    --timing-time "$work/$unit-$build.sta_time.txt" \
    "${leaf_args[@]}" --leaf-counts "$work/leaf_counts.txt" --libs "$lib_files" > "$work/summary.txt" \
    || { rm -f "$work/summary.txt"; exit 1; }
  cat "$work/summary.txt"

  slack=$(awk '$1 == "worst_setup_slack_ps" { print $2 }' "$work/summary.txt")
  if awk -v slack="$slack" 'BEGIN { exit !(slack < 0) }'; then
    echo "synth: $unit-$build misses the clock by ${slack#-} ps" >&2
    exit 1
  fi
}

main "$@"; exit
