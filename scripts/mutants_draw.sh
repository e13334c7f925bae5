#!/usr/bin/env bash
# =============================================================================
# mutants_draw.sh : draw mutant lines of one unit and append table rows
# =============================================================================
# usage: mutants_draw.sh UNIT RTL_DIR_OR_FILE TEST CONTROL_COUNT DATA_COUNT SEED
set -euo pipefail

unit=$1
rtl_dir=$2
test=$3
control_count=$4
data_count=$5
seed=$6
table=dv/mutants/table.tsv

# fixed operator list: pattern, replacement
operators=(
  '=='        '!='
  '!='        '=='
  '&&'        '||'
  '||'        '&&'
  "1'b1"      "1'b0"
  "1'b0"      "1'b1"
  ' & '       ' | '
  ' | '       ' & '
  ' + '       ' - '
  ' - '       ' + '
  ' < '       ' <= '
  ' >= '      ' > '
  '!'         ''
  '~'         ''
)

seeded_stream() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt < /dev/zero 2> /dev/null
}

# candidate lines: logic statements of the unit with at least one operator
candidates() {
  local class=$1
  local sources
  if [ -f "$rtl_dir" ]; then sources=("$rtl_dir"); else sources=("$rtl_dir"/*.sv); fi
  for file in "${sources[@]}"; do
    case "$file" in *_checker.sv) continue ;; esac
    awk -v file="$file" '
      /^[[:space:]]*\/\// { next }
      /^[[:space:]]*(input|output|logic|localparam|parameter|typedef|import|module|endmodule|function|endfunction)/ { next }
      /(for \(|genvar)/ { next }
      /(==|!=|&&|\|\||1.b[01]| & | \| | \+ | - | < | >= |!|~)/ { printf "%s\t%d\t%s\n", file, NR, $0 }
    ' "$file"
  done | awk -F'\t' -v class="$class" -v table="$table" '
    BEGIN { while ((getline row < table) > 0) { split(row, field, "\t"); taken[field[3] "\t" field[4]] = 1 } }
    ($1 "\t" $2) in taken { next }
    { control = ($3 ~ /(if \(|case|valid|ready|grant|state|busy|pending|_en\b|enable)/) }
    (class == "control" && control) || (class == "data" && !control)
  '
}

draw() {
  local class=$1
  local count=$2
  local salt=$3
  candidates "$class" | shuf -n "$count" --random-source=<(seeded_stream "$seed-$unit-$salt") |
  while IFS=$'\t' read -r file line text; do
    local offset=$(( (line + seed) % (${#operators[@]} / 2) ))
    local index
    for ((step = 0; step < ${#operators[@]} / 2; step++)); do
      index=$(( ((offset + step) % (${#operators[@]} / 2)) * 2 ))
      if [[ "$text" == *"${operators[$index]}"* ]]; then
        local old=${operators[$index]}
        local new=${operators[$index + 1]}
        local mutated=${text/"$old"/"$new"}
        next_id=$(( $(awk -F'\t' '!/^#/ && $1 > max { max = $1 } END { print max + 0 }' "$table") + 1 ))
        printf '%d\t%s\t%s\t%d\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$class" \
          "$(echo "$text" | sed 's/^[[:space:]]*//')" "$(echo "$mutated" | sed 's/^[[:space:]]*//')" "$test" >> "$table"
        break
      fi
    done
  done
}

# shuf -n 0 closes its input early, which pipefail would report as a failure
[ "$control_count" -gt 0 ] && draw control "$control_count" c
[ "$data_count" -gt 0 ] && draw data "$data_count" d
exit 0
