#!/bin/sh
# Generates, builds and runs one rumur checker of the protocol model, and judges its whole output.
# check.sh pass|fail MODEL BUILD_DIR NAME [MUTANT.sed] -- [CONST=VALUE ...]
set -u

expect=$1 model=$2 build=$3 name=$4
shift 4
mutant=
if [ "$1" != "--" ]; then mutant=$1; shift; fi
shift
threads=${THREADS:-2}
memory_mb=${MEMORY_MB:-}        # cap on the checker's address space (rumur has no memory option)
rumur_opts=${RUMUR_OPTS:-}      # e.g. --symmetry-reduction exhaustive, --set-capacity BYTES

die() { echo "$name: FAIL: $*"; exit 1; }

command -v rumur >/dev/null 2>&1 || die "rumur not found (Debian package rumur)"
command -v "${CC:-cc}" >/dev/null 2>&1 || die "C compiler ${CC:-cc} not found"
mkdir -p "$build" || die "cannot make $build"
src=$build/$name.m
cp "$model" "$src" || die "cannot copy $model"

# configuration: each constant must exist exactly once in the model
for setting in "$@"; do
  const=${setting%%=*} value=${setting#*=}
  [ "$(grep -c "^  $const: .*;" "$src")" = 1 ] || die "constant $const not found once in $model"
  sed -i "s/^  $const: [^;]*;/  $const: $value;/" "$src"
done

# covers this configuration cannot reach (its features are off), by a fragment of their text, each
# matching exactly one cover; dropped before the run, as rumur skips liveness after an unhit cover
old_ifs=$IFS IFS='|'
for fragment in ${DROP_COVERS:-}; do
  [ "$(grep -c "cover \"[^\"]*$fragment[^\"]*\"" "$src")" = 1 ] || die "cover '$fragment' not found once in $model"
  sed -i "s/cover \"[^\"]*$fragment[^\"]*\" [^;]*;/assert true \"cover dropped here\";/" "$src"
  echo "$name:   cover \"...$fragment...\": dropped, out of reach in this configuration"
done
IFS=$old_ifs

# seeded bug: the sed script must change the model
if [ -n "$mutant" ]; then
  cp "$src" "$src.orig"
  sed -i -f "$mutant" "$src" || die "sed failed on $mutant"
  cmp -s "$src" "$src.orig" && die "$mutant does not apply to the model"
fi

# 48-bit pointers where the CPU has no 5-level paging: the stored back-pointer of each state
# then fits with the rule number and the symmetry schedule in 8 bytes (64 bytes a state, not 72)
if [ "$(uname -m)" = x86_64 ] && ! grep -qw la57 /proc/cpuinfo; then
  rumur_opts="--pointer-bits 48 $rumur_opts"
fi
# the model's declaration order is the state order its symmetry reduction relies on
rumur_opts="--reorder-fields off $rumur_opts"
cflags="-std=c11 ${OPT:--O1}"  # -O1: the generated checker compiles in half the time of -O2
[ "$(uname -m)" = x86_64 ] && cflags="$cflags -mcx16"  # 16-byte compare-and-swap for the seen set
# shellcheck disable=SC2086
rumur --threads "$threads" --colour off $rumur_opts -o "$build/$name.c" "$src" >"$build/$name.gen.log" 2>&1 ||
  { cat "$build/$name.gen.log"; die "rumur could not generate the checker"; }
# GNU time, where present, gives the CPU time and peak memory of the compile and of the checker
timer=
[ -x /usr/bin/time ] && timer="/usr/bin/time -f %U+%S|%M -o"
cpu_of() { awk -F'[+|]' 'END { printf "%d", $1 + $2 }' "$1"; }
rm -f "$build/$name.time" "$build/$name.cc.time"
$timer ${timer:+"$build/$name.cc.time"} ${CC:-cc} $cflags -o "$build/$name" "$build/$name.c" -lpthread \
  >"$build/$name.cc.log" 2>&1 || { cat "$build/$name.cc.log"; die "checker does not compile"; }

log=$build/$name.log
start=$(date +%s)
if [ -n "$memory_mb" ]; then
  (ulimit -v $((memory_mb * 1024)) && exec $timer ${timer:+"$build/$name.time"} "$build/$name") >"$log" 2>&1
else
  $timer ${timer:+"$build/$name.time"} "$build/$name" >"$log" 2>&1
fi
rc=$?
seconds=$(( $(date +%s) - start ))

# every output line must be one the checker is known to print
awk -v name="$name" '
  # rumur exits on a failed allocation under the address-space cap; that message is unbuffered,
  # so it may open a line of the buffered report
  sub(/out of memory/, "") { oom = 1 }
  /^$/ || /^Memory usage:$/ || /^Progress Report:$/ || /^Status:$/ || /^State Space Explored:$/ { next }
  /^=+$/ || /^\t\* The size of each state is [0-9]+ bits \(rounded up to [0-9]+ bytes\)\.$/ { next }
  /^\t\* The size of the hash table is [0-9]+ slots\.$/ { next }
  # the last progress report of each thread, to say where a run that did not finish stood
  /^\t (thread [0-9]+: )?[0-9]+ states explored in [0-9]+s, with [0-9]+ rules fired and [0-9]+ states in the queue\.$/ {
    thread = ($1 == "thread") ? $2 : "0:"; if (!(thread in last)) order[++threads] = thread
    last[thread] = substr($0, 3); next }
  /^trying to prove remaining liveness constraints\.\.\.$/ || /^\t [0-9]+ constraints remaining$/ { next }
  /^\t [0-9]+ further liveness constraints proved in [0-9]+s, with [0-9]+ remaining$/ { next }
  /^\tcover ".*" hit [0-9]+ times$/ { next }
  /^\tNo error found\.$/ { ok = 1; next }
  /^\t[0-9]+ states, [0-9]+ rules fired in [0-9]+s\.$/ { states = $1; rules = $3; next }
  /^\t[0-9]+ error\(s\) found\.$/ { errors = 1; next }
  /^The following is the error trace for the error:$/ { trace = 1; getline; getline; msg = $0; next }
  trace && (/^Startstate ".*" fired\.$/ || /^Rule ".*" fired\.$/ || /^Rule ".*", .* fired\.$/) { next }
  trace && (/^[A-Za-z_][A-Za-z_0-9.\[\]]*:[A-Za-z_0-9]+$/ || /^-+$/) { next }
  /^End of the error trace\.$/ { trace = 0; next }
  /^\tliveness property ".*" violated:$/ { trace = 1; msg = $0; next }
  /^\tcover ".*" not hit$/ { uncovered = 1; msg = $0; next }
  { unknown++; if (unknown <= 5) print name ": unclassified output: " $0 }
  END {
    sub(/^\t/, "", msg)
    if (unknown) verdict = "unknown"
    else if (oom) {
      verdict = "out-of-memory"; msg = "last reports:"
      for (i = 1; i <= threads; i++) msg = msg " " last[order[i]] (i < threads ? ";" : "")
    }
    else if (ok && !errors && states != "") verdict = "pass"
    else if (errors && msg != "" && !uncovered) verdict = "violation"
    else if (uncovered) verdict = "uncovered"
    else verdict = "incomplete"
    print verdict "|" states "|" rules "|" msg
  }' "$log" >"$build/$name.verdict"
grep -v '^[a-z-]*|' "$build/$name.verdict"
IFS='|' read -r verdict states rules msg <<EOF
$(grep '^[a-z-]*|' "$build/$name.verdict")
EOF

case "$expect:$verdict" in
  pass:pass)
    [ $rc = 0 ] || die "checker exit code $rc with a clean report"
    usage=
    if [ -f "$build/$name.time" ] && [ -f "$build/$name.cc.time" ]; then
      peak_kb=$(awk -F'|' 'END { print $2 }' "$build/$name.time")
      usage=", $(cpu_of "$build/$name.time")s CPU, $((peak_kb / 1024)) MB peak;"
      usage="$usage compile $(cpu_of "$build/$name.cc.time")s CPU"
    fi
    echo "$name: PASS: $states states, $rules rules fired, ${seconds}s, $threads threads$usage"
    # a cover hit in every state belongs to a feature this configuration leaves out
    sed -n 's/^	cover \(".*"\) hit \([0-9]*\) times$/\2 \1/p' "$log" |
      while read -r hits text; do
        if [ "$hits" = "$states" ]; then
          echo "$name:   cover $text: not applicable here"
        else
          echo "$name:   cover $text: hit $hits times"
        fi
      done
    exit 0 ;;
  fail:violation)
    [ $rc != 0 ] || die "checker exit code 0 with an error report"
    echo "$name: CAUGHT: $msg"
    exit 0 ;;
  pass:violation) die "$msg (trace in $log)" ;;
  *:out-of-memory) die "out of memory under the ${memory_mb:-?} MB cap, not finished; $msg" ;;
  fail:pass) die "seeded bug not caught ($states states)" ;;
  *) die "checker result '$verdict' ($msg), exit code $rc, see $log" ;;
esac
