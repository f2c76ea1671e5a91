#!/usr/bin/env bash
# ============================================================================
# synth.sh : synthesize one unit and time it at the slow corner
# ============================================================================
set -euo pipefail

unit=${1:?unit name, e.g. zm_inv}
build=${2:-large}
memory_limit_kb=${ZM_MEMORY_LIMIT_KB:-12000000}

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

# Only the parameters that the shell declares are passed on
params=""
for assignment in $(awk '$1 == "param" { print $2 }' <<< "$entries"); do
  name=${assignment%%=*}
  if grep -Eq "parameter[^;]*\\b$name\\b" "$shell_file"; then
    params+="$name ${assignment#*=} "
  fi
done

macros=$(awk '{ n = split($1, part, "/"); sub(/\.sv$/, "", part[n]); print part[n] }' \
  "$repo/rtl/common/macros.f")
macro_lefs=""
macro_libs=""
for macro in $macros; do
  macro_lefs+="\$(PLATFORM_DIR)/lef/$macro.lef "
  macro_libs+="\$(PLATFORM_DIR)/lib/NLDM/$macro.lib "
done

# ----------------------------------------------------------------------------
# Flow configuration
# ----------------------------------------------------------------------------
mkdir -p "$work"
sed -e "s|@TOP@|$top|" \
    -e "s|@NICKNAME@|$unit-$build|" \
    -e "s|@FILES@|$files|" \
    -e "s|@INCLUDE_DIRS@|$repo/syn|" \
    -e "s|@PARAMS@|$params|" \
    -e "s|@SDC@|$repo/syn/constraints.sdc|" \
    -e "s|@MACRO_LEFS@|$macro_lefs|" \
    -e "s|@MACRO_LIBS@|$macro_libs|" \
    "$repo/syn/config.mk.in" > "$work/config.mk"

flow=(make --no-print-directory -f "$FLOW_HOME/Makefile"
      DESIGN_CONFIG="$work/config.mk" WORK_HOME="$work")

# ----------------------------------------------------------------------------
# Synthesis under a memory guard
# ----------------------------------------------------------------------------
rm -rf "$work/logs" "$work/objects" "$work/reports" "$work/results"
start=$(date +%s)
setsid env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL /usr/bin/time -v -o "$work/time.txt" "${flow[@]}" synth > "$work/flow.log" 2>&1 &
leader=$!
peak_kb=0
stopped=0
while kill -0 "$leader" 2> /dev/null; do
  rss_kb=$(ps -o rss= -g "$leader" 2> /dev/null | awk '{ sum += $1 } END { print sum + 0 }')
  (( rss_kb > peak_kb )) && peak_kb=$rss_kb
  if (( rss_kb > memory_limit_kb )); then
    echo "synth: $unit-$build stopped at $((rss_kb / 1024)) MB resident" >&2
    kill -- "-$leader" 2> /dev/null || true
    stopped=1
  fi
  sleep 2
done
status=0
wait "$leader" || status=$?
seconds=$(( $(date +%s) - start ))
(( stopped == 0 )) || exit 1
if (( status != 0 )); then
  tail -n 30 "$work/flow.log" >&2
  echo "synth: flow failed for $unit-$build, see $work/flow.log" >&2
  exit 1
fi

# ----------------------------------------------------------------------------
# Slow-corner timing of the netlist
# ----------------------------------------------------------------------------
lib_files=$(env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL "${flow[@]}" print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
results=$work/results/asap7/$unit-$build/base
ZM_TOP=$top ZM_NETLIST=$results/1_2_yosys.v ZM_SDC=$repo/syn/constraints.sdc \
  ZM_LIBS=$lib_files ZM_REPORT=$work/timing.rpt \
  sta -no_init -no_splash -exit "$repo/syn/sta.tcl" > "$work/sta.log" 2>&1 \
  || { tail -n 30 "$work/sta.log" >&2; echo "synth: timing failed" >&2; exit 1; }

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
stat=$work/reports/asap7/$unit-$build/base/synth_stat.txt
python3 "$repo/syn/summary.py" --unit "$unit" --build "$build" --stat "$stat" \
  --time "$work/time.txt" --timing "$work/timing.rpt" --seconds "$seconds" \
  --sampled-peak-kb "$peak_kb" | tee "$work/summary.txt"
