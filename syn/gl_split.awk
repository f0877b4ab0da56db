# Splits the netlist for Verilator. Every instance of the top module whose
# subtree holds at least minimum cells becomes a block of its own, and its
# modules go to one file each under directory/modules. The top module and
# the rest go to directory/top.v, where each block instance names its
# wrapper instead. The netlist is read twice.
# Modules are renamed gl_module_<n>, because Verilator replaces long names
# by a hash and then no longer finds the file of the module by its name.

# FIRST PASS
FNR == NR && /^module / {
  module = $2
  sub(/\(.*/, "", module)
  sub(/^\\/, "", module)
  short[module] = sprintf("gl_module_%d", ++modules)
  next
}

FNR == NR && /^  [^ ]+ +[^ ]+ +\($/ {
  type = $1
  sub(/^\\/, "", type)
  if (type ~ /_ASAP7_75t_R$/) cells[module]++
  else {
    count[module]++
    child[module, count[module]] = type
  }
  next
}

FNR == NR {
  next
}

# BLOCK CHOICE
function subtree(name, entry, total) {
  total = cells[name]
  for (entry = 1; entry <= count[name]; entry++) total += subtree(child[name, entry])
  return total
}

function mark(name, entry) {
  inside[name] = 1
  for (entry = 1; entry <= count[name]; entry++) mark(child[name, entry])
}

FNR == 1 {
  for (name in count) for (entry = 1; entry <= count[name]; entry++) used[child[name, entry]] = 1
  for (name in count) if (!(name in used)) top = name
  for (entry = 1; entry <= count[top]; entry++) {
    name = child[top, entry]
    if (name in library || subtree(name) < minimum) continue
    library[name] = sprintf("gl_block_%d", ++blocks)
    printf "%s %s\n", library[name], short[name] > (directory "/blocks.txt")
    mark(name)
  }
  file = ""
}

# SECOND PASS
/^module / {
  module = $2
  sub(/\(.*/, "", module)
  sub(/^\\/, "", module)
  file = module in inside ? directory "/modules/" short[module] ".v" : directory "/top.v"
  if (module != top) sub(/^module [^ (]+/, "module " short[module])
}

/^  [^ ]+ +[^ ]+ +\($/ {
  type = $1
  sub(/^\\/, "", type)
  if (type in library && file == directory "/top.v") sub(/^  [^ ]+/, "  " library[type])
  else if (type in short) sub(/^  [^ ]+/, "  " short[type])
}

file != "" {
  print > file
}

/^endmodule/ {
  if (file != directory "/top.v") close(file)
  file = ""
}
