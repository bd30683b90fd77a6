#!/usr/bin/env bash
# Merges the coverage counts of the tests, checks line and branch coverage of rtl/ and checks
# that every cover property of dv/coverage was hit.
# Usage: dv/coverage/report.sh BUILD_DIR PERCENT TEST...
set -euo pipefail
build=$1
minimum=$2
shift 2
out=$build/report
rm -rf "$out"
mkdir -p "$out"

# COUNTS OF EVERY TEST
counts=()
for test in "$@"; do
  dat=$build/logs/${test//\//_}.dat
  if [ ! -s "$dat" ]; then
    echo "coverage: $test wrote no counts to $dat"
    exit 1
  fi
  counts+=("$dat")
done

# MERGE BY SOURCE LINE
# Verilator names a point by its instance and module variant as well. Both are dropped, so the
# point is the file, line, column, type and branch, and the design unit of the report is the file.
awk -v out="$out/points.dat" -v covers="$out/cover_counts.txt" '
  BEGIN { print "# SystemC::Coverage-3" > out; printf "" > covers }
  /^#/ { next }
  /^C / {
    start = index($0, "'"'"'") + 1
    stop = length($0) - index(reverse($0), "'"'"'")
    key = substr($0, start, stop - start + 1)
    count = substr($0, stop + 2) + 0
    delete field
    fields = split(key, pieces, "\001")
    for (i = 2; i <= fields; i++) {
      mark = index(pieces[i], "\002")
      field[substr(pieces[i], 1, mark - 1)] = substr(pieces[i], mark + 1)
    }
    if (!("f" in field) || !("l" in field) || !("t" in field)) {
      print "coverage: unreadable point in " FILENAME ": " $0 > "/dev/stderr"
      failed = 1
      exit 1
    }
    # Cover properties live in the bind modules and are counted by name
    if (field["t"] == "user") {
      if (field["f"] !~ /^dv\/coverage\// || !("o" in field)) {
        print "coverage: cover property outside dv/coverage, " field["f"] ":" field["l"] > "/dev/stderr"
        failed = 1
        exit 1
      }
      cover_total[field["o"]] += count
      next
    }
    if (field["f"] !~ /^rtl\// || field["f"] ~ /^rtl\/macros\//) {
      print "coverage: point outside the product RTL, " field["f"] ":" field["l"] > "/dev/stderr"
      failed = 1
      exit 1
    }
    name = "\001f\002" field["f"] "\001l\002" field["l"] "\001n\002" field["n"] "\001t\002" field["t"] \
      "\001page\002v_" field["t"] "/" field["f"] "\001o\002" field["o"]
    if (!(name in total)) span[name] = field["S"]
    total[name] += count
    next
  }
  { print "coverage: unreadable line in " FILENAME ": " $0 > "/dev/stderr"; failed = 1; exit 1 }
  END {
    if (failed) exit 1
    for (name in total) printf "C '"'"'%s\001S\002%s\001h\002rtl'"'"' %d\n", name, span[name], total[name] >> out
    for (name in cover_total) printf "%s %d\n", name, cover_total[name] >> covers
  }
  function reverse(text,    result, i) {
    result = ""
    for (i = length(text); i > 0; i--) result = result substr(text, i, 1)
    return result
  }
' "${counts[@]}"

verilator_coverage --write "$out/merged.dat" "$out/points.dat"
verilator_coverage --report summary,hier "$out/merged.dat" > "$out/summary.txt"
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" > /dev/null

status=0

# FIGURES
# The whole design comes first, then every file from the design unit section of the report.
awk -v minimum="$minimum" '
  function take(text, kind,    parts) {
    if (match(text, /\( *[0-9]+\/ *[0-9]+\)/) == 0) return 0
    split(substr(text, RSTART + 1, RLENGTH - 2), parts, "/")
    hit[kind] = parts[1] + 0
    all[kind] = parts[2] + 0
    return 1
  }
  /^Coverage Summary:/ { section = "design"; next }
  /^Design Unit Coverage Summary:/ { section = "files"; next }
  /^[^ ]/ { section = "" ; next }
  section == "design" && ($1 == "line" || $1 == "branch") {
    if (!take($0, $1)) { print "coverage: unreadable report line: " $0; broken = 1 }
    found[$1] = 1
    design_hit[$1] = hit[$1]
    design_all[$1] = all[$1]
  }
  section == "files" && /^  [^ ]/ { file = $1; files[file] = 1; next }
  section == "files" && ($1 == "line" || $1 == "branch") && file != "" {
    if (!take($0, $1)) { print "coverage: unreadable report line: " $0; broken = 1 }
    file_hit[file, $1] = hit[$1]
    file_all[file, $1] = all[$1]
  }
  END {
    if (broken || !found["line"] || !found["branch"] || design_all["line"] == 0 || design_all["branch"] == 0) {
      print "coverage: the report has no line or branch figure for the design"
      exit 1
    }
    left = 0
    for (file in files) {
      points = file_all[file, "line"] + file_all[file, "branch"]
      rank[file] = points ? (file_hit[file, "line"] + file_hit[file, "branch"]) / points : 1
      left++
    }
    count = 0
    print "least covered files, line and branch points hit:"
    while (count < 20 && count < left) {
      lowest = ""
      for (file in rank) if (lowest == "" || rank[file] < rank[lowest] || (rank[file] == rank[lowest] && file < lowest)) lowest = file
      printf "  %-40s line %5d/%-5d branch %5d/%-5d\n", lowest, file_hit[lowest, "line"], file_all[lowest, "line"],
        file_hit[lowest, "branch"], file_all[lowest, "branch"]
      delete rank[lowest]
      count++
    }
    passed = 1
    split("line branch", kinds, " ")
    for (k = 1; k <= 2; k++) {
      kind = kinds[k]
      printf "%s coverage of rtl/: %.1f%% (%d of %d points), minimum %d%%\n", kind,
        100 * design_hit[kind] / design_all[kind], design_hit[kind], design_all[kind], minimum
      if (design_hit[kind] * 100 < minimum * design_all[kind]) passed = 0
    }
    exit !passed
  }
' "$out/summary.txt" || status=1

# COVER PROPERTIES
# Every property written in the bind modules must appear in the counts with at least one hit.
sources=("$(dirname "$0")"/dhk_cover_*.sv)
[ -e "${sources[0]}" ] || { echo "coverage: no cover modules in dv/coverage"; exit 1; }
# Verible may put the label on its own line above the property, so both forms count.
awk '
  { line = $0 }
  held != "" && line ~ /^[[:space:]]*cover property/ { print held }
  { held = "" }
  line ~ /^[[:space:]]*c_[A-Za-z0-9_]+[[:space:]]*:[[:space:]]*cover property/ {
    sub(/^[[:space:]]*/, "", line); sub(/[[:space:]]*:.*/, "", line); print line
  }
  line ~ /^[[:space:]]*c_[A-Za-z0-9_]+[[:space:]]*:[[:space:]]*$/ {
    held = line; sub(/^[[:space:]]*/, "", held); sub(/[[:space:]]*:.*/, "", held)
  }
' "${sources[@]}" | sort -u > "$out/cover_names.txt"
[ -s "$out/cover_names.txt" ] || { echo "coverage: no cover property found in dv/coverage"; exit 1; }
# A point that no test reaches yet stays a failure unless dv/known_issues.txt lists it as
# cover:NAME with its reason.
known=$(dirname "$0")/../known_issues.txt
awk '
  FILENAME == ARGV[1] { if ($1 ~ /^cover:/) listed[substr($1, 7)] = 1; next }
  FILENAME == ARGV[2] { count[$1] = $2; next }
  {
    all++
    if (!($1 in count)) { print "cover point not built into any simulator: " $1; missed++; unexpected++ }
    else if (count[$1] == 0 && ($1 in listed)) { print "cover point not hit: " $1 " (known issue)"; missed++ }
    else if (count[$1] == 0) { print "cover point not hit: " $1; missed++; unexpected++ }
  }
  END {
    printf "cover points hit: %d of %d\n", all - missed, all
    exit unexpected != 0
  }
' "$known" "$out/cover_counts.txt" "$out/cover_names.txt" || status=1
exit $status
