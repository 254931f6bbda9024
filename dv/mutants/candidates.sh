#!/usr/bin/env bash
# Lists the RTL statement lines of one unit (an rtl/ folder) that a mutant may go on, as file:line:text,
# in two pools: candidates.sh <unit> control | candidates.sh <unit> data (checkers left out).
set -euo pipefail
cd "$(dirname "$0")/../.."
unit=$1
pool=$2
control='(^|[^a-z_])(if|else if|case|unique case)[ (]|(valid|ready|busy|state|lock|fire|take|grant|ack|full|empty|pend|issue|req|sel|stall|done|hit|open|free|wait|_en)[a-z_]*(_q|_d|_o)?(\[[^]]*\])* *(<=|=)[^=]'
grep -nH -E '(<=|[^=!<>]=[^=]|\?|&&|\|\||==|!=)' rtl/"$unit"/*.sv \
  | grep -v -E '_sva\.sv:|^[^:]*:[0-9]+: *(//|input|output|inout|logic|localparam|parameter|typedef|for *\(|\.|assert|assume|cover|\$)' \
  | grep -v -E '^[^:]*:[0-9]+:.*(genvar|int unsigned|function|\$fatal|\$error)|[({] *$' \
  | { if [ "$pool" = control ]; then grep -E "$control"; else grep -v -E "$control"; fi; } || true
