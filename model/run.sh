#!/bin/bash
set -u
build=$1
name=$2
model=$3
expect=$4  # pass, or the text of the error the run must stop on
shift 4
limit=${MODEL_CPU_LIMIT:-600}  # CPU seconds, five minutes on two cores
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$build"
src="$build/$name.m"
cp "$here/$model.m" "$src"

for setting in "$@"; do
  key=${setting%%=*}
  value=${setting#*=}
  if ! grep -Eq "^  $key: [0-9]+;" "$src"; then
    echo "FAIL $name: no constant $key in $model.m"
    exit 1
  fi
  sed -Ei "s/^  $key: [0-9]+;/  $key: $value;/" "$src"
done

command -v rumur > /dev/null || {
  echo "FAIL $name: rumur is not installed (Debian package rumur)"
  exit 1
}
deadlock=${MODEL_DEADLOCK:-stuttering}
rumur --quiet --threads 2 --pack-state off --deadlock-detection "$deadlock" \
  --output "$build/$name.c" "$src" || {
  echo "FAIL $name: rumur rejected the model"
  exit 1
}
${CC:-gcc} -std=c11 -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread || {
  echo "FAIL $name: verifier did not compile"
  exit 1
}

# limit CPU time rather than wall time, so a busy machine cannot fail a run
TIMEFORMAT='%R %U %S'
{ time (ulimit -t "$limit"; "$build/$name" > "$build/$name.log" 2>&1); } \
  2> "$build/$name.time"
status=$?
read -r wall user system < <(tail -n 1 "$build/$name.time")
seconds=$(awk -v w="$wall" -v u="$user" -v s="$system" \
  'BEGIN { printf "%.0f s CPU, %.0f s wall", u + s, w }')
states=$(grep -Eo '[0-9]+ states' "$build/$name.log" | tail -1)

if [ $status -ge 128 ]; then
  echo "FAIL $name: no verdict within $limit s of CPU time"
  exit 1
fi
if [ "$expect" = pass ]; then
  if [ $status -eq 0 ] && grep -q 'No error found' "$build/$name.log"; then
    echo "pass $name: no error, $states, $seconds"
    exit 0
  fi
  echo "FAIL $name: $(grep -m1 -A2 -E 'error trace for|violated|not hit' "$build/$name.log" | tr -s '\t\n' ' ')"
  exit 1
fi
verdict=$(grep -m1 -A2 -E 'error trace for the error:|liveness property .* violated|No error found' \
  "$build/$name.log" | tr -s '\t\n' ' ')
if [ $status -ne 0 ] && [[ $verdict == *"$expect"* ]]; then
  echo "pass $name: found \"$expect\", $states, $seconds"
  exit 0
fi
echo "FAIL $name: expected \"$expect\", got: $verdict"
exit 1
