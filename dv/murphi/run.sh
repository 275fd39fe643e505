#!/bin/sh
# Checks each model as written, then once with each of its fixes switched off;
# every such variant must end in a counterexample.
set -u
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/model}
mkdir -p "$out"
status=0

check() {
  name=$1
  src=$2
  expect=$3
  rumur --deadlock-detection stuck "$src" --output "$out/$name.c" >"$out/$name.gen.log" 2>&1 &&
    cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >"$out/$name.cc.log" 2>&1 || {
    echo "FAIL $name: does not build"
    status=1
    return
  }
  timeout 300 "$out/$name" >"$out/$name.log" 2>&1
  rc=$?
  states=$(grep -o '[0-9]* states' "$out/$name.log" | tail -1)
  if [ "$expect" = pass ] && [ $rc -eq 0 ]; then
    echo "PASS $name ($states)"
  elif [ "$expect" = fail ] && [ $rc -eq 1 ]; then
    echo "PASS $name: $(grep -A2 'error trace for' "$out/$name.log" | tail -1 | sed 's/^[[:space:]]*//')"
  else
    echo "FAIL $name: exit $rc, expected the model to $expect"
    status=1
  fi
}

for model in slot_protocol pipeline; do
  check "$model" "$here/$model.m" pass
  for fix in $(sed -n 's/^  \([A-Z][A-Za-z]*\): true;$/\1/p' "$here/$model.m"); do
    sed "s/^  $fix: true;/  $fix: false;/" "$here/$model.m" >"$out/${model}_no$fix.m"
    check "${model}_no$fix" "$out/${model}_no$fix.m" fail
  done
done
exit $status
