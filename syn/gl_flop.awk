# Prints the netlist path of bit 0 of a register inside an RTL instance path,
# relative to the top module, for a hierarchical reference.
# Flattened submodules leave dots in instance names, so paths are compared
# whole and every name is written escaped.

# MODULES AND INSTANCES
/^module / {
  module = $2
  sub(/\(.*/, "", module)
  sub(/^\\/, "", module)
  next
}

/^  [^ ]+ +[^ ]+ +\($/ {
  type = $1
  name = $2
  sub(/^\\/, "", type)
  sub(/^\\/, "", name)
  count[module]++
  cell_type[module, count[module]] = type
  cell_name[module, count[module]] = name
}

# PATH WALK
# Flop cells are named after their register, with the bit index for a vector.
function bit_zero(name) {
  sub(/\$.*/, "", name)
  return name == register || name == register "[0]"
}

function path_of(target, above) {
  if (!(target in parent)) return ""
  above = path_of(parent[target])
  return (above == "" ? "" : above ".") instance[target]
}

END {
  for (owner in count)
    for (entry = 1; entry <= count[owner]; entry++)
      if (cell_type[owner, entry] in count) {
        parent[cell_type[owner, entry]] = owner
        instance[cell_type[owner, entry]] = cell_name[owner, entry]
      }

  found = 0
  for (owner in count) {
    if (path_of(owner) != rtl_path) continue
    for (entry = 1; entry <= count[owner] && !found; entry++)
      if (cell_type[owner, entry] ~ /^DFF.*QN/ && bit_zero(cell_name[owner, entry])) {
        line = "\\" cell_name[owner, entry] " .IQN"
        for (level = owner; level in parent; level = parent[level])
          line = "\\" instance[level] " ." line
        print line
        found = 1
      }
  }
  if (!found) {
    print "no flop of " register " under " rtl_path > "/dev/stderr"
    exit 1
  }
}
