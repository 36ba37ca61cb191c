#!/usr/bin/env bash
# ============================================================================
# sal_mutants.sh: draws and runs the RTL mutants
# ============================================================================
set -euo pipefail
export LC_ALL=C
cd "$(dirname "$0")/../.."

TABLE=dv/mutants/mutants.tsv
SEED=salerno-demod-mutants
PER_KIND=15
TIME_LIMIT=${MUTANT_TIME_LIMIT:-1800}

# ============================================================================
# Candidate lines and operators
# ============================================================================
# Candidates are code lines of the units outside every `ifdef block (checks,
# assertions, formal helpers), module headers, declarations, typedefs,
# parameter overrides, for loops and generate conditions. A line is control
# when it holds an if, case or ?: condition, a logical operator or an
# equality test, steps a value by one, or names a 1-bit signal of its file
# or a signal whose name contains a control word. Every other candidate is
# datapath.
#
# Each operator replaces its first occurrence on the line outside cast
# widths. Row N tries them in the order below from entry ((N - 1) mod 12) + 1,
# wrapping round, and takes the first that applies. The <= of a nonblocking
# assignment is never taken for a comparison.
#   ==  -> !=     &&  -> ||     <   -> <=     +   -> -
#   !x  -> x      >>> -> >>     !=  -> ==     ||  -> &&
#   <=  -> <      -   -> +      >=  -> >      >   -> >=
AWK_OPERATORS='
BEGIN {
  split(" == , && , < , + ,!, >>> , != , || , <= , - , >= , > ", from, ",")
  split(" != , || , <= , - ,, >> , == , && , < , + , > , >= ", to, ",")
  operators = 12
}
function apply(text, op,    head, rest, at, skip) {
  if (from[op] == "!") {
    at = match(text, /![^=]/)
    return at ? substr(text, 1, at - 1) substr(text, at + 1) : ""
  }
  head = ""
  rest = text
  if (from[op] == " <= " && match(text, /^[^(=?!&|<>]* <= /)) {
    head = substr(text, 1, RLENGTH)
    rest = substr(text, RLENGTH + 1)
  }
  # An operator inside the width of a cast is passed over.
  for (skip = 0; at = index(substr(rest, skip + 1), from[op]); skip += at) {
    if (substr(rest, skip + at + length(from[op])) !~ /^[A-Za-z0-9_ ]*\)\047/) {
      at += skip
      return head substr(rest, 1, at - 1) to[op] substr(rest, at + length(from[op]))
    }
  }
  return ""
}
function mutate(text, row,    step, result) {
  for (step = 0; step < operators; step++) {
    result = apply(text, (row - 1 + step) % operators + 1)
    if (result != "") return result
  }
  return ""
}
function trim(text) {
  sub(/^[ \t]+/, "", text)
  sub(/[ \t]+$/, "", text)
  return text
}
'

candidates() {
  local file
  for file in rtl/sal_*.sv; do
    case $file in rtl/sal_pkg.sv | rtl/sal_demod.sv) continue ;; esac
    awk -v OFS='\t' "$AWK_OPERATORS"'
      FNR == 1 { pass++ }
      pass == 1 {
        if ($0 !~ /\[/ && match($0, /^[ \t]*((input|output)[ \t]+)?logic[ \t]+(signed[ \t]+)?[A-Za-z_][A-Za-z0-9_]*[ \t]*[,;=)]/)) {
          name = substr($0, 1, RLENGTH - 1)
          sub(/^.*[ \t]/, "", name)
          one_bit[name] = 1
        }
        next
      }
      { text = trim($0) }
      text ~ /^`(ifdef|ifndef)/ { depth++; next }
      text ~ /^`endif/ { depth--; next }
      depth > 0 || text == "" || text ~ /^\/\// { next }
      text ~ /^module / { header = 1 }
      header { if (text ~ /^\);/) header = 0; next }
      text ~ /^typedef/ { typedef = 1 }
      typedef { if (text ~ /^}.*;$/ || (text ~ /;$/ && text !~ /{/)) typedef = 0; next }
      text ~ /^(logic|wire|bit|int|integer|localparam|parameter|genvar|function|task|import)[ \t(]/ ||
        text ~ /^[a-z][a-z0-9_]*_t[ \t]/ { declaration = 1 }
      declaration { if (text ~ /;$/) declaration = 0; next }
      text ~ /^\.[A-Z][A-Z0-9_]*[ \t]*\(/ || text ~ /^for[ \t]*\(/ || text ~ /^\$/ { next }
      text ~ /begin[ \t]*:[ \t]*g_/ { next }
      mutate(text, 1) == "" { next }
      {
        kind = "datapath"
        if (text ~ /^(end )?(else )?if \(|^(unique |priority )?case \(| \? |&&|\|\||!| == /) kind = "control"
        if (text ~ / [+-] ([A-Z0-9_]*\047\(1\)|1\047b1)/) kind = "control"
        names = text
        while (match(names, /\[[^][]*\]/)) {
          names = substr(names, 1, RSTART - 1) " " substr(names, RSTART + 1, RLENGTH - 2) " " substr(names, RSTART + RLENGTH)
        }
        count = split(names, word, /[^A-Za-z0-9_.]+/)
        for (i = 1; i <= count; i++) {
          leaf = word[i]
          sub(/^.*\./, "", leaf)
          if (leaf in one_bit ||
              ("_" leaf "_") ~ /_(valid|ready|credit|ptr|pointer|addr|address|count|counter|counters|occupancy|timer|state|flag|enable|reset|rst|sel|select|grant|pick|push|pop|full|empty|start|done|busy|active|pending|flight|request|lock|locked|drop|discard|timeout|due|irq|write|read|index|head|tail)_/)
            kind = "control"
        }
        print FILENAME, FNR, kind, text
      }' "$file" "$file"
  done
}

# ============================================================================
# draw
# ============================================================================
# Each kind is topped up to its quota from the fixed shuffle, passing over
# lines that hold a row or a row that left, so ids and lines are never reused.
next_id() {
  awk -F'\t' '{ sub(/^#/, "", $1) } $1 ~ /^[0-9]+$/ && $1 + 0 > last { last = $1 } END { print last + 1 }' "$TABLE"
}

draw() {
  local kind have next
  if [[ ! -f $TABLE ]]; then
    {
      echo "# Deliberate test bugs. sal_mutants.sh applies each to a copy of rtl/ in the build folder only."
      echo "# A row that leaves the table stays as a comment, with # before its id and the reason as its test."
      printf 'id\tunit\tline\tkind\told\tnew\ttest\n'
    } > "$TABLE"
  fi
  next=$(next_id)
  for kind in control datapath; do
    have=$(awk -F'\t' -v kind=$kind '$1 ~ /^[0-9]+$/ && $4 == kind' "$TABLE" | wc -l)
    candidates | awk -F'\t' -v kind=$kind '$3 == kind' \
      | shuf --random-source=<(yes "$SEED") \
      | awk -F'\t' -v OFS='\t' -v quota=$((PER_KIND - have)) -v row="$next" "$AWK_OPERATORS"'
          FNR == NR { if ($1 ~ /^#?[0-9]+$/) drawn[$2 "\t" $5] = 1; next }
          added < quota && !(($1 "\t" $4) in drawn) {
            print row + added, $1, $2, $3, $4, mutate($4, row + added), "tbd"
            added++
          }' "$TABLE" - >> "$TABLE"
    next=$(next_id)
  done
  awk -F'\t' '$1 ~ /^[0-9]+$/ { count[$4]++ } END { printf "draw: %d control, %d datapath rows\n", count["control"], count["datapath"] }' "$TABLE"
}

# ============================================================================
# run
# ============================================================================
# Prints killed, survived, build-error, timeout or line gone. The test fails
# on its own checks, assertions or cycle watchdog to kill a mutant, while a
# build error or the wall-clock limit is not a kill.
run() {
  local id=$1 row unit line old new test work build entry status
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$TABLE")
  [[ -n $row ]] || { echo "no row $id in $TABLE" >&2; exit 2; }
  IFS=$'\t' read -r _ unit line _ old new test <<< "$row"
  test=${2:-$test}
  [[ $test != tbd ]] || { echo "row $id has no test yet, name one" >&2; exit 2; }

  work=${BUILD_DIR:-build}/mutants/$id
  build=$work/build
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl "$work/rtl"

  # The rest of the tree is linked, so the mutant build sees the same relative
  # paths as the main build and its unchanged C++ files hit the compiler cache.
  for entry in *; do
    case $entry in rtl | build | "${work%%/*}") continue ;; esac
    ln -s "$PWD/$entry" "$work/$entry"
  done

  if ! OLD="$old" NEW="$new" awk -v line="$line" '
      FNR == line {
        indent = $0
        sub(/[^ \t].*$/, "", indent)
        text = $0
        sub(/^[ \t]+/, "", text)
        sub(/[ \t]+$/, "", text)
        if (text != ENVIRON["OLD"]) exit 1
        $0 = indent ENVIRON["NEW"]
      }
      { print }' "$unit" > "$work/$unit"; then
    echo "line gone"
    return
  fi
  diff "$unit" "$work/$unit" > "$work/mutation.diff" || true

  echo "[mutant] $id: $unit:$line against $test in $work" >&2
  status=0
  env -u MAKEFLAGS -u MFLAGS timeout "$TIME_LIMIT" make -C "$work" --no-print-directory \
    test TESTS="$test" BUILD_DIR=build > "$work/make.log" 2>&1 || status=$?
  if ((status == 124)); then
    echo timeout
  elif [[ $(cat "$build/$test/status" 2> /dev/null) == PASS ]]; then
    echo survived
  elif compgen -G "$build/*/obj/sim" > /dev/null; then
    echo killed
  else
    echo build-error
  fi
}

case ${1:-} in
  draw) draw ;;
  run) [[ $# -ge 2 ]] || { echo "usage: $0 run ID [TEST]" >&2; exit 2; }; run "$2" "${3:-}" ;;
  *) echo "usage: $0 draw | run ID [TEST]" >&2; exit 2 ;;
esac
