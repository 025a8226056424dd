# mutant operators, in fixed order: the first one that applies to a line is used
BEGIN {
  n = 0
  op[++n] = " == ";        to[n] = " != "
  op[++n] = " != ";        to[n] = " == "
  op[++n] = " && ";        to[n] = " || "
  op[++n] = " [|][|] ";    to[n] = " && "
  op[++n] = "1'b1";        to[n] = "1'b0"
  op[++n] = "1'b0";        to[n] = "1'b1"
  op[++n] = " [+] 1";      to[n] = " - 1"
  op[++n] = " - 1";        to[n] = " + 1"
  op[++n] = " < ";         to[n] = " <= "
  op[++n] = " > ";         to[n] = " >= "
  op[++n] = " >= ";        to[n] = " > "
  op[++n] = "![^=]";       to[n] = ""
  op[++n] = "~[^^|&]";     to[n] = ""
  op[++n] = " [+] ";       to[n] = " - "
  # data lines assign an address, data, id, index, count or mask; conditions and other lines are control
  data = "(^|[^a-z])(addr|data|strb|word|mask|idx|id|cnt|count|len|size|tag|line|ptr|code|ofs|sum|base|field)([^a-z]|$)"
}

# assertion blocks, comments and declarations are never drawn
/^`ifndef SYNTHESIS/ { skip = 1 }
/^`endif/ { skip = 0; next }
skip { next }
/^[[:space:]]*\/\// { next }
/^[[:space:]]*(input|output|inout|logic|wire|localparam|parameter|typedef|import|module|function|task|genvar|int|for) / { next }
/for [(]|[$](display|fatal|error|warning)|i_rst_n/ { next }

{
  code = $0
  comment = ""
  if ((c = index(code, "//")) > 0) {
    comment = substr(code, c)
    code = substr(code, 1, c - 1)
  }
  for (i = 1; i <= n; i++) {
    if (!match(code, op[i])) continue
    after = substr(code, RSTART + RLENGTH)
    matched = substr(code, RSTART, RLENGTH)
    # no mutant inside a longer literal or a part-select bound such as [N - 1:0]
    if (matched ~ /[0-9]$/ && after ~ /^[0-9A-Za-z_':]/) continue
    replacement = to[i]
    if (op[i] ~ /\]$/) replacement = replacement substr(matched, RLENGTH, 1)
    new = substr(code, 1, RSTART - 1) replacement after comment
    old = $0
    sub(/^[[:space:]]+/, "", old)
    sub(/^[[:space:]]+/, "", new)
    target = ""
    if (match(code, /^[[:space:]]*(assign[[:space:]]+)?[A-Za-z_][A-Za-z0-9_.]*(\[[^]]*\])*[[:space:]]*<?=[^=]/))
      target = substr(code, RSTART, RLENGTH)
    sub(/(\[|[[:space:]]*<?=).*/, "", target)
    class = (code !~ /(^|[^a-z_])(if|case) [(]/ && target ~ data) ? "data" : "control"
    printf "%s\t%s\t%d\t%s\t%s\n", class, f, NR, old, new
    break
  }
}
