# LSU library shell

BEGIN {
  print "// Generated from rtl/top/sfl_lsu.sv by dv/tests/model/shell.awk, do not edit"
}

# Copy the parameter and port list of the top
/^module sfl_lsu([[:space:]]|$)/ { header = 1 }
header { print }
header && /^[[:space:]]*\);/ { done = 1; exit }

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
    print "shell.awk: no port list of module sfl_lsu found" > "/dev/stderr"
    exit 1
  }

  # The library wrapper declares an enum port as a plain vector, so an enum
  # output is taken into a vector and cast back
  print ""
  for (i = 1; i <= count; i++) {
    name = ports[i]
    if (name in enum_type) {
      printf "  logic [$bits(%s)-1:0] %s_bits;\n", enum_type[name], name
      printf "  assign %s = %s'(%s_bits);\n", name, enum_type[name], name
    }
  }

  # Connect the library wrapper
  width = 0
  for (i = 1; i <= count; i++) {
    if (length(ports[i]) > width) width = length(ports[i])
  }
  print ""
  print "  sfl_lsu_model u_model ("
  for (i = 1; i <= count; i++) {
    name = ports[i]
    signal = (name in enum_type) ? name "_bits" : name
    printf "    .%-" width "s(%s)%s\n", name, signal, (i < count) ? "," : ""
  }
  print "  );"
  print ""
  print "endmodule"
}
