# A file counts as testbench code (cold) when most of its text lies in coroutines, because
# Verilator makes coroutines only of processes that wait.
function read(name,   path, line, bytes, coroutine, in_coroutine) {
  path = name ".cpp"
  while ((getline line < path) > 0) {
    bytes += length(line) + 1
    if (line ~ /^[A-Za-z].*\) \{$/) in_coroutine = line ~ /^VlCoroutine /
    if (in_coroutine) coroutine += length(line) + 1
  }
  close(path)
  size[name] = bytes
  return 2 * coroutine > bytes
}

function add(kind, name) {
  if (!(kind in count) || filled[kind] + size[name] > limit[kind] && filled[kind] > 0) {
    if (kind in current) close(current[kind] ".cpp")
    unit = "model_" kind "_" count[kind]++
    units[kind] = units[kind] " " unit
    filled[kind] = 0
    current[kind] = unit
    printf "" > (unit ".cpp")
  }
  print "#include \"" name ".cpp\"" > (current[kind] ".cpp")
  filled[kind] += size[name]
}

BEGIN {
  limit["hot"] = 4000000
  limit["cold"] = 6000000
  limit["slow"] = 6000000
  n = split(fast, names, " ")
  for (i = 1; i <= n; i++) add(read(names[i]) ? "cold" : "hot", names[i])
  n = split(slow, names, " ")
  for (i = 1; i <= n; i++) {
    read(names[i])
    add("slow", names[i])
  }
  for (kind in current) close(current[kind] ".cpp")
  print "COV_HOT :=" units["hot"]
  print "COV_COLD :=" units["cold"]
  print "COV_SLOW :=" units["slow"]
}
