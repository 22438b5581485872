#!/usr/bin/env bash
# ============================================================================
# draw.sh
# Draws RTL lines for mutants and appends them to the table
# ============================================================================
# usage: draw.sh COUNT [SEED [CONTROL]]   (CONTROL rows from control lines,
# half of COUNT by default). BLOCK=cal draws for the calorimeter trigger and
# BLOCK=pix for the pixel readout.
set -euo pipefail
cd "$(dirname "$0")/../.."

count=${1:-30}
seed=${2:-vagos}
control=${3:-$((count / 2))}
block=${BLOCK:-muon}
case $block in
  muon) file_list=rtl/vmt_top.f; table=dv/mutants/mutants.tsv; prefix=M ;;
  cal) file_list=rtl/cal/vmt_cal_top.f; table=dv/cal/mutants/mutants.tsv; prefix=C ;;
  pix) file_list=rtl/pix/vmt_pix_top.f; table=dv/pix/mutants/mutants.tsv; prefix=P ;;
  *) echo "unknown block $block"; exit 1 ;;
esac
removed=$(dirname "$table")/removed.txt
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# unit files only: no package, top, wrappers or synchronizer
units=$(grep -E '^rtl/(cal/|pix/)?vmt_' "$file_list" \
  | grep -Ev 'vmt_(cal_|pix_)?(pkg|top|ram_sp|reset_sync)\.sv$')

# lines that one operator of the fixed list applies to
operators='==|!=|&&|\|\||[^<]<[^<=]|[^>]>[^>=]| \+ | - |1'"'"'b[01]|!\w'
for file in $units; do
  grep -nE "$operators" "$file" \
    | grep -Ev '^[0-9]+:\s*(//|/\*|\*|logic|input|output|localparam|parameter|typedef|import|assert|assume|cover|`)' \
    | grep -Ev 'rst_n|for \(|for \(genvar|: g_|\$error' \
    | sed "s|^|$file:|" || true
done > "$work/all"

# control lines: conditions, handshakes, enables and states
grep -E 'if \(|case|valid|ready|state|_en\b|enable|&&|\|\|' "$work/all" > "$work/control" || true
grep -vE 'if \(|case|valid|ready|state|_en\b|enable|&&|\|\|' "$work/all" > "$work/data" || true

# skip lines already in the table
mkdir -p "$(dirname "$table")"
if [[ -f $table ]]; then
  grep -v '^#' "$table" | cut -f3,4 | tail -n +2 | tr '\t' ':' > "$work/used"
else
  {
    echo "# Deliberate test bugs: one-line faults applied to a copy of the RTL, never to the"
    echo "# product, to show that the named test catches each one. Drawn by draw.sh."
    printf 'id\tunit\tfile\tline\tclass\told\tnew\ttest\n'
  } > "$table"
  : > "$work/used"
fi
for class in control data; do
  awk -F: -v used_file="$work/used" \
    'BEGIN {while ((getline line < used_file) > 0) used[line] = 1}
     !(($1":"$2) in used)' "$work/$class" > "$work/$class.free"
done

shuf -n "$control" --random-source=<(yes "$seed") "$work/control.free" \
  | sed 's/^/control:/' > "$work/pick"
shuf -n "$((count - control))" --random-source=<(yes "$seed") "$work/data.free" \
  | sed 's/^/data:/' >> "$work/pick"

# ids are never reused, also those of rows that left the table
last=$(cat "$table" "$removed" 2>/dev/null | grep -oE "^$prefix[0-9]+" | tr -d "$prefix" | sort -n | tail -1 || true)
next=$((10#${last:-0} + 1))
python3 dv/mutants/operator.py "$work/pick" "$next" "$prefix" >> "$table"
echo "table: $(($(grep -vc '^#' "$table") - 1)) rows"
