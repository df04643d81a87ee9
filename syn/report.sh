#!/usr/bin/env bash
# Report of make synth, make pnr or make pnr-phase-spread, failing on any
# missing or unparsed figure
#   report.sh synth SYNTH_STAT TIMING_SLOW TIMING_FAST
#   report.sh pnr ROUTE_LOG TIMING_SLOW TIMING_FAST RUN [SPREAD_SLOW SPREAD_FAST]
#   report.sh spread SPREAD_SLOW SPREAD_FAST
set -u

mode=$1
status=0
if [ "$mode" = spread ]; then
  spread_slow=$2
  spread_fast=$3
else
  source_file=$2
  slow=$3
  fast=$4
  spread_slow=${6:-}
  spread_fast=${7:-}
fi

number='^-?[0-9]+(\.[0-9]+)?([eE][-+]?[0-9]+)?$'

# Prints "name value" and fails the report when value is not a number
figure() {
  if [[ "$2" =~ $number ]]; then
    printf '%-28s %s\n' "$1" "$2"
  else
    printf '%-28s MISSING\n' "$1"
    status=1
  fi
}

# Field 3 of the line "<corner> <key> <value>" in a timing file
timing_value() {
  awk -v key="$2" '$2 == key { print $3; exit }' "$1" 2>/dev/null
}

# Negative slack fails the layout, never the synthesis report
slack_check() {
  if [[ "$2" =~ $number ]] && awk -v slack="$2" 'BEGIN { exit !(slack < 0) }'; then
    echo "$1 is negative"
    [ "$mode" = pnr ] && status=1
  fi
}

# Constraint counts, the same at both corners. A count other than 0 fails
# the layout, never the synthesis report.
constraint_keys="inputs_without_min_delay inputs_without_max_delay outputs_without_min_delay
  outputs_without_max_delay unclocked_registers unconstrained_endpoints disc_flops_unbounded"

constraint_value() {
  local value
  value=$(timing_value "$slow" "$1")
  [ "$value" = "$(timing_value "$fast" "$1")" ] && echo "$value"
}

constraint_check() {
  local value
  value=$(constraint_value "$1")
  if [[ "$value" =~ $number ]] && [ "$value" != 0 ]; then
    echo "$1 is $value, not 0"
    [ "$mode" = pnr ] && status=1
  fi
}

# Phase spread of one corner from syn/phase_spread.tcl. Every channel has a
# row of sampling instants, of clock arrivals and of disc delays, rounded to
# 0.1 ps. Each sampling instant must be its clock arrival less its delay, and
# the spreads, the worst figures and the verdict are worked out again from
# the rows and must agree with the script's. Prints the worst sampling
# spread, the budget, the verdict, the worst channel and the same for the
# clock arrivals.
spread_check() {
  awk -v corner="$1" '
    function number(value) { return value ~ /^-?[0-9]+(\.[0-9]+)?$/ }
    function near(first, second, tolerance) {
      return first - second <= tolerance && second - first <= tolerance
    }
    $1 != corner { bad = 1; next }
    $2 ~ /^(sampling|clock|data)_channel$/ {
      kind = $2
      sub(/_channel$/, "", kind)
      channel = $3
      if (NF != 8 || (kind, channel) in spread) { bad = 1; next }
      for (field = 3; field <= 8; field++) {
        if (!number($field)) { bad = 1 }
      }
      low = $4; high = $4
      for (field = 4; field <= 7; field++) {
        figure[kind, channel, field - 4] = $field
        if ($field < low) { low = $field }
        if ($field > high) { high = $field }
      }
      if (!near(high - low, $8, 0.11)) { bad = 1 }
      spread[kind, channel] = $8
      if (!(kind in rows) || $8 > worst[kind]) { worst[kind] = $8 }
      rows[kind]++
      channels[channel] = 1
      next
    }
    $2 ~ /^(phase_spread_(channels|budget_ps|result)|(sampling|clock)_spread_worst_(ps|channel))$/ {
      if (NF != 3 || $2 in value) { bad = 1 }
      value[$2] = $3
      next
    }
    { bad = 1 }
    END {
      count = value["phase_spread_channels"]
      if (bad || count == 0) { exit 1 }
      if (rows["sampling"] != count || rows["clock"] != count || rows["data"] != count) { exit 1 }
      for (channel in channels) {
        if (!(("sampling", channel) in spread && ("clock", channel) in spread && ("data", channel) in spread)) {
          exit 1
        }
        for (phase = 0; phase < 4; phase++) {
          clock_less_data = figure["clock", channel, phase] - figure["data", channel, phase]
          if (!near(figure["sampling", channel, phase], clock_less_data, 0.16)) { exit 1 }
        }
      }
      kinds = split("sampling clock", checked)
      for (item = 1; item <= kinds; item++) {
        kind = checked[item]
        reported = value[kind "_spread_worst_ps"]
        if (!number(reported) || reported != worst[kind]) { exit 1 }
        if (spread[kind, value[kind "_spread_worst_channel"]] != worst[kind]) { exit 1 }
      }
      if (!number(value["phase_spread_budget_ps"])) { exit 1 }
      verdict = worst["sampling"] <= value["phase_spread_budget_ps"] ? "PASS" : "FAIL"
      if (value["phase_spread_result"] != verdict) { exit 1 }
      printf "%s %s %s %s %s %s\n", worst["sampling"], value["phase_spread_budget_ps"], verdict,
        value["sampling_spread_worst_channel"], worst["clock"], value["clock_spread_worst_channel"]
    }' "$2" 2>/dev/null
}

# Rows of one kind at one corner
spread_rows() {
  awk -v corner="$1" -v key="$2_channel" '$1 == corner && $2 == key {
    printf "  %-7s %7s %7s %7s %7s %7s %7s\n", corner, $3, $4, $5, $6, $7, $8
  }' "$3"
}

spread_section() {
  local corner file summary sampling_ok=1
  local -A worst_sampling budget verdict sampling_channel worst_clock clock_channel
  for corner in slow fast; do
    file=$spread_slow
    [ $corner = fast ] && file=$spread_fast
    if ! summary=$(spread_check $corner "$file") || [ -z "$summary" ]; then
      echo "Phase spread MISSING or inconsistent at $corner"
      status=1
      sampling_ok=0
      continue
    fi
    read -r worst_sampling[$corner] budget[$corner] verdict[$corner] sampling_channel[$corner] \
      worst_clock[$corner] clock_channel[$corner] <<< "$summary"
    [ "${verdict[$corner]}" = PASS ] || status=1
  done
  [ $sampling_ok = 1 ] || return

  echo "Sampling instant at each phase's flop, clock arrival less p x T/4 less the delay of disc (ps)"
  printf '  %-7s %7s %7s %7s %7s %7s %7s\n' corner channel phase0 phase1 phase2 phase3 spread
  spread_rows slow sampling "$spread_slow"
  spread_rows fast sampling "$spread_fast"
  for corner in slow fast; do
    echo "  worst at $corner: ${worst_sampling[$corner]} ps in channel ${sampling_channel[$corner]}, budget ${budget[$corner]} ps, ${verdict[$corner]}"
  done
  echo
  echo "Clock arrival at each phase's flop less p x T/4 (ps)"
  printf '  %-7s %7s %7s %7s %7s %7s %7s\n' corner channel phase0 phase1 phase2 phase3 spread
  spread_rows slow clock "$spread_slow"
  spread_rows fast clock "$spread_fast"
  for corner in slow fast; do
    echo "  worst at $corner: ${worst_clock[$corner]} ps in channel ${clock_channel[$corner]}"
  done
  echo
  echo "Delay of disc from its port to each phase's flop (ps)"
  printf '  %-7s %7s %7s %7s %7s %7s %7s\n' corner channel phase0 phase1 phase2 phase3 spread
  spread_rows slow data "$spread_slow"
  spread_rows fast data "$spread_fast"
}

# The phase spread alone
if [ "$mode" = spread ]; then
  spread_section
  exit $status
fi

paths() {
  local file=$1 delay=$2 count
  count=$(grep -c " $delay path " "$file" 2>/dev/null)
  if [ "${count:-0}" -lt 1 ]; then
    echo "  MISSING"
    status=1
    return
  fi
  awk -v delay="$delay" '$2 == delay && $3 == "path" {
    printf "  %8s  %s -> %s\n", $4, $5, $7
  }' "$file"
}

setup_slow=$(timing_value "$slow" setup_slack)
hold_slow=$(timing_value "$slow" hold_slack)
setup_fast=$(timing_value "$fast" setup_slack)
hold_fast=$(timing_value "$fast" hold_slack)

echo "Summary"
if [ "$mode" = synth ]; then
  # The last counts of a hierarchical stat are the whole design's
  cells=$(awk 'NF == 3 && $NF == "cells" { count = $1 } END { print count }' "$source_file" 2>/dev/null)
  area=$(awk '/Chip area for top module/ { print $NF; exit }' "$source_file" 2>/dev/null)
  macros=$(awk '/RM_IHPSG13_1P_1024x64_c2_bm_bist/ { count = $1 } END { print count }' "$source_file" 2>/dev/null)
  figure "cells" "$cells"
  figure "area_um2" "$area"
  figure "sram_macros" "$macros"
else
  drc=$(sed -n 's/.*Number of violations = \([0-9]*\).*/\1/p' "$source_file" 2>/dev/null | tail -n 1)
  unrouted=$(timing_value "$slow" unrouted_nets)
  figure "cells" "$(timing_value "$slow" cells)"
  for size in die_width_um die_height_um core_width_um core_height_um routed_nets; do
    figure "$size" "$(timing_value "$slow" $size)"
  done
  parasitics=$(constraint_value nets_without_parasitics)
  figure "unrouted_nets" "$unrouted"
  figure "nets_without_parasitics" "$parasitics"
  figure "route_drc_violations" "$drc"
  figure "flow_seconds" "$(awk '$2 == "flow_seconds" { print $3 }' "${5:-}" 2>/dev/null)"
  [ "${drc:-1}" = 0 ] || status=1
  [ "${unrouted:-1}" = 0 ] || status=1
  [ "${parasitics:-1}" = 0 ] || status=1
fi
figure "setup_slack_slow_ns" "$setup_slow"
figure "hold_slack_fast_ns" "$hold_fast"
figure "setup_slack_fast_ns" "$setup_fast"
figure "hold_slack_slow_ns" "$hold_slow"
for key in $constraint_keys; do
  figure "$key" "$(constraint_value "$key")"
done
figure "disc_flops_bounded" "$(constraint_value disc_flops_bounded)"
if [ -n "$spread_slow" ]; then
  figure "sampling_spread_slow_ps" "$(timing_value "$spread_slow" sampling_spread_worst_ps)"
  figure "sampling_spread_fast_ps" "$(timing_value "$spread_fast" sampling_spread_worst_ps)"
  figure "clock_spread_slow_ps" "$(timing_value "$spread_slow" clock_spread_worst_ps)"
  figure "clock_spread_fast_ps" "$(timing_value "$spread_fast" clock_spread_worst_ps)"
fi
if [ "$mode" = synth ]; then
  for corner in fast slow; do
    file=$fast
    [ $corner = slow ] && file=$slow
    figure "hold_cells_added_$corner" "$(timing_value "$file" hold_cells_added)"
    figure "hold_slack_${corner}_repaired_ns" "$(timing_value "$file" hold_slack_repaired)"
    figure "setup_slack_${corner}_repaired_ns" "$(timing_value "$file" setup_slack_after_hold_repair)"
  done
fi
echo

slack_check "setup slack at slow" "$setup_slow"
slack_check "hold slack at fast" "$hold_fast"
slack_check "setup slack at fast" "$setup_fast"
slack_check "hold slack at slow" "$hold_slow"
for key in $constraint_keys; do
  constraint_check "$key"
done
if [ "$mode" = synth ]; then
  slack_check "hold slack at fast after hold repair" "$(timing_value "$fast" hold_slack_repaired)"
  slack_check "hold slack at slow after hold repair" "$(timing_value "$slow" hold_slack_repaired)"
fi

if [ "$mode" = synth ]; then
  echo "Cells per unit"
  if ! awk -f "$(dirname "$0")/units.awk" "$source_file"; then
    echo "  MISSING"
    status=1
  fi
  echo
fi

echo "Worst setup slack per unit at slow (ns)"
if grep -q " unit_setup_slack " "$slow" 2>/dev/null; then
  awk '$2 == "unit_setup_slack" { printf "  %8s  %s\n", $4, $3 }' "$slow"
else
  echo "  MISSING"
  status=1
fi
echo

echo "Worst setup paths at slow (slack ns, start -> end)"
paths "$slow" max
echo
echo "Worst hold paths at fast (slack ns, start -> end)"
paths "$fast" min

if [ -n "$spread_slow" ]; then
  echo
  spread_section
fi

exit $status
