# Usage: awk -v stages=DIR -f tools/stages_check.awk DIR/ladder.txt NETLIST.v
# eqcheck takes stages that do not fit the netlist as hints that do not serve, and then leaves
# every register that synthesis dropped or joined without a partner, so they are checked first.

# LADDER
FNR == NR {
  if ($0 ~ /^#/) {
    next
  }
  fields = split($0, field, "\t")
  if (field[1] == "stage") {
    stage_count++
    if ((getline line < (stages "/" field[3])) < 0) {
      print "stages_check: missing stage " field[3] " in " stages
      faults++
    }
    close(stages "/" field[3])
  } else if (field[1] == "array") {
    next
  } else if (fields != 6) {
    print "stages_check: ladder line " FNR " is cut short: " $0
    faults++
  } else if (field[2] == "kept") {
    kept[field[3]] = 1
    kept_count++
  }
  next
}

# NETLIST
# A register cell is named after its source with the kind of flip-flop behind it ($_DFF_PN0_)
$2 ~ /^\\.*\$_[A-Z0-9_]*_$/ {
  name = substr($2, 2)
  if (name in kept) {
    found[name] = 1
  } else {
    if (extra < 5) {
      print "stages_check: register " name " of the netlist is not in the ladder"
    }
    extra++
  }
}

/^endmodule/ {
  netlist_end = 1
}

END {
  if (stage_count == 0) {
    print "stages_check: the ladder names no stage"
    faults++
  }
  if (!netlist_end) {
    print "stages_check: the netlist has no endmodule"
    faults++
  }
  missing = 0
  for (name in kept) {
    if (!(name in found)) {
      if (missing < 5) {
        print "stages_check: register " name " of the ladder is not in the netlist"
      }
      missing++
    }
  }
  if (extra + missing > 0) {
    print "stages_check: " extra " registers of the netlist and " missing " of the ladder have no match"
    faults++
  }
  if (faults > 0) {
    exit 1
  }
  print "stages_check: " stage_count " stages, " kept_count " registers match the netlist"
}
