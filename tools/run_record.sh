#!/usr/bin/env bash
# usage: tools/run_record.sh BUILD MAKE_LOG COMMIT DATE > tools/runs/pnr_BUILD.txt
set -eu -o pipefail

build=$1
make_log=$2
commit=$3
date=$4

work=build/pnr/$build
reports=$work/reports/asap7/$build/base
logs=$work/logs/asap7/$build/base

# Every excerpt must exist, so a missing report stops the record.
need() {
	[[ -f $1 ]] || { echo "run_record: missing $1" >&2; exit 1; }
}
need "$make_log"
need "$reports/6_signoff.txt"
need "$reports/5_route_drc.rpt"
need "$reports/6_finish.rpt"
need "$logs/5_2_route.log"
need "$work/eq/final.out"

echo "Layout of $build, run on $date at commit $commit"
echo "This file was written by tools/run_record.sh from the reports of make pnr."

# netlist runs of the build, as in tools/flow.mk
case $build in
	sacq_small) runs="smoke one_row" ;;
	sacq_trk) runs="trk_tr02_tick trk_hit_drops" ;;
	*) runs="" ;;
esac
steps="^pnr (synth|reference|layout|eqcheck) $build:|^layout $build:"
[[ -z $runs ]] || steps="$steps|^pnr gates (${runs// /|}):"

echo
echo "make pnr, step times and verdicts"
grep -E "$steps" "$make_log"

echo
echo "$reports/6_signoff.txt, macro lines counted by master"
grep -v '^macro ' "$reports/6_signoff.txt"
grep '^macro ' "$reports/6_signoff.txt" | awk '{ print $3 }' | sort | uniq -c | awk '{ print "macro " $2 " x" $1 }'

echo
echo "$reports/5_route_drc.rpt: $(grep -c . "$reports/5_route_drc.rpt" || true) lines"
echo "$logs/5_2_route.log, last violation count of the router"
grep 'Number of violations' "$logs/5_2_route.log" | tail -n 1

echo
echo "$reports/6_finish.rpt, worst slack and the Macro rows of report_power (watts)"
sed -n '/^finish report_worst_slack$/,/^=====/p' "$reports/6_finish.rpt" | grep '^worst slack'
sed -n '/^finish report_power$/,/^=====/p' "$reports/6_finish.rpt" | grep -E '^(Corner:|Group|Macro )'

echo
echo "$work/eq/final.out, verdict"
grep 'Verdict:' "$work/eq/final.out"

if [[ -n $runs ]]; then
	echo
	echo "netlist runs, closing lines of sim.log"
	for run in $runs; do
		need "build/pnr/gates/$run/sim.log"
		echo "$run:"
		grep -E 'PASSED|FAILED|^tb_gate_check:|^tb_trk_gates:|^tb_trk: dumps' "build/pnr/gates/$run/sim.log" | tail -n 3
	done
fi
