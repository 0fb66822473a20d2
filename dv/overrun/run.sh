#!/usr/bin/env bash
# Budget overrun test bug
#
# Copies the tree, lets the scheduler's first stage count a partition in budget up to its budget
# plus one, and runs the isolation tests and one deep random seed on the copy. This is a deliberate
# test bug on a copy only. Each run must fail with a budget error of the window checker.
set -u

top=$(git rev-parse --show-toplevel)
copy=${OVERRUN_DIR:-$top/build/overrun/tree}
jobs=${JOBS:-2}
tests=${OVERRUN_TESTS:-"isolation isolation_control isolation_mixed reclaim isolation_reclaim_mem isolation_bank_load deep_random_1"}
file=rtl/sched/ksc_scheduler.sv
line="in_budget_d[p] = (used[p] < UsedW'(budget_s1_q[p]));"
bug="in_budget_d[p] = (used[p] < UsedW'(budget_s1_q[p]) + UsedW'(1));"

# Copy the tree without its build folder
echo "== copying the tree to $copy"
rm -rf "$copy"
mkdir -p "$copy"
(cd "$top" && git ls-files -z --cached --others --exclude-standard | grep -zv '^build/' |
  xargs -0 cp --parents -t "$copy")

# Apply the test bug to the one compare
found=$(grep -cF "$line" "$copy/$file")
if [ "$found" != 1 ]; then
  echo "FAIL the budget compare was found $found times in $file, expected once"
  exit 1
fi
sed -i "s/$(printf '%s' "$line" | sed 's/[][\.*^$/]/\\&/g')/$(printf '%s' "$bug" | sed 's/[&/\]/\\&/g')/" "$copy/$file"
echo "== test bug applied to $file:"
grep -nF "$bug" "$copy/$file" || { echo "FAIL the test bug did not apply"; exit 1; }

# Run every test on the copy; a run counts as caught only when it fails on a window budget error
echo "== running $tests"
# Name the copy's own build folders, so that a BUILD or TB_BUILD given to the calling make cannot send
# the logs elsewhere
make -C "$copy" --no-print-directory -k -j"$jobs" BUILD=build TB_BUILD=build/tb \
  $(printf 'test-top-%s ' $tests) > "$copy/overrun.log" 2>&1
missed=0
for t in $tests; do
  log=$copy/build/tb/$t.log
  rc=$(cat "$copy/build/tb/$t.rc" 2>/dev/null || echo none)
  budget=$(grep -c "issues within budget" "$log" 2>/dev/null)
  if [ ! -f "$log" ] || ! grep -q "^TEST \|^FATAL" "$log"; then
    echo "  MISSED $t: no test result (build error or crash, see $log)"; missed=1
  elif [ "$rc" != 0 ] && [ "${budget:-0}" -gt 0 ]; then
    echo "  CAUGHT $t: exit $rc, $budget budget errors, first: $(grep -m1 "issues within budget" "$log" | sed 's/^.*ERROR: [^ ]* //')"
  else
    echo "  MISSED $t: exit $rc, $budget budget errors"; missed=1
  fi
done
exit $missed
