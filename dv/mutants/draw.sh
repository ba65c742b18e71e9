#!/usr/bin/env bash
# usage: draw.sh [-n count] [-s seed] [unit...]
# Appends count new rows to mutants.tsv. Lines already in the table are not drawn again.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
rtl=${MUTANT_RTL:-$root/rtl}
count=30
seed=camphor

while getopts "n:s:" opt; do
  case $opt in
    n) count=$OPTARG ;;
    s) seed=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))

if [[ $# -gt 0 ]]; then
  units=("$@")
else
  mapfile -t units < <(find "$rtl" -mindepth 1 -maxdepth 1 -type d -printf '%f\n' |
    grep -v -x -e pkg -e common -e lint -e top | sort)
fi
if [[ ${#units[@]} -eq 0 ]]; then
  echo "draw: no unit under $rtl"
  exit 1
fi

# fixed byte stream so that every draw with the same seed is the same
random_source() {
  openssl enc -aes-256-ctr -pass pass:"$seed-$1" -nosalt -pbkdf2 < /dev/zero 2> /dev/null
}

# code lines of one file: line, kind, then one candidate fault per line as op, old, new
candidates() {
  awk -f "$root/dv/mutants/faults.awk" "$1"
}

if [[ ! -f $table ]]; then
  cat > "$table" << 'EOF'
# Deliberate test bugs. Each row is applied to a copy of rtl/ under build/mutants
# by run.sh and never to the product sources. A row leaves the table only when it
# does not build or its line is gone. Later draws only add rows.
id	unit	file	line	kind	old	new	testdir	test
EOF
fi
rows=$(grep -v -e '^#' -e '^id	' -e '^[[:space:]]*$' "$table" || true)
used=$(awk -F'\t' '{print $3 ":" $4}' <<< "$rows")
# ids continue after the highest one, since a row whose line is gone leaves the table
next_id=$(($(awk -F'\t' '{sub(/^m/, "", $1); if ($1 + 0 > max) max = $1 + 0} END {print max + 0}' <<< "$rows") + 1))

# quota per unit and kind, half of the rows in control logic
declare -A quota
for ((i = 0; i < count; i++)); do
  unit=${units[$((i % ${#units[@]}))]}
  if ((i % 2 == 0)); then
    kind=control
  else
    kind=data
  fi
  quota[$unit:$kind]=$((${quota[$unit:$kind]:-0} + 1))
done

drawn=0
for unit in "${units[@]}"; do
  pool=$(mktemp)
  for file in "$rtl/$unit"/*.sv; do
    [[ -f $file ]] || continue
    rel=rtl/${file#"$rtl"/}
    candidates "$file" | awk -F'\t' -v OFS='\t' -v rel="$rel" '{print rel, $0}' >> "$pool"
  done
  for kind in control data; do
    want=${quota[$unit:$kind]:-0}
    [[ $want -gt 0 ]] || continue
    mapfile -t picks < <(awk -F'\t' -v kind="$kind" -v used="$used" '
      BEGIN { n = split(used, list, "\n"); for (i = 1; i <= n; i++) seen[list[i]] = 1 }
      $3 == kind && !(($1 ":" $2) in seen)' "$pool" |
      shuf --random-source=<(random_source "$unit-$kind-$next_id") | head -n "$want")
    if [[ ${#picks[@]} -lt $want ]]; then
      echo "draw: $unit has only ${#picks[@]} $kind lines left for $want rows"
    fi
    for pick in "${picks[@]}"; do
      IFS=$'\t' read -r file line kind old new <<< "$pick"
      printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\tdv/unit/%s\tall\n' \
        "$next_id" "$unit" "$file" "$line" "$kind" "$old" "$new" "$unit" >> "$table"
      next_id=$((next_id + 1))
      drawn=$((drawn + 1))
    done
  done
  rm -f "$pool"
done
echo "draw: $drawn rows added to $table"
