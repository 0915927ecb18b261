#!/usr/bin/env bash
# The pool of make mutants' draw: every logic line of the RTL (rtl/*/*.sv) at one commit, one
# "<file>:<line><TAB><text>" a line, in file and line order. A logic line is a statement or
# expression: an assignment (continuous, blocking or non-blocking), a condition (if, else if,
# case, a case item with its statement), a ternary or a function's return. Left out: comments,
# blank lines, declarations (logic, localparam, parameter, typedef, enum and struct members,
# ports, imports), instance connections, loop headers, elaboration checks (initial, $fatal,
# $error, and a generate condition whose next line is one) and the assertions (from
# `ifndef SYNTHESIS or the "Assertions" banner to the end of the module, and any assert,
# assume, cover or property line).
# Usage: pool.sh <commit>
set -euo pipefail
commit="${1:?commit}"
cd "$(dirname "$0")/../.."
decl="logic|wire|reg|bit|byte|int|integer|shortint|longint|genvar|localparam|parameter|typedef"
decl+="|input|output|inout|import|export|module|package|function|task|automatic|static"
decl+="|initial|final|for|foreach|while|begin|end|endcase|endfunction|endgenerate|generate"
cond="if|else if|end else if|unique if|unique case|unique0 case|priority case|case|casez"
cond+="|assign|return"
git ls-tree -r --name-only "$commit" rtl | grep -E '^rtl/[^/]+/[^/]+\.sv$' | sort \
  | while IFS= read -r f; do
    git show "$commit:$f" | awk -v f="$f" -v decl="$decl" -v cond="$cond" '
      /^`ifndef SYNTHESIS/ || /^[[:space:]]*\/\/[[:space:]]*Assertions/ { skip = 1 }
      /^[[:space:]]*endmodule/ || /^[[:space:]]*endpackage/ { skip = 0 }
      {
        t = $0
        sub(/\/\/.*/, "", t)
        sub(/[[:space:]]+$/, "", t)
        sub(/^[[:space:]]+/, "", t)
        if (t ~ /(\$fatal|\$error)/) held = ""
        if (held != "") print held
        held = ""
        if (skip || t == "") next
        if (t ~ "^(" decl ")" || t ~ /^`/) next
        if (t ~ /^[.#)(]/) next
        if (t ~ /(assert|assume|cover|property|\$fatal|\$error|\$warning|\$info|\$display)/) next
        if (t ~ /^[A-Z][A-Z0-9_]*[[:space:]]*=[^=]/) next
        if (t ~ "^(" cond ")[[:space:](]" \
            || t ~ /[^=!<>]=[^=]/ || t ~ /<=/ || t ~ /\?.*:/) {
          held = sprintf("%s:%d\t%s", f, NR, t)
        }
      }
      END { if (held != "") print held }'
  done
