#!/usr/bin/env bash
# usage: draw_lines.sh SEED [TREE]
set -euo pipefail
seed=${1:?usage: draw_lines.sh SEED [TREE]}
root=${2:-$(cd "$(dirname "$0")/../.." && pwd)}
cd "$root"

# shuf reads its randomness from a keyed stream, so a seed gives one order
random_stream() {
  openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt </dev/zero 2>/dev/null
}

# candidate lines as file:line:text, leaving out the macro models because
# they stand in for the SRAM macros, and the lint waivers
find rtl \
  \( -path rtl/common/macros -o -path rtl/lint \) -prune -o -name '*.sv' -print | LC_ALL=C sort |
  xargs awk '
    FNR == 1 { in_block = 0; in_type = 0; in_constant = 0 }
    {
      text = $0
      sub(/\/\/.*/, "", text)
      if (in_block) {
        if (text ~ /\*\//) in_block = 0
        next
      }
      if (text ~ /\/\*/) {
        if (text !~ /\*\//) in_block = 1
        next
      }
      if (in_type) {
        if (text ~ /}/) in_type = 0
        next
      }
      if (in_constant) {
        if (text ~ /;/) in_constant = 0
        next
      }
      if (text ~ /^[ \t]*localparam.*=/ && text !~ /;/) {
        in_constant = 1
        next
      }
      if (text ~ /^[ \t]*typedef/) {
        if (text ~ /{/ && text !~ /}/) in_type = 1
        next
      }

      # blank lines, bare keywords and punctuation
      if (text ~ /^[ \t]*$/) next
      if (text ~ /^[ \t]*[(){}#;,]*[ \t]*[(){}#;,]*[ \t]*$/) next
      if (text ~ /^[ \t]*(end[ \t]+)?(else[ \t]*)?(begin|end|endcase|endgenerate|generate)?[ \t]*(:[ \t]*[A-Za-z_][A-Za-z_0-9]*)?[ \t]*$/) next
      if (text ~ /^[ \t]*default[ \t]*:[ \t]*(begin|;)?[ \t]*$/) next
      if (text ~ /^[ \t]*always/) next
      if (text ~ /^[ \t]*`/) next

      # declarations, headers and port lists
      if (text ~ /^[ \t]*(module|endmodule|package|endpackage|import|parameter|localparam|input|output|inout|logic|wire|reg|bit|int|integer|genvar|function|endfunction|task|endtask|interface|endinterface|modport)([ \t]|$)/) next
      if (text ~ /^[ \t]*[A-Za-z_][A-Za-z_0-9.]*([ \t]*\[[^]]*\])*[ \t]+[A-Za-z_][A-Za-z_0-9]*([ \t]*\[[^]]*\])*[ \t]*[;,]?[ \t]*$/ &&
          text !~ /^[ \t]*(return|assign)[ \t]/) next
      if (text ~ /^[ \t]*tsh_[A-Za-z_0-9]*[ \t]*(#|u_|\()/) next
      if (text ~ /^[ \t]*tsh_[A-Za-z_0-9]*_if[ \t]+[A-Za-z_0-9]+[ \t]*\([ \t]*\)[ \t]*;/) next

      # generate conditions and loops are fixed at elaboration, so the
      # mutant build cannot switch them at run time
      if (text ~ /begin[ \t]*:[ \t]*g_[A-Za-z_0-9]*[ \t]*$/) next
      if (text ~ /^[ \t]*\)[ \t]*u_[A-Za-z_0-9]*[ \t]*\(/) next
      if (text ~ /^[ \t]*\.[A-Za-z_0-9]+[ \t]*\(/) {
        body = text
        sub(/^[ \t]*\.[A-Za-z_0-9]+[ \t]*\(/, "", body)
        if (body !~ /(&&|\|\||!|~|\+|-|==|<|>|\?|&|\||\^)/) next
      }
      if (text ~ /^[ \t]*\$(error|fatal|warning|info)/) next

      print FILENAME ":" FNR ":" $0
    }'  | shuf --random-source=<(random_stream)
