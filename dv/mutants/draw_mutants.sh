#!/usr/bin/env bash
# =============================================================================
# draw_mutants.sh : draw mutant lines once and append them to the table
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
count=${1:-30}
seed=${2:-nsukka}
control=${3:-$((count / 2))}

# Candidate lines of every unit, tagged control or data
python3 dv/mutants/mutate.py candidates rtl/units/*.sv > /tmp/nsk_mutant_candidates.tsv

# Lines already in the table are not drawn again
touch "$table"
awk -F'\t' 'NR > 1 {print $4 "\t" $5}' "$table" > /tmp/nsk_mutant_taken.tsv
grep -v -F -f /tmp/nsk_mutant_taken.tsv /tmp/nsk_mutant_candidates.tsv > /tmp/nsk_mutant_free.tsv || true

draw() {
  grep "^$1" /tmp/nsk_mutant_free.tsv \
    | shuf -n "$2" --random-source=<(yes "$seed")
}

if [ ! -s "$table" ]; then
  printf 'id\tunit\tclass\tfile\tline\told\tnew\ttest\n' > "$table"
fi
# Ids continue after the highest one, because rows whose line is gone leave
# the table and their ids are not reused
next=$(awk -F'\t' 'NR > 1 {n = substr($1, 2) + 0; if (n > max) max = n} END {print max + 1}' "$table")

{ draw control "$control"; draw data "$((count - control))"; } | while IFS=$'\t' read -r kind file line; do
  unit=$(basename "$file" .sv)
  unit=$(awk -v f="$unit" '$1 != "#" && index(f, $1) == 1 {print $1; exit}' dv/mutants/unit_tests.txt)
  test=$(awk -v u="$unit" '$1 == u {print $2}' dv/mutants/unit_tests.txt)
  mapfile -t texts < <(python3 dv/mutants/mutate.py show "$file" "$line")
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$kind" "$file" "$line" \
    "${texts[0]}" "${texts[1]}" "$test" >> "$table"
  next=$((next + 1))
done
echo "draw_mutants: $(($(wc -l < "$table") - 1)) rows in $table"
