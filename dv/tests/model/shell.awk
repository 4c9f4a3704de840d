# Port shell of a module

# Set the names from the command line, for example
#   awk -v module=sfl_cfg -v inner=sfl_cfg_netlist -v instance=u_netlist -v fixed=1
BEGIN {
  if (module == "") module = "sfl_lsu"
  if (inner == "") inner = module "_model"
  if (instance == "") instance = "u_model"
}

FNR == 1 {
  print "// Generated from " FILENAME " by dv/tests/model/shell.awk, do not edit"
}

# Copy the parameter and port list
$1 == "module" && ($2 == module || index($2, module "(") == 1) { header = 1 }
header { print }
header && /^[[:space:]]*\);/ { done = 1; exit }

# Collect the parameters and their defaults
header && /^[[:space:]]*parameter[[:space:]]/ {
  line = $0
  sub(/,[[:space:]]*$/, "", line)
  split(line, sides, "=")
  name_count = split(sides[1], words, " ")
  value = sides[2]
  gsub(/^[[:space:]]+|[[:space:]]+$/, "", value)
  parameters[++parameter_count] = words[name_count]
  defaults[parameter_count] = value
}

# Collect the port names
header && /^[[:space:]]*(input|output)[[:space:]]/ {
  name = $NF
  sub(/,$/, "", name)
  ports[++count] = name
  if ($1 == "output" && $2 ~ /_e$/) {
    enum_type[name] = $2
  }
}

END {
  if (!done || count == 0) {
    print "shell.awk: no port list of module " module " found" > "/dev/stderr"
    exit 1
  }

  # A netlist has its parameters built in, so a shell with fixed=1 stops the
  # simulation when it is instantiated with any other value
  if (fixed && parameter_count > 0) {
    condition = ""
    built = ""
    given = ""
    arguments = ""
    for (i = 1; i <= parameter_count; i++) {
      condition = condition (i > 1 ? " || " : "") parameters[i] " != " defaults[i]
      built = built (i > 1 ? " " : "") parameters[i] "=" defaults[i]
      given = given (i > 1 ? " " : "") parameters[i] "=%0d"
      arguments = arguments ", " parameters[i]
    }
    print ""
    print "  initial begin"
    print "    if (" condition ") begin"
    printf "      $fatal(1, \"%s is built with %s, not %s\"%s);\n", inner, built, given, arguments
    print "    end"
    print "  end"
  }

  # A library wrapper or a netlist declares an enum port as a plain vector,
  # so an enum output is taken into a vector and cast back
  print ""
  for (i = 1; i <= count; i++) {
    name = ports[i]
    if (name in enum_type) {
      printf "  logic [$bits(%s)-1:0] %s_bits;\n", enum_type[name], name
      printf "  assign %s = %s'(%s_bits);\n", name, enum_type[name], name
    }
  }

  # Connect the wrapped module
  width = 0
  for (i = 1; i <= count; i++) {
    if (length(ports[i]) > width) width = length(ports[i])
  }
  print ""
  print "  " inner " " instance " ("
  for (i = 1; i <= count; i++) {
    name = ports[i]
    signal = (name in enum_type) ? name "_bits" : name
    printf "    .%-" width "s(%s)%s\n", name, signal, (i < count) ? "," : ""
  }
  print "  );"
  print ""
  print "endmodule"
}
