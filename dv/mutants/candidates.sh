#!/bin/bash
# Lists the RTL logic lines (file:line:text) that mutants are drawn from: assignments,
# conditions and case items in the RTL (rtl/, rtl/common/, rtl/em/; files in name order); comments, blank lines, declarations,
# instance port lists and bare begin/end lines are left out.
cd "$(dirname "$0")/../.." || exit 1
for f in $(ls rtl/*.sv rtl/common/*.sv rtl/em/*.sv 2> /dev/null | awk -F/ '{print $NF, $0}' | sort | cut -d" " -f2); do
  awk -v file="$f" '
    { code = $0; sub(/\/\/.*/, "", code) }
    code ~ /^[ \t]*$/ { next }
    code ~ /^[ \t]*(input|output|inout|logic|wire|reg|bit|int|localparam|parameter|typedef|import|module|endmodule|package|endpackage|function|endfunction|genvar|`|\)|\(|\.|#|[a-z_0-9]+_t |[a-z_0-9]+_e |ilx_[a-z_0-9]+ )/ { next }
    code ~ /^[ \t]*(end|begin|else|endcase|endgenerate|generate|always_ff|always_comb|always_latch|default:[ \t]*;?)[ \t]*(begin)?[ \t]*;?[ \t]*$/ { next }
    code ~ /(<=|=|\?|\<if\>|\<case\>|:)/ { printf "%s:%d:%s\n", file, NR, $0 }
  ' "$f"
done
