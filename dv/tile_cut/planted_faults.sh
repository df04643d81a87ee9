#!/bin/bash
# Deliberate test bugs for tile_cut_one_way, each applied to a copy of the committed tree, never to dv/ or rtl/ itself
set -u
root=$(git rev-parse --show-toplevel)
work=$root/build/planted
tree=$work/tree
file=dv/tile_cut/nbk_tile_cut.svh
jobs=${JOBS:-2}

# name @@ old line @@ new line
faults=(
  "count_minus_abort@@  r.lost = r.pkt_out - r.pkt_in;@@  r.lost = r.pkt_out - r.pkt_in - r.aborts;"
  "no_hold@@32'(model.regs[c][NBK_REG_ROUTE][3:0]) | 32'h100));@@32'(model.regs[c][NBK_REG_ROUTE][3:0]) | 32'h000));"
  "no_fifo_wait@@    read_reg(r.parent, port_reg(r.port, NBK_PREG_FIFO_LEVEL), value);@@    value = 0;"
)

rm -rf "$tree"
mkdir -p "$tree"
git -C "$root" archive HEAD | tar -x -C "$tree"
cp "$tree/$file" "$work/original.svh"

status=0
for fault in "${faults[@]}"; do
  name=${fault%%@@*}
  rest=${fault#*@@}
  old=${rest%%@@*}
  new=${rest#*@@}
  cp "$work/original.svh" "$tree/$file"

  # The old text must be on exactly one line
  if [ "$(grep -c -F -- "$old" "$tree/$file")" != 1 ]; then
    echo "planted: $name NOT APPLIED, old text not found once"
    status=1
    continue
  fi
  OLD="$old" NEW="$new" python3 -c '
import os, sys
path = sys.argv[1]
text = open(path).read()
open(path, "w").write(text.replace(os.environ["OLD"], os.environ["NEW"], 1))
' "$tree/$file"

  (cd "$tree" && make test JOBS="$jobs" T=tile_cut_one_way) > "$work/$name.make.log" 2>&1
  log=$tree/build/test/tile_cut_one_way.log
  if grep -q "^build: tile_2x2_8 FAILED" "$work/$name.make.log" || [ ! -f "$log" ]; then
    echo "planted: $name BUILD-ERROR, not a kill"
    status=1
  elif grep -q "TEST FAILED\|ERROR watchdog" "$log"; then
    echo "planted: $name KILLED"
    grep -m 3 "ERROR" "$log"
  elif grep -q "TEST PASSED" "$log"; then
    echo "planted: $name SURVIVED"
    status=1
  else
    echo "planted: $name NO VERDICT (crash or time-out), not a kill"
    status=1
  fi
  cp "$log" "$work/$name.log" 2>/dev/null
  rm -f "$log"
done
cp "$work/original.svh" "$tree/$file"
exit $status
