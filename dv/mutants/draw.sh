#!/usr/bin/env bash
# Draws mutant lines from the committed RTL and appends them to dv/mutants/mutants.tsv.
# usage: [SINCE=COMMIT] dv/mutants/draw.sh COUNT SEED [FILE...]
# Half of COUNT comes from control lines and half from data lines. When the files hold too few
# lines of one class, the rest is drawn from the other. With SINCE, only lines that HEAD added or
# changed since that commit are drawn.
set -euo pipefail
cd "$(dirname "$0")/../.."
count=$1
seed=$2
shift 2
table=dv/mutants/mutants.tsv

# every unit, without the package, the common cells and the top level
files=$(git ls-files 'rtl/bhm_*.sv' | grep -vE '/bhm_(pkg|fifo|rr_arb|ram_1r1w|top)\.sv$')
if [ $# -gt 0 ]; then
  for file in "$@"; do
    grep -qxF "$file" <<< "$files" || { echo "draw.sh: $file is not a unit file" >&2; exit 1; }
  done
  files="$*"
fi

# candidates: class, file, line, old and new text for every line an operator applies to
candidates() {
  for file in $files; do
    if [ -n "${SINCE:-}" ]; then
      changed=$(git diff -U0 "$SINCE" HEAD -- "$file" |
        sed -n 's/^@@ -[0-9,]* +\([0-9]*\)\(,\([0-9]*\)\)\{0,1\} @@.*/\1 \3/p' |
        awk '{ n = ($2 == "") ? 1 : $2; for (i = 0; i < n; i++) print $1 + i }')
      git show "HEAD:$file" | awk -v f="$file" -f dv/mutants/operators.awk |
        awk -F'\t' -v changed="$changed" '
          BEGIN { split(changed, list, "\n"); for (i in list) keep[list[i]] = 1 }
          keep[$3]'
    else
      git show "HEAD:$file" | awk -v f="$file" -f dv/mutants/operators.awk
    fi
  done
}

if [ ! -f "$table" ]; then
  {
    echo "# Deliberate test bugs: run.py applies each row to a copy of the repository, never to rtl/."
    echo "# None of them is a switch or option of the design."
    echo "# Rows drawn by dv/mutants/draw.sh; the test column is chosen by hand, the result column by run.py."
    printf 'id\tfile\tline\tclass\told\tnew\ttest\tresult\n'
  } > "$table"
fi

# lines already in the table are not drawn again
taken=$(awk -F'\t' '/^M[0-9]/ { print $2 ":" $3 }' "$table")
next=$(awk -F'\t' '/^M[0-9]/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
echo "# draw: $count rows, seed $seed, from $(git rev-parse --short HEAD)${1:+, files $*}${SINCE:+, lines changed since $(git rev-parse --short "$SINCE")}" >> "$table"

pool=$(candidates | awk -F'\t' -v taken="$taken" '
  BEGIN { split(taken, list, "\n"); for (i in list) skip[list[i]] = 1 }
  !skip[$2 ":" $3]')
have_control=$(awk -F'\t' '$1 == "control"' <<< "$pool" | grep -c . || true)
have_data=$(awk -F'\t' '$1 == "data"' <<< "$pool" | grep -c . || true)
want_control=$((count / 2))
want_data=$((count - want_control))
if [ "$have_data" -lt "$want_data" ]; then
  want_control=$((want_control + want_data - have_data))
  want_data=$have_data
elif [ "$have_control" -lt "$want_control" ]; then
  want_data=$((want_data + want_control - have_control))
  want_control=$have_control
fi

for class in control data; do
  n=$want_control
  [ "$class" = data ] && n=$want_data
  [ "$n" -gt 0 ] || continue
  awk -F'\t' -v c="$class" '$1 == c' <<< "$pool" |
    shuf -n "$n" --random-source=<(yes "$seed") |
    sort -t$'\t' -k2,2 -k3,3n |
    while IFS=$'\t' read -r cls file line old new; do
      next=$((next + 1))
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t-\t-\n' "$next" "$file" "$line" "$cls" "$old" "$new" >> "$table"
    done
  next=$(awk -F'\t' '/^M[0-9]/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
done
