#!/bin/bash
# Logic lines for mutant draws

# Print file:line:text of every assignment or condition, then drop comments, declarations, port lists,
# instance connections, reset conditions and assignments of a bare constant
grep -nH -E '(<=|=|\bif \(|\?)' "$@" |
  grep -v -E '^[^:]+:[0-9]+:\s*(//|logic\b|input\b|output\b|inout\b|localparam\b|parameter\b|typedef\b|module\b|import\b|\.|for \(|\)|genvar\b|function\b|int\b)' |
  grep -v -E 'rst_n' |
  grep -v -E "(<=|=)\s*('[01]|'\{|[0-9]*'[bdh][0-9a-fA-F_]+|[0-9]+|1'b[01])\s*;\s*(//.*)?$"
