#!/bin/sh
# run a model with constants changed; exit 0 only if the verifier reports an error
# usage: ablate.sh MODEL CONSTANT=VALUE[,CONSTANT=VALUE] BUILD [DEADLOCK-MODE] [PROGRAM]
set -u
model=$1
settings=$2
build=$3
deadlock=${4:-off}
variant=${5:-}
name=$(basename "$model" .m)_$(echo "$settings" | tr 'A-Z,=' 'a-z__')${variant:+_v$variant}
mkdir -p "$build"
cp "$model" "$build/$name.m"
for setting in $(echo "$settings" | tr , ' '); do
  constant=${setting%%=*}
  value=${setting#*=}
  cp "$build/$name.m" "$build/$name.prev"
  sed -i "s/^  $constant: [a-z0-9]*;/  $constant: $value;/" "$build/$name.m"
  if cmp -s "$build/$name.prev" "$build/$name.m"; then
    echo "$name: constant $constant not found or unchanged" >&2
    exit 2
  fi
done
if [ -n "$variant" ]; then
  sed -i "s/^ruleset v: variant_t do/ruleset v: $variant..$variant do/" "$build/$name.m"
  grep -q "^ruleset v: $variant\.\.$variant do" "$build/$name.m" || { echo "$name: program selection not found" >&2; exit 2; }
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
