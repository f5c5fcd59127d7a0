#!/usr/bin/env bash
# Timing report summary

set -euo pipefail

usage() {
  echo "usage: $0 [--require-met] [--groups N] REPORT..." >&2
  exit 2
}

require_met=0
group_limit=15
while [[ $# -gt 0 ]]; do
  case "$1" in
    --require-met) require_met=1; shift ;;
    --groups) group_limit="$2"; shift 2 ;;
    -*) usage ;;
    *) break ;;
  esac
done
[[ $# -gt 0 ]] || usage

status=0

fail() {
  echo "timing_summary: FAIL: $*"
  status=1
}

# Print the body of one section
section_body() {
  awk -v name="$2" '
    /^== / { inside = (substr($0, 4) == name); next }
    inside && NF { print }
  ' "$1"
}

has_section() {
  grep -qxF "== $2" "$1"
}

summary_value() {
  section_body "$1" summary | awk -v key="$2" '$1 == key { print $2; found = 1 } END { exit !found }'
}

is_number() {
  [[ "$1" =~ ^-?[0-9]+(\.[0-9]+)?$ ]]
}

for report in "$@"; do
  echo "timing_summary: reading $report"
  if [[ ! -s "$report" ]]; then
    fail "$report is missing or empty"
    continue
  fi

  # Check the frame
  missing=0
  for name in summary macros blocks "unsynchronized crossings" unconstrained end; do
    if ! has_section "$report" "$name"; then
      fail "$report has no '$name' section"
      missing=1
    fi
  done
  [[ $missing -eq 0 ]] || continue

  declare -A info=()
  for key in unit stage cells flops macros area_um2 macro_area_um2; do
    if ! info[$key]=$(summary_value "$report" "$key"); then
      fail "$report summary has no $key"
      missing=1
    fi
  done
  [[ $missing -eq 0 ]] || continue

  # Pick the checks each stage must have
  case "${info[stage]}" in
    synth | stitched)
      checks=("WC setup")
      if ! has_section "$report" "reset-driven paths"; then
        fail "$report has no 'reset-driven paths' section"
        continue
      fi
      ;;
    final | retime) checks=("WC setup" "BC setup" "WC hold" "BC hold") ;;
    *) fail "$report has unknown stage '${info[stage]}'"; continue ;;
  esac

  echo
  echo "Unit ${info[unit]}, stage ${info[stage]}: ${info[cells]} cells (${info[flops]} flops), ${info[macros]} macros, ${info[area_um2]} um2 (${info[macro_area_um2]} um2 in macros)"

  # Check the macro table against the macro count
  macro_rows=$(section_body "$report" macros | awk -F'|' 'NR > 1 && NF == 5')
  memory_bits=$(section_body "$report" macros | awk '$1 == "memory_bits" { print $2 }')
  listed=$(awk -F'|' '{ total += $2 } END { print total + 0 }' <<<"$macro_rows")
  if ! is_number "$memory_bits" || [[ "$listed" != "${info[macros]}" ]]; then
    fail "$report has an unreadable 'macros' section ($listed macros listed, ${info[macros]} counted)"
    continue
  fi
  if [[ -n "$macro_rows" ]]; then
    echo "Macros (type | count | words | bits | memory bits):"
    sed 's/^/  /' <<<"$macro_rows"
  fi
  echo "Memory in macros: $memory_bits bits"

  # List the cells of each block
  # A flat netlist keeps the block names of its flops only, so most of its cells fall to the top.
  block_rows=$(section_body "$report" blocks | tail -n +2)
  block_cells=$(awk -F'|' '{ total += $2 } END { print total + 0 }' <<<"$block_rows")
  if [[ -z "$block_rows" || "$block_cells" != "${info[cells]}" ]]; then
    fail "$report has an unreadable 'blocks' section ($block_cells cells listed, ${info[cells]} counted)"
    continue
  fi
  echo "Blocks (name | cells | flops | macros | area um2):"
  sed 's/^/  /' <<<"$block_rows"
  echo
  printf '%-10s %-6s %12s %14s %10s\n' corner check "WNS (ps)" "TNS (ps)" failing

  for check in "${checks[@]}"; do
    for part in "slack" "named paths" "worst paths" "worst register paths" "failing groups" "path detail"; do
      if ! has_section "$report" "$part $check"; then
        fail "$report has no '$part $check' section"
        missing=1
      fi
    done
    [[ $missing -eq 0 ]] || break

    body=$(section_body "$report" "slack $check")
    wns=$(awk '$1 == "wns_ps" { print $2 }' <<<"$body")
    tns=$(awk '$1 == "tns_ps" { print $2 }' <<<"$body")
    failing=$(awk '$1 == "failing_endpoints" { print $2 }' <<<"$body")
    if ! is_number "$wns" || ! is_number "$tns" || ! is_number "$failing"; then
      fail "$report has an unreadable 'slack $check' section"
      missing=1
      break
    fi

    read -r corner kind <<<"$check"
    printf '%-10s %-6s %12s %14s %10s\n' "$corner" "$kind" "$wns" "$tns" "$failing"

    if [[ $require_met -eq 1 ]] && awk -v slack="$wns" 'BEGIN { exit !(slack < 0) }'; then
      fail "${info[unit]} $check slack is $wns ps"
    fi
  done
  [[ $missing -eq 0 ]] || continue

  # Check the routing of a finished unit
  if [[ "${info[stage]}" == final || "${info[stage]}" == retime ]]; then
    if ! has_section "$report" routing; then
      fail "$report has no 'routing' section"
      continue
    fi
    body=$(section_body "$report" routing)
    routed=$(awk '$1 == "routed" { print $2 }' <<<"$body")
    violations=$(awk '$1 == "drc_violations" { print $2 }' <<<"$body")
    if [[ "$routed" != 1 ]]; then
      fail "${info[unit]} has unrouted nets"
    fi
    if ! is_number "$violations" || [[ "$violations" != 0 ]]; then
      fail "${info[unit]} has '$violations' router DRC violations"
    fi
    echo "Routing: routed=$routed, DRC violations=$violations"
  fi

  # List the worst paths and failing register groups
  for check in "${checks[@]}"; do
    echo
    echo "Worst paths, $check (slack ps | logic depth | start | end):"
    rows=$(section_body "$report" "worst paths $check" | tail -n +2)
    if [[ -z "$rows" ]]; then
      fail "$report lists no worst path for $check"
    fi
    sed 's/^/  /' <<<"$rows"

    echo "Worst register-to-register paths, $check:"
    section_body "$report" "worst register paths $check" | tail -n +2 | sed 's/^/  /'

    named=$(section_body "$report" "named paths $check" | tail -n +2)
    if [[ -n "$named" ]]; then
      echo "Named path groups, $check (slack ps | logic depth | group | start | end):"
      sed 's/^/  /' <<<"$named"
    fi

    groups=$(section_body "$report" "failing groups $check" | tail -n +2)
    if [[ -n "$groups" ]]; then
      count=$(wc -l <<<"$groups")
      echo "Failing register groups, $check, $count in all (worst slack ps | endpoints | max depth | start | end):"
      head -n "$group_limit" <<<"$groups" | sed 's/^/  /'
      if [[ $count -gt $group_limit ]]; then
        echo "  ... $((count - group_limit)) more in $report"
      fi
    fi
  done

  # List the units and the worst paths between them in the stitched top
  if [[ "${info[stage]}" == stitched ]]; then
    unit_rows=$(section_body "$report" units | tail -n +2)
    unit_cells=$(awk -F'|' '{ total += $2 } END { print total + 0 }' <<<"$unit_rows")
    if [[ -z "$unit_rows" || "$unit_cells" != "${info[cells]}" ]]; then
      fail "$report has an unreadable 'units' section ($unit_cells cells listed, ${info[cells]} counted)"
    else
      echo
      echo "Units (name | cells | flops | macros | area um2):"
      sed 's/^/  /' <<<"$unit_rows"
    fi

    boundary=$(section_body "$report" "unit boundary paths WC setup" | tail -n +2)
    if [[ -z "$boundary" ]]; then
      fail "$report lists no path between units"
    else
      echo
      echo "Worst paths between units, WC setup (slack ps | logic depth | start unit | end unit | start | end):"
      sed 's/^/  /' <<<"$boundary"
    fi
  fi

  # Name the paths that wait for a buffered reset
  if [[ "${info[stage]}" != final && "${info[stage]}" != retime ]]; then
    reset_paths=$(section_body "$report" "reset-driven paths" | tail -n +2)
    if [[ -n "$reset_paths" ]]; then
      echo "Paths through reset nets, timed after layout (unbuffered slack ps | start | end):"
      sed 's/^/  /' <<<"$reset_paths"
    fi
  fi

  # Reject unexcepted crossings and unconstrained endpoints
  crossings=$(section_body "$report" "unsynchronized crossings")
  if [[ -n "$crossings" ]]; then
    fail "${info[unit]} has clock crossings outside the synchronizers:"
    sed 's/^/  /' <<<"$crossings"
  fi

  unconstrained=$(section_body "$report" unconstrained)
  if [[ -n "$unconstrained" ]]; then
    fail "${info[unit]} has unconstrained endpoints or missing port delays:"
    head -n 20 <<<"$unconstrained" | sed 's/^/  /'
  fi
  unset info
done

if [[ $status -eq 0 ]]; then
  echo "timing_summary: all reports complete"
fi
exit $status
