# Candidate mutant lines: file, line, kind, old text, new text
#
# A candidate is a statement inside always_ff, always_comb or an assign,
# with no comment-only, declaration, reset or assertion content and
# outside simulation-only code. Control lines
# carry a condition. The fault is taken from a fixed list of operators,
# and the line number picks among those that apply.

function trim(s) {
  sub(/^[ \t]+/, "", s)
  sub(/[ \t]+$/, "", s)
  return s
}

# Invert the condition of the first "if (...)"
function invert_if(s,    start, depth, i, c) {
  start = index(s, "if (")
  if (start == 0) return ""
  depth = 0
  for (i = start + 3; i <= length(s); i++) {
    c = substr(s, i, 1)
    if (c == "(") depth++
    if (c == ")") {
      depth--
      if (depth == 0) {
        return substr(s, 1, start + 3) "!" substr(s, start + 3, i - start - 2) ")" substr(s, i + 1)
      }
    }
  }
  return ""
}

# Replace the first literal occurrence of a string
function swap(s, from, to,    at) {
  at = index(s, from)
  if (at == 0) return ""
  return substr(s, 1, at - 1) to substr(s, at + length(from))
}

# Count whole-word occurrences of w in s
function words(s, w,    n, re) {
  n = 0
  re = "(^|[^A-Za-z0-9_$`])" w "([^A-Za-z0-9_]|$)"
  while (match(s, re)) {
    n++
    s = substr(s, RSTART + RLENGTH - 1)
    if (s ~ /^[A-Za-z0-9_]/) s = substr(s, 2)
    if (RLENGTH <= 1 && s == "") break
  }
  return n
}

function add(fault) {
  if (fault != "") faults[++nfaults] = fault
}

FNR == 1 { in_block = 0; depth = 0; in_comment = 0; in_assign = 0; in_sim = 0 }

# Skip simulation-only checking code
/^[ \t]*`ifndef[ \t]+SYNTHESIS/ { in_sim = 1; next }
in_sim && /^[ \t]*`(else|endif)/ { in_sim = 0; next }
in_sim { next }

{
  text = $0

  # Skip block comments and strip line comments
  if (in_comment) {
    if (index(text, "*/")) in_comment = 0
    next
  }
  if (text ~ /^[ \t]*\/\*/) {
    if (!index(text, "*/")) in_comment = 1
    next
  }
  sub(/\/\/.*/, "", text)
  code = trim(text)

  # Track procedural blocks and assigns
  starts_block = (code ~ /^always_(ff|comb)([^A-Za-z0-9_]|$)/)
  if (starts_block) {
    in_block = 1
    depth = 0
    opened = 0
  }
  if (code ~ /^assign([^A-Za-z0-9_]|$)/) in_assign = 1
  inside = in_block || in_assign
  line_begins = words(code, "begin")
  line_ends = words(code, "end")
  if (in_block) {
    depth += line_begins - line_ends
    if (line_begins > 0) opened = 1
    if ((opened && depth <= 0) || (!opened && !starts_block && index(code, ";"))) in_block = 0
  }
  if (in_assign && index(code, ";")) in_assign = 0

  if (!inside || starts_block || code == "") next
  if (index($0, "\t")) next

  # Skip declarations, assertions and bare block keywords
  if (code ~ /^(logic|wire|reg|bit|int|integer|localparam|parameter|typedef|genvar|input|output)([^A-Za-z0-9_]|$)/) next
  if (code ~ /`SFL_|\$(error|fatal|display|warning|info)|rst_ni/) next
  if (words(code, "assert") || words(code, "assume") || words(code, "cover")) next
  is_if = words(code, "if")
  is_case = words(code, "case") || words(code, "unique") || words(code, "priority")
  if (code !~ /[=?]/ && !is_if && !is_case) next

  old = trim($0)
  control = (is_if || is_case || code ~ /\?|&&|\|\||==|!=| < | > | >= /)
  nfaults = 0
  delete faults

  # Control operators
  if (control) {
    add(swap(old, " == ", " != "))
    add(swap(old, " != ", " == "))
    add(swap(old, " && ", " || "))
    add(swap(old, " || ", " && "))
    add(invert_if(old))
    add(swap(old, " < ", " <= "))
    add(swap(old, " >= ", " > "))
    add(swap(old, " > ", " >= "))
  }

  # Data operators
  if (!control || nfaults == 0) {
    if (match(old, / \+ ([0-9]+'[bdh]?|[A-Za-z_][A-Za-z0-9_]*'\()?1\)?/)) {
      plus = substr(old, RSTART, RLENGTH)
      minus = plus
      sub(/\+/, "-", minus)
      add(substr(old, 1, RSTART - 1) minus substr(old, RSTART + RLENGTH))
      add(substr(old, 1, RSTART - 1) substr(old, RSTART + RLENGTH))
    }
    add(swap(old, "1'b1", "1'b0"))
    add(swap(old, "1'b0", "1'b1"))
    # Stuck-at-zero only where the line does not already assign zero
    if (old !~ /(<=|=) *('0|1'b0|0) *;/ &&
        match(old, /^(assign +)?[A-Za-z0-9_]*(en|enable|valid|we|re|ready|req|push|pop)(_[dqio])?(\[[^]]*\])? *(<=|=) /)) {
      add(substr(old, 1, RLENGTH) "'0;")
    }
    add(swap(old, " & ", " | "))
    add(swap(old, " | ", " & "))
    add(swap(old, " ^ ", " | "))
    add(swap(old, "~", ""))
  }
  if (nfaults == 0) next

  printf "%s\t%d\t%s\t%s\t%s\n", FILENAME, FNR, (control ? "control" : "data"), old, faults[(FNR % nfaults) + 1]
}
