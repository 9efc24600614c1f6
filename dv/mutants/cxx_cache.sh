#!/usr/bin/env bash
# Object cache for the mutant builds, as Verilator's OBJCACHE (cxx_cache.sh COMPILER ARGS...): an object
# is reused when its preprocessed source and flags match an earlier compile. Cache in $MUT_CXX_CACHE.
set -u
compiler=$1
shift
cache=${MUT_CXX_CACHE:?}
obj=""
src=""
args=()
key_args=()
prev=""
for a in "$@"; do
  case $prev in
    -o) obj=$a ;;
  esac
  case $a in
    *.cpp | *.c | *.cc) src=$a ;;
  esac
  args+=("$a")
  prev=$a
done
# Only plain compiles are cached; PCH builds, links and the rest go straight to the compiler.
if [ -z "$obj" ] || [ -z "$src" ] || [[ $obj != *.o ]] || [[ " $* " != *" -c "* ]]; then
  exec "$compiler" "$@"
fi
# Key: preprocessed text without line markers, and the flags minus output, dependency and path options.
for a in "${args[@]}"; do
  case $a in
    "$obj" | "$src" | -MMD | -MP | *.d) ;;
    -I*) key_args+=("${a##*/}") ;;
    *) key_args+=("$a") ;;
  esac
done
pp_args=()
skip=0
for a in "${args[@]}"; do
  if [ $skip = 1 ]; then skip=0; continue; fi
  case $a in
    -o | -MQ | -MF | -MT) skip=1 ;;
    -c | -MMD | -MP) ;;
    *) pp_args+=("$a") ;;
  esac
done
key=$( { printf '%s\n' "${key_args[@]}"; "$compiler" -E -P "${pp_args[@]}" 2>/dev/null; } | sha256sum | cut -c1-40)
mkdir -p "$cache"
if [ -f "$cache/$key.o" ]; then
  cp "$cache/$key.o" "$obj"
  exit 0
fi
"$compiler" "$@" || exit $?
cp "$obj" "$cache/$key.o.tmp.$$" && mv "$cache/$key.o.tmp.$$" "$cache/$key.o"
