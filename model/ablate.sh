#!/bin/sh
# run a model with one constant changed; exit 0 only if the verifier reports an error
# usage: ablate.sh MODEL CONSTANT VALUE BUILD [DEADLOCK-MODE]
set -u
model=$1
constant=$2
value=$3
build=$4
deadlock=${5:-off}
name=$(basename "$model" .m)_$(echo "$constant" | tr 'A-Z' 'a-z')
mkdir -p "$build"
sed "s/^  $constant: [a-z0-9]*;/  $constant: $value;/" "$model" > "$build/$name.m"
if cmp -s "$model" "$build/$name.m"; then
  echo "$name: constant $constant not found" >&2
  exit 2
fi
rumur --threads 2 --pack-state off --deadlock-detection "$deadlock" "$build/$name.m" -o "$build/$name.c" > /dev/null || exit 2
cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread || exit 2
timeout 600 "$build/$name" 2>&1 | grep -v '^	 thread' > "$build/$name.log"
if grep -q '^	[0-9]* error(s) found' "$build/$name.log"; then
  echo "$name: $(sed -n '/error trace for the error/{n;n;p;q}' "$build/$name.log" | sed 's/^[[:space:]]*//')"
  exit 0
fi
echo "$name: no violation found" >&2
exit 1
