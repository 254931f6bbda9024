#!/bin/sh
# Applies one deliberate test bug (a sed script here) to a copy of the repository and
# runs the test on its '# run:' line; passes only if the run fails and names '# expect:',
# or, for a survivor with a '# known:' line, also if the run passes (printed KNOWN).
set -u
fault=$1
root=$2
build=$3
name=$(basename "$fault" .sed)
file=$(sed -n 's/^# file: //p' "$fault")
run=$(sed -n 's/^# run: //p' "$fault")
expect=$(sed -n 's/^# expect: //p' "$fault")
known=$(sed -n 's/^# known: //p' "$fault")  # a survivor listed in doc/known_issues.rst
[ -n "$file" ] && [ -n "$run" ] && [ -n "$expect" ] || { echo "FAIL $name: missing file, run or expect line"; exit 1; }

copy=$build/$name
rm -rf "$copy" && mkdir -p "$copy"
git -C "$root" ls-files | tar -C "$root" -cf - -T - | tar -C "$copy" -xf -
sed -f "$fault" "$root/$file" > "$copy/$file.new"
if cmp -s "$root/$file" "$copy/$file.new"; then echo "FAIL $name: the script no longer changes $file"; exit 1; fi
mv "$copy/$file.new" "$copy/$file"

set -- $run
kind=$1
if [ "$kind" = unit ]; then folder=$2 build_name=$3 test=""; else build_name=$2 test=$3; fi
case $build_name in
  min) spec="2 1 4 128 4 256 40 4" ;;
  odd) spec="3 2 12 768 6 128 40 4" ;;
  pnr) spec="4 1 8 256 8 128 40 4" ;;
  default) spec="8 4 16 2048 16 256 40 4" ;;
  solo) spec="1 8 4 128 32 256 40 4" ;;
  crowd) spec="16 1 16 128 8 128 40 4" ;;
  *) echo "FAIL $name: unknown build $build_name"; exit 1 ;;
esac
if [ "$kind" = unit ]; then
  # a BUILD given to this make (also in the environment) must not reach the bench's: its logs go under the copy
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u BUILD make -C "$copy/dv/unit/$folder" CONFIGS="$build_name" > "$copy/run.log" 2>&1
  status=$?
  logs="$copy/run.log $copy/build"
else
  # -O0 as for the mutants: the build, not the short run, is most of the time
  python3 -u "$copy/dv/run_tests.py" --build-root "$copy/build/t" --jobs 1 --units none --opt=-O0 \
    --build "$build_name:$spec" --only "$test" > "$copy/run.log" 2>&1
  status=$?
  logs="$copy/run.log $copy/build/t/$build_name/tb/logs"
fi
if [ $status -eq 0 ] && [ -n "$known" ]; then echo "KNOWN $name: '$run' passed with the bug in ($known)"; exit 0; fi
if [ $status -eq 0 ]; then echo "FAIL $name: '$run' passed with the bug in"; exit 1; fi
if ! grep -rqs --include='*.log' "$expect" $logs; then echo "FAIL $name: failed, but $expect did not fire ($copy/run.log)"; exit 1; fi
echo "PASS $name: $expect fired"
