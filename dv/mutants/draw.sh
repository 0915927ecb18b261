#!/usr/bin/env bash
# The draw of make mutants' lines (run once; its result is dv/mutants/mutants.tsv): the pool of
# pool.sh at one commit, restricted to lines that hold one whole statement (the ones a mutant
# schema can replace) and are not a lint sink (an unused_* name, read by no logic), shuffled
# once by shuf with a key stream of openssl as its random source, then walked from the top: in
# each of the 15 units below the first control line and the first data line of the permutation
# are taken, 30 lines in all, half of them control.
# Units (by file): ingress aggregator, header parser, exact match, prefix match, ACL, action
# resolver, buffer manager, queue manager, replicator, egress scheduler, editor and dispatcher,
# observability, control unit, common cells, shared package and top level.
# Kind: control when a name of the statement has a part (between underscores, trailing digits
# dropped) that is one of the words of CONTROL below (handshakes, states, counters, pointers,
# enables and flags); data otherwise.
# Prints "<unit> <kind> <permutation line> <file>:<line> <text>", tab-separated.
# Usage: draw.sh <commit> <key>
set -euo pipefail
commit="${1:?commit}"
key="${2:?key of the random source}"
here="$(cd "$(dirname "$0")" && pwd)"
CONTROL='valid ready vld rdy req request gnt grant ack busy done full empty ptr cnt count'
CONTROL+=' credit credits state st fsm go start stop flag pend pending first last sop eop hold'
CONTROL+=' stall push pop head tail phase lock idle we re en wr rd enable issue sel arb timer'
CONTROL+=' tick wait active frozen freeze sweep clear init run tag seq inflight outstanding'
CONTROL+=' wrapped kill'
bash "$here/pool.sh" "$commit" | awk -F'\t' '$2 ~ /;$/ && $2 !~ /^(assign +)?unused/' \
  | shuf --random-source=<(openssl enc -aes-256-ctr -pass pass:"$key" -nosalt \
    < /dev/zero 2> /dev/null) \
  | awk -F'\t' -v ctl="$CONTROL" '
    BEGIN { n = split(ctl, c, " "); for (i = 1; i <= n; i++) word[c[i]] = 1 }
    function unit(f) {
      if (f ~ /^rtl\/ingress\//) return "ingress"
      if (f ~ /^rtl\/parser\//) return "parser"
      if (f ~ /^rtl\/lookup\/ita_(em_|exact_match)/) return "exact_match"
      if (f ~ /^rtl\/lookup\/ita_lpm/) return "prefix_match"
      if (f ~ /^rtl\/acl\//) return "acl"
      if (f ~ /^rtl\/resolver\//) return "resolver"
      if (f ~ /^rtl\/buffer\//) return "buffer"
      if (f ~ /^rtl\/queue\//) return "queue"
      if (f ~ /^rtl\/replicator\//) return "replicator"
      if (f ~ /^rtl\/egress\/ita_(sched_|egress_scheduler)/) return "scheduler"
      if (f ~ /^rtl\/egress\//) return "editor_dispatcher"
      if (f ~ /^rtl\/observe\//) return "observe"
      if (f ~ /^rtl\/control\//) return "control"
      if (f ~ /^rtl\/common\//) return "common"
      return "pkg_top"
    }
    {
      split($1, a, ":")
      u = unit(a[1])
      n = split(tolower($2), part, /[^a-z0-9]+/)
      k = "data"
      for (i = 1; i <= n; i++) {
        w = part[i]
        sub(/[0-9]+$/, "", w)
        if (w in word) k = "control"
      }
      if (!((u, k) in taken)) {
        taken[u, k] = 1
        printf "%s\t%s\t%d\t%s\t%s\n", u, k, NR, $1, $2
      }
    }'
