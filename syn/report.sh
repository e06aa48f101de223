#!/bin/sh
# One row per synthesized design: cells, area (um2), worst setup slack and TNS (ps) at SS, worst setup and hold slack at FF
# Usage: report.sh BUILD DESIGN...
build=$1
shift
printf '%-8s %7s %9s %9s %11s %9s %11s  %s\n' design cells area setup_ss tns_ss setup_ff hold_ff "worst path (SS)"
status=0
for design in "$@"; do
  stat=$build/$design/reports/asap7/$design/base/synth_stat.txt
  ss=$build/$design/sta_SS.log
  ff=$build/$design/sta_FF.log
  if [ ! -f "$stat" ] || [ ! -f "$ss" ] || [ ! -f "$ff" ]; then
    echo "$design: missing report"
    status=1
    continue
  fi
  cells=$(awk '/ cells$/ {c = $1; a = $2} END {print c}' "$stat")
  area=$(awk '/Chip area for (top )?module/ {a = $NF} END {print a}' "$stat")
  wns_ss=$(awk '/^worst slack max/ {print $4}' "$ss")
  tns_ss=$(awk '/^tns max/ {print $3}' "$ss")
  wns_ff=$(awk '/^worst slack max/ {print $4}' "$ff")
  hold_ff=$(awk '/^worst slack min/ {print $4}' "$ff")
  from=$(awk '/^Startpoint:/ {print $2; exit}' "$ss")
  to=$(awk '/^Endpoint:/ {print $2; exit}' "$ss")
  if [ -z "$cells" ] || [ -z "$wns_ss" ] || [ -z "$tns_ss" ] || [ -z "$wns_ff" ] || [ -z "$hold_ff" ]; then
    echo "$design: unparsed report"
    status=1
    continue
  fi
  printf '%-8s %7s %9s %9s %11s %9s %11s  %s -> %s\n' "$design" "$cells" "$area" "$wns_ss" "$tns_ss" "$wns_ff" "$hold_ff" "$from" "$to"
done

# Paths between units, from the hierarchical pv_top run
for design in "$@"; do
  [ "$design" = pv_top ] || continue
  ss=$build/$design/sta_SS.log
  [ -f "$ss" ] || continue
  if grep -q '^CROSS [-0-9.]* ' "$ss"; then
    echo "worst paths between units at SS: slack (ps), unit -> unit, startpoint -> endpoint"
    grep '^CROSS ' "$ss" | cut -d' ' -f2-
  else
    echo "$design: no paths between units in $ss"
    status=1
  fi
done
exit $status
