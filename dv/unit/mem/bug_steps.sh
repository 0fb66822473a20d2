# Shared steps of the deliberate test bugs of the memory pipe, sourced by tie_bugs.sh and reclaim_bugs.sh
# The caller sets root, build, sim and label.

# Copy one file of rtl/mem into the bug's folder and replace one text in the copy
plant() {
  mkdir -p "$build/$1"
  cp "$root/rtl/mem/$2" "$build/$1/$2"
  python3 - "$build/$1/$2" "$3" "$4" <<'PY'
import sys
path, old, new = sys.argv[1:4]
text = open(path).read()
if text.count(old) != 1:
    sys.exit(f"{path}: the text to replace is not there exactly once")
open(path, "w").write(text.replace(old, new))
PY
}

# Run the testbench on the copy at the given sub-core count (two by default) and keep its log
run() {
  local files=""
  for f in rtl/pkg/ksc_isa_pkg.sv rtl/pkg/ksc_pkg.sv rtl/common/ksc_age_matrix.sv rtl/common/ksc_ram_1r1w.sv \
           rtl/macros/fakeregfile_128x64.sv $(cat "$root/rtl/mem/mem.f") dv/unit/mem/tb_ksc_mem_pipe.sv; do
    if [ "$f" = "rtl/mem/$2" ]; then files="$files $build/$1/$2"; else files="$files $root/$f"; fi
  done
  (cd "$build/$1" && $sim -I "$root/rtl/include" $files --top tb_ksc_mem_pipe -G SubCores=${3:-2} --seed 1 \
     > run.log 2>&1)
  echo $? > "$build/$1/rc"
}

# Count a bug caught when the run fails with the message of its check
status=0
check() {
  if [ "$(cat "$build/$1/rc")" != 0 ] && grep -q "$2" "$build/$1/run.log"; then
    echo "$label: $1 caught ($2)"
  else
    echo "$label: $1 NOT caught by \"$2\", see $build/$1/run.log"
    status=1
  fi
}
