# Port bits of one module of a netlist

# Find the module
$1 == "module" && index($2, top "(") == 1 { inside = 1; next }
$1 == "module" && $2 == top { inside = 1; next }
!inside { next }
$1 == "endmodule" { exit }

# Count the bits of each declaration
$1 == "input" || $1 == "output" || $1 == "inout" {
  line = $0
  sub(/;.*/, "", line)
  if (match(line, /\[[0-9]+:[0-9]+\]/)) {
    split(substr(line, RSTART + 1, RLENGTH - 2), range, ":")
    width = range[1] - range[2]
    if (width < 0) width = -width
    width += 1
    sub(/.*\]/, "", line)
  } else {
    width = 1
    sub(/^ *(input|output|inout) +/, "", line)
  }
  bits += width * split(line, names, ",")
}

END { if (bits > 0) print bits }
