# Draws of each F and D opcode over the generated fp programs, failing on any opcode drawn too rarely

BEGIN {
  count_of_list = split(opcodes, list, " ")
  for (i = 1; i <= count_of_list; i++) draws[list[i]] = 0
}

($1 in draws) { draws[$1]++ }

END {
  missing = ""
  rare = ""
  fewest = -1
  for (i = 1; i <= count_of_list; i++) {
    opcode = list[i]
    printf "%-12s %d\n", opcode, draws[opcode] > table
    if (draws[opcode] == 0) missing = missing " " opcode
    else if (draws[opcode] < minimum) rare = rare " " opcode " (" draws[opcode] ")"
    if (fewest < 0 || draws[opcode] < fewest) {
      fewest = draws[opcode]
      rarest = opcode
    }
  }
  if (count_of_list == 0 || FNR == 0) {
    print "FAIL gen-fp-gaps: no opcode list or no program read"
    exit 1
  }
  if (missing != "" || rare != "") {
    printf "FAIL gen-fp-gaps: never drawn:%s; drawn fewer than %d times:%s\n", (missing == "" ? " none" : missing),
      minimum, (rare == "" ? " none" : rare)
    exit 1
  }
  printf "PASS gen-fp-gaps: all %d F and D opcodes drawn, the rarest (%s) %d times, minimum %d\n", count_of_list,
    rarest, fewest, minimum
}
