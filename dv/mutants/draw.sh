#!/usr/bin/env bash
# =============================================================================
# draw.sh : draw one-line RTL mutants into the mutant table
# =============================================================================
# Usage: dv/mutants/draw.sh [-s seed] [-r revision] [-w] [count] [unit...]
# Naming units draws only from their folders under rtl/, which is how a new
# unit's share joins the table. Rows are only ever appended, and a line
# already in the table is not drawn again. Without -s the shuffle is seeded
# from the number of rows already present, as the first draws were. With -r
# only the lines added or changed since that git revision are candidates.
# With -w only the lines built for the eight-state MLSE alone are: those in a
# branch taken when STATES is MLSE_WIDE_STATES (or WIDE, BETA_BUILT), or in
# the else branch of a STATES == MLSE_STATES test.
set -euo pipefail

cd "$(dirname "$0")/../.."

seed=""
since=""
wide=0
while [[ ${1:-} == -s || ${1:-} == -r || ${1:-} == -w ]]; do
  case $1 in
    -s) seed=$2 ;;
    -r) since=$2 ;;
    -w) wide=1; shift; continue ;;
  esac
  shift 2
done
mark=""
(( wide == 0 )) || mark=" eight-state"
count=${1:-30}
units=("${@:2}")
table=dv/mutants/mutants.tsv
excluded="pkg if common top checkers lint"

# ---- Table header ------------------------------------------------------------

if [[ ! -f $table ]]; then
  cat > "$table" << 'EOF'
# Mutant table. Every row is a deliberate test bug: one fault planted on one
# line of the RTL to show that a test catches it. dv/mutants/run.sh applies it
# to a copy of the tree under build/mutants/<id>, never to the tree itself,
# and runs the test of the row (unit/<name> for a unit testbench, otherwise a
# lane test on the lane testbench at width 32).
# The origin column tells how the line was chosen. A "draw" row comes from
# draw.sh with the seed that follows the word. A "hand" row was picked by hand
# among the candidate lines of draw.sh, with the fault draw.sh plants there.
# run.sh does not read the column.
# When the line of a row no longer holds the old text, run.sh takes the one
# line of the same file that does and reports the move. With no such line, or
# more than one, the row is "line gone". A row leaves the table only when it
# no longer builds or its line is gone, and later draws only add rows.
id	unit	file	line	old	new	test	origin
EOF
fi

rows=$(grep -c -v -P '^(#|id\t)' "$table" || true)
[[ -n $seed ]] || seed="dm_lane mutants $rows"
random_source() {
  openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt -pbkdf2 < /dev/zero 2> /dev/null
}

# ---- Candidate lines ---------------------------------------------------------

# One candidate per line: file, line number, class (control or data), text.
# Declarations, comments, loop headers, generate conditions and lines no
# operator can change are left out, because their mutants fail to elaborate.
# A line whose text occurs twice in its file is left out too, because run.sh
# finds a moved line by its text.
candidates=$(
  for dir in rtl/*/; do
    unit=$(basename "$dir")
    [[ " $excluded " == *" $unit "* ]] && continue
    (( ${#units[@]} == 0 )) || [[ " ${units[*]} " == *" $unit "* ]] || continue
    for file in "$dir"*.sv; do
      [[ -f $file ]] || continue
      awk -v file="$file" -v wide="$wide" '
        function kind(line) {
          if (line ~ /if \(STATES == MLSE_STATES\)/) return "four"
          if (line ~ /if \((WIDE|BETA_BUILT|STATES == MLSE_WIDE_STATES)( && [^()]*)?\)/) return "eight"
          return "plain"
        }
        {
          text = $0; sub(/\/\/.*/, "", text)
          bare = text; sub(/^[ \t]+/, "", bare); sub(/[ \t]+$/, "", bare)
          seen[bare]++
        }

        # Branches of the eight-state build, by their begin and end
        {
          inside = 0
          for (d = 1; d <= depth; d++) if (frame[d] == "eight") inside = 1
          if (text ~ /^[ \t]*end else/) {
            last = frame[depth]
            frame[depth] = (last == "four" && text !~ /else if/) ? "eight" : \
                           (last == "eight") ? "plain" : kind(text)
          } else {
            opens = gsub(/(^|[^a-zA-Z0-9_])begin([^a-zA-Z0-9_]|$)/, "&", text)
            closes = gsub(/(^|[^a-zA-Z0-9_])end([^a-zA-Z0-9_]|$)/, "&", text)
            for (i = 0; i < closes && depth > 0; i++) depth--
            for (i = 0; i < opens; i++) frame[++depth] = (i == 0) ? kind(text) : "plain"
          }
        }
        wide && !inside { next }
        text ~ /^[ \t]*$/ { next }
        text ~ /begin : g_/ { next }
        text ~ /^[ \t]*(module|endmodule|import|input|output|inout|logic|wire|localparam|parameter|typedef|genvar|function|endfunction|end|begin|else begin|for)([^a-zA-Z0-9_]|$)/ { next }
        text !~ /(if \(| == | != | < | > | >= | \+ | - |1\047b[01]|[^a-zA-Z0-9_.]\047[01]|&&|\|\|)/ { next }
        {
          class = (text ~ /(if \(|case|\?|state|valid|ready|enable|_en[^a-zA-Z0-9_]|commit|lock|pending|count|strobe|rst_n|clear|start|done|full|empty)/) ? "control" : "data"
          found[++n] = sprintf("%s\t%d\t%s\t%s", file, NR, class, bare)
          key[n] = bare
        }
        END { for (i = 1; i <= n; i++) if (seen[key[i]] == 1) print found[i] }' "$file"
    done
  done | awk -F'\t' -v table="$table" '
    BEGIN { while ((getline row < table) > 0) { split(row, f, "\t"); used[f[3] ":" f[4]] = 1 } }
    !used[$1 ":" $2]'
)

# ---- Changed lines -----------------------------------------------------------

if [[ -n $since ]]; then
  changed=$(git diff -U0 "$since" -- rtl/ | awk '
    /^\+\+\+ b\// { file = substr($0, 7) }
    /^@@/ {
      split($3, span, ",")
      start = substr(span[1], 2)
      length_of = (span[2] == "") ? 1 : span[2]
      for (i = 0; i < length_of; i++) print file "\t" start + i
    }')
  candidates=$(awk -F'\t' 'NR == FNR { keep[$1 ":" $2] = 1; next } keep[$1 ":" $2]' \
    <(echo "$changed") <(echo "$candidates"))
fi

# ---- Shuffle -----------------------------------------------------------------

# Each class is shuffled whole and walked in order until enough of its lines
# take a fault, so a line no operator changes does not shorten the draw.
half=$(( (count + 1) / 2 ))
control=$(grep -P '\tcontrol\t' <<< "$candidates" | shuf --random-source=<(random_source) || true)
data=$(grep -P '\tdata\t' <<< "$candidates" | shuf --random-source=<(random_source) || true)

# ---- Operators ---------------------------------------------------------------

# The fixed operator list, in order. Each line takes the applicable operator
# picked by a checksum of its place, so a redraw gives the same fault.
mutate() {
  perl -e '
    my ($text, $pick) = @ARGV;
    my $paren = qr/(\((?:[^()]++|(?-1))*\))/;
    my @operators = (
      sub { $_[0] =~ s/\bif ($paren)/if (!$1)/ },                       # invert a condition
      sub { $_[0] =~ s/ == / != / || $_[0] =~ s/ != / == / },           # == to !=
      sub { $_[0] =~ s/ < / <= / || $_[0] =~ s/ > / >= / || $_[0] =~ s/ >= / > / },  # < to <=
      sub { $_[0] =~ s/ \+ / - / || $_[0] =~ s/ - / + / },              # + to -
      sub { $_[0] =~ s/1\x27b([01])/"1\x27b" . (1 - $1)/e
            || $_[0] =~ s/(?<![\w\x27])\x27([01])\b/"\x27" . (1 - $1)/e },    # swap a constant 0/1
      sub { $_[0] =~ s/ (?:&&|\|\|) (?:!?[\w.\[\]:]+|!?$paren)// },     # drop a term
      sub { $_[0] =~ s/ - 1\b(?!\x27)// || $_[0] =~ s/ \+ 1\b(?!\x27)/ + 2/ }, # off-by-one in a bound
    );
    my @results;
    for my $i (0 .. $#operators) {
      my $copy = $text;
      push @results, $copy if $operators[$i]->($copy) && $copy ne $text;
    }
    exit 1 unless @results;
    print $results[$pick % @results], "\n";
  ' "$1" "$2"
}

# An eight-state row starts on the eight-state unit or lane tests
default_test() {
  local unit=$1
  if (( wide )); then
    if [[ -f dv/unit/${unit}8/files.f ]]; then
      echo "unit/${unit}8"
    else
      awk '!/^[ \t]*(#|$)/ { print "s8w32/" $1; exit }' dv/tests/tests_s8_w32.list 2> /dev/null || echo "-"
    fi
  elif [[ -f dv/unit/$unit/files.f ]]; then
    echo "unit/$unit"
  else
    awk '!/^[ \t]*(#|$)/ { print $1; exit }' dv/tests/tests.list 2> /dev/null || echo "-"
  fi
}

# ---- Append ------------------------------------------------------------------

# Rows that left the table keep their ids, so the next id follows the highest.
last=$(grep -o -P '^m\d+(?=\t)' "$table" | tr -d m | sort -n | tail -n 1)
next=$(( 10#${last:-0} + 1 ))
added=0
take() {
  local wanted=$1 taken=0 file line class text pick new unit
  while IFS=$'\t' read -r file line class text; do
    (( taken < wanted )) || break
    [[ -n $file ]] || continue
    pick=$(printf '%s:%s' "$file" "$line" | cksum | cut -d' ' -f1)
    new=$(mutate "$text" "$pick") || continue
    unit=$(cut -d/ -f2 <<< "$file")
    printf 'm%03d\t%s\t%s\t%s\t%s\t%s\t%s\tdraw %s%s%s\n' "$next" "$unit" "$file" "$line" "$text" "$new" \
      "$(default_test "$unit")" "$seed" "${since:+ since $since}" "$mark" >> "$table"
    echo "m$(printf '%03d' "$next") $class $file:$line"
    next=$(( next + 1 ))
    taken=$(( taken + 1 ))
    added=$(( added + 1 ))
  done
}
take "$half" <<< "$control"
take "$(( count - half ))" <<< "$data"

echo "$added rows added to $table with seed '$seed'; check the test column before the first run"
