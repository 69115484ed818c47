#!/bin/sh
# flop_arrays.sh NETLIST [BITS]: register bits of a netlist by the array that holds them, largest
# first, for every array over BITS (4,096)
netlist=$1
limit=${2:-4096}
[ -s "$netlist" ] || { echo "flop_arrays: no netlist $netlist"; exit 1; }

# A register's name is its array's name with the element and bit indexes behind it, and a suffix
# that synthesis adds after a dollar sign.
list=$(awk -v limit="$limit" '
  NF == 3 && $3 == "(" { cells++ }
  $1 ~ /^(DFF|SDF|ASYNC_DFF)/ {
    name = $2
    sub(/^\\/, "", name)
    sub(/\$.*/, "", name)
    while (name ~ /\[[0-9]+\]$/) sub(/\[[0-9]+\]$/, "", name)
    bits[name]++
    total++
  }
  END {
    if (cells == 0) { print "flop_arrays: no cell found"; exit 1 }
    if (total == 0) { print "flop_arrays: no register found"; exit 0 }
    for (name in bits) if (bits[name] > limit) printf "%8d  %s\n", bits[name], name
    printf "%8d  register bits in all\n", total
  }' "$netlist")
status=$?
printf '%s\n' "$list" | sort -rn
exit $status
