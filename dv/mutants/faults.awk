# Prints one candidate fault for every code line of a Verible-formatted
# SystemVerilog file: line, kind (control or data), old text, new text.

function count_of(text, part,    n, at) {
  n = 0
  while ((at = index(text, part)) > 0) {
    n++
    text = substr(text, at + 1)
  }
  return n
}

# window around [from, to), widened to the neighbouring words and then
# until it occurs once on the line
function unique_window(text, from, to,    left, right, piece) {
  left = from
  right = to
  while (left > 1 && substr(text, left - 1, 1) == " ") left--
  while (left > 1 && substr(text, left - 1, 1) ~ /[A-Za-z0-9_'.]/) left--
  while (right <= length(text) && substr(text, right, 1) == " ") right++
  while (right <= length(text) && substr(text, right, 1) ~ /[A-Za-z0-9_'.]/) right++
  while (left < from && substr(text, left, 1) == " ") left++
  while (right > to && substr(text, right - 1, 1) == " ") right--
  while (1) {
    piece = substr(text, left, right - left)
    if (count_of(text, piece) == 1) {
      return left SUBSEP right
    }
    if (left > 1) left--
    if (right <= length(text)) right++
    if (left == 1 && right > length(text)) return ""
  }
}

function add(from, to, replacement,    window, left, right, old) {
  window = unique_window(code, from, to)
  if (window == "") return
  split(window, bounds, SUBSEP)
  left = bounds[1]
  right = bounds[2]
  old = substr(code, left, right - left)
  faults[++nfaults] = old "\t" substr(code, left, from - left) replacement substr(code, to, right - to)
}

function operand_before(text, at,    c) {
  while (at > 1 && substr(text, at - 1, 1) == " ") at--
  c = substr(text, at - 1, 1)
  return c ~ /[A-Za-z0-9_)\]}]/
}

function scan_operators(text,    i, c, two, three, m, start, literal, width, base, digits, value, next_value) {
  for (i = 1; i <= length(text); i++) {
    c = substr(text, i, 1)
    two = substr(text, i, 2)
    three = substr(text, i, 3)
    if (three == "===" || three == "!==") { i += 2; continue }
    if (two == "==") { add(i, i + 2, "!="); i++; continue }
    if (two == "!=") { i++; continue }
    if (two == "<=" || two == "<<" || two == ">=" || two == ">>") { i++; continue }
    if (c == "<") { add(i, i + 1, "<="); continue }
    if (two == "&&") { add(i, i + 2, "||"); i++; continue }
    if (c == "&" && substr(text, i + 1, 1) != "=" && operand_before(text, i)) { add(i, i + 1, "|"); continue }
    if (c == "+" && two != "++" && two != "+:" && two != "+=" && operand_before(text, i)) { add(i, i + 1, "-"); continue }
    if (c == "!" && substr(text, i + 1, 1) ~ /[A-Za-z_(]/) { add(i, i + 1, ""); continue }
    if (c == "~" && substr(text, i + 1, 1) ~ /[A-Za-z_(]/) { add(i, i + 1, ""); continue }
  }

  # sized literals, constant plus one
  start = 1
  while (match(substr(text, start), /[0-9]+'[dhb][0-9a-fA-F_]+/)) {
    literal = substr(text, start + RSTART - 1, RLENGTH)
    split(literal, m, "'")
    width = m[1] + 0
    base = substr(m[2], 1, 1)
    digits = substr(m[2], 2)
    gsub(/_/, "", digits)
    if (width <= 24) {
      value = (base == "d") ? digits + 0 : (base == "h") ? strtonum_hex(digits) : strtonum_bin(digits)
      next_value = (value + 1) % (2 ^ width)
      add(start + RSTART - 1, start + RSTART - 1 + RLENGTH, width "'d" next_value)
    }
    start += RSTART + RLENGTH - 1
  }
}

function strtonum_hex(digits,    i, v) {
  v = 0
  for (i = 1; i <= length(digits); i++) v = v * 16 + index("0123456789abcdef", tolower(substr(digits, i, 1))) - 1
  return v
}

function strtonum_bin(digits,    i, v) {
  v = 0
  for (i = 1; i <= length(digits); i++) v = v * 2 + substr(digits, i, 1)
  return v
}

# c ? a : b  ->  c ? b : a, both arms on this line
function scan_ternary(text,    q, i, c, depth, colon, stop) {
  q = index(text, "?")
  if (q == 0) return
  depth = 0
  colon = 0
  for (i = q + 1; i <= length(text); i++) {
    c = substr(text, i, 1)
    if (c ~ /[(\[{]/) depth++
    else if (c ~ /[)\]}]/) {
      if (depth == 0) break
      depth--
    } else if (depth == 0 && c == ":" && !colon) colon = i
    else if (depth == 0 && (c == ";" || c == ",")) break
    else if (c == "?") return
  }
  stop = i
  if (!colon) return
  then_arm = substr(text, q + 1, colon - q - 1)
  else_arm = substr(text, colon + 1, stop - colon - 1)
  gsub(/^ +| +$/, "", then_arm)
  gsub(/^ +| +$/, "", else_arm)
  if (then_arm == "" || else_arm == "") return
  add(q, stop, "? " else_arm " : " then_arm)
}

# stuck-at on an enable: a right-hand side or a port connection replaced by a constant
function scan_enable(text,    m, rhs, at) {
  if (match(text, /^ *(assign +)?[A-Za-z_][A-Za-z0-9_]*(_en|_enable|_we|_re|_valid|_ready|_take|_start|enable|valid)(_[dq])?(\[[^]]*\])? *(<=|=) */)) {
    rhs = substr(text, RLENGTH + 1)
    sub(/;.*$/, "", rhs)
    at = RLENGTH + 1
    if (rhs != "" && rhs !~ /^1'b[01]$/) add(at, at + length(rhs), (NR % 2) ? "1'b1" : "1'b0")
  } else if (match(text, /^ *\.[a-z0-9_]*(en|enable|we|re|valid|ready|take|start)_i\(/)) {
    at = RLENGTH + 1
    rhs = substr(text, at)
    sub(/\),?$/, "", rhs)
    if (rhs != "" && rhs !~ /^1'b[01]$/ && rhs !~ /[()]/) add(at, at + length(rhs), (NR % 2) ? "1'b1" : "1'b0")
  }
}

BEGIN {
  header = 0
  comment = 0
  nosynth = 0
  always_indent = -1
}

{
  line = $0

  # block comments and text outside synthesis
  if (comment) {
    if (index(line, "*/")) comment = 0
    next
  }
  if (line ~ /^ *\/\*/) {
    if (!index(line, "*/")) comment = 1
    next
  }
  if (line ~ /^ *`ifndef SYNTHESIS/) { nosynth = 1; next }
  if (nosynth && line ~ /^ *`(else|endif)/) { nosynth = 0; next }
  if (nosynth) next

  code = line
  sub(/ *\/\/.*$/, "", code)
  if (code ~ /^ *$/) next

  # module and function headers, port lists
  if (code ~ /^ *(module|interface) /) { header = 1 }
  if (header) {
    if (code ~ /\);$/ || code ~ /^ *module [A-Za-z0-9_]+ *;$/) header = 0
    next
  }

  indent = match(code, /[^ ]/) - 1
  if (code ~ /^ *always(_ff|_comb|_latch)?( |@|$)/) {
    always_indent = indent
    next
  }
  if (always_indent >= 0 && indent == always_indent) always_indent = -1
  in_always = always_indent >= 0

  # lines that carry no fault
  if (code ~ /^ *`/) next
  if (code ~ /^ *(input|output|inout|logic|wire|reg|bit|int|integer|genvar|localparam|parameter|typedef|import|package|endpackage|endmodule|function|endfunction|task|endtask|generate|endgenerate|struct|enum|default:? *begin|for *\(|case *\(|unique case|priority case)/) next
  if (code ~ /^ *(end|begin|endcase|else|end else|end else begin|\)|\);|\) *[a-z_0-9]+ *\(|[a-z_0-9]+ *#\(|[a-z_0-9]+ +[a-z_0-9]+ *\()( *: *[A-Za-z_0-9]+)? *$/) next
  if (code ~ /rst_ni|rst_n[^A-Za-z0-9_]/) next

  if (in_always && (code ~ /^ *(if|else if|end else if) *\(/ || code ~ /^ *[A-Za-z_0-9]*(state|valid|en|enable|ready|busy|pending|count|cnt|ptr|index|flag|start|done|stall|take|req|ack|mode|sel)[A-Za-z_0-9]*(\[[^]]*\])? *(<=|=) /)) {
    kind = "control"
  } else {
    kind = "data"
  }

  nfaults = 0
  scan_operators(code)
  scan_ternary(code)
  scan_enable(code)
  if (nfaults == 0) next
  print NR "\t" kind "\t" faults[(NR % nfaults) + 1]
}
