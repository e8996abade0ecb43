# =============================================================================
# zb_gate_ports.awk : port include for a netlist testbench
# =============================================================================
# With part=conn it writes the port connections of the netlist top, and
# otherwise the bench declarations, idle values, reset drive and checks.
# Yosys writes a split bus as one escaped port per bit, so those bits are
# gathered back into one vector.

/^endmodule/ { exit }

/^ *(input|output) / {
  dir = $1
  $1 = ""
  sub(/^ +/, "")
  sub(/ *; *$/, "")
  width = 0
  if (match($0, /^\[[0-9]+:0\] */)) {
    width = substr($0, 2, index($0, ":") - 2) + 1
    $0 = substr($0, RLENGTH + 1)
  }
  name = $0
  bit = ""
  if (name ~ /^\\.*\[[0-9]+\] *$/) {
    bit = name
    sub(/^\\/, "", name)
    sub(/\[.*/, "", name)
    index_text = bit
    sub(/.*\[/, "", index_text)
    sub(/\].*/, "", index_text)
    if (index_text + 1 > width_of[name]) width_of[name] = index_text + 1
    conn[++conns] = "." bit " (" name "[" index_text "])"
  } else {
    width_of[name] = width
    conn[++conns] = "." name "(" name ")"
  }
  if (!(name in dir_of)) order[++names] = name
  dir_of[name] = dir
  if (bit != "") split_of[name] = 1
}

END {
  if (part == "conn") {
    for (i = 1; i <= conns; i++) print "    " conn[i] (i < conns ? "," : "")
    exit
  }

  # declarations
  for (i = 1; i <= names; i++) {
    name = order[i]
    type = dir_of[name] == "input" ? "logic" : "wire "
    range = width_of[name] > 0 ? sprintf("[%d:0] ", width_of[name] - 1) : ""
    printf "%s %s%s;\n", type, range, name
    if (name == "psel_i") apb = 1
  }
  if (apb) print "`define ZB_GATE_APB"

  # idle inputs and resets
  print "task automatic drive_inputs(input logic reset_value);"
  for (i = 1; i <= names; i++) {
    name = order[i]
    if (dir_of[name] != "input" || name == "clk_i") continue
    printf "  %s = %s;\n", name, name ~ /rst_ni$/ ? "reset_value" : "'0"
  }
  print "endtask"

  # one-bit outputs and status outputs
  print "function automatic int unknown_outputs();"
  print "  int count = 0;"
  checked = 0
  for (i = 1; i <= names; i++) {
    name = order[i]
    if (dir_of[name] != "output") continue
    if ((width_of[name] > 0 || split_of[name]) && name !~ /stat/) continue
    printf "  if ($isunknown(%s)) begin\n", name
    printf "    $display(\"X or Z on %s: %%b\", %s);\n", name, name
    print  "    count++;"
    print  "  end"
    checked++
  }
  print "  return count;"
  print "endfunction"
  printf "localparam int CheckedOutputs = %d;\n", checked
}
