#!/usr/bin/env bash
set -u
if [ $# -lt 1 ]; then
  echo "usage: run_top.sh TEST [SEED [full|reduced [NAME]]]" >&2
  echo "  SIM=verilator|alt, RTL_F=design file list, BUILD or OUT=build folder," >&2
  echo "  VL_FLAGS=extra Verilator options, PLUSARGS=extra plusargs" >&2
  exit 2
fi
test_name=$1
seed=${2:-1}
size=${3:-reduced}
report_name=${4:-$test_name}
root=$(cd "$(dirname "$0")/../.." && pwd)
sim=${SIM:-verilator}
rtl_f=${RTL_F:-$root/rtl/cb_top.f}
if [ -n "${BUILD:-}" ]; then
  build=$BUILD
elif [ -n "${OUT:-}" ]; then
  build=$OUT/dv_top
else
  build=$root/build/dv_top
fi
build=$(realpath -m "$build")
rtl_f=$(realpath -m "$rtl_f")
size_define=()
[ "$size" = reduced ] && size_define=(+define+CB_REDUCED)

finish() {
  local line=$1
  line=${line/ $test_name/ $report_name}
  echo "$line"
  [ "${line%% *}" = PASS ]
  exit $?
}

for file in "$rtl_f" "$root/dv/tb/cb_tb.f" "$root/dv/model/cb_model.c"; do
  [ -f "$file" ] || finish "FAIL $test_name: missing $file"
done

# sources: design list, testbench list, and the cipher check where cb_cipher exists
sources=()
while read -r line; do
  line=${line%%#*}
  [ -z "${line// /}" ] && continue
  case "$line" in
    /*|-*|+*) sources+=("$line") ;;
    *) sources+=("$root/$line") ;;
  esac
done < <(cat "$rtl_f" "$root/dv/tb/cb_tb.f")
if grep -q 'cb_cipher\.sv' "$rtl_f"; then
  sources+=("$root/dv/tb/cb_cipher_check.sv")
fi

include=$(verilator --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd
# each run works in a folder of its own, where it may leave files
run_dir="$build/run/$report_name"
mkdir -p "$run_dir"
log="$run_dir/$test_name.$seed.$size.$sim.log"

case "$sim" in
  verilator)
    obj="$build/vl_$size"
    # one build per size, shared by tests run in parallel
    exec 9>"$build/build.$size.lock"
    flock 9
    stamp="$obj/sources.txt"
    printf '%s\n' "${sources[@]}" "${size_define[@]}" "${VL_FLAGS:-}" > "$build/sources.$size.txt"
    newest=$(ls -t "${sources[@]/#-*/}" "$root/dv/tb/"*.svh "$root/dv/model/cb_model.c" 2>/dev/null | head -1)
    if [ ! -x "$obj/Vcb_tb_top" ] || ! cmp -s "$build/sources.$size.txt" "$stamp" || [ "$newest" -nt "$obj/Vcb_tb_top" ]; then
      verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
        --x-assign unique --x-initial unique -j "$(nproc)" \
        "${size_define[@]}" --top-module cb_tb_top -I"$root/dv/tb" ${VL_FLAGS:-} \
        "${sources[@]}" "$root/dv/model/cb_model.c" \
        -CFLAGS "-O2 -I$include" -LDFLAGS -lcrypto \
        -Mdir "$obj" -o Vcb_tb_top > "$build/build.$size.log" 2>&1 \
        || finish "FAIL $test_name: Verilator build failed (see $build/build.$size.log)"
      cp "$build/sources.$size.txt" "$stamp"
    fi
    flock -u 9
    (cd "$run_dir" && "$obj/Vcb_tb_top" +TEST="$test_name" +SEED="$seed" +VICTIMS="$run_dir/victims.txt" \
      +verilator+seed+"$seed" +verilator+rand+reset+2 ${PLUSARGS:-}) > "$log" 2>&1
    status=$?
    ;;
  alt)
    # the second simulator runs through the project's generic sim target
    defines=""
    [ "$size" = reduced ] && defines=CB_REDUCED
    make -s --no-print-directory -C "$root" sim SIM=alt OUT="$build/alt" SEED="$seed" \
      TB=cb_tb_top TEST="$report_name" DEFINES="$defines" \
      SOURCES="-I$root/dv/tb ${sources[*]}" CSRC="$root/dv/model/cb_model.c" LIBS=-lcrypto \
      PLUSARGS="+TEST=$test_name +SEED=$seed +VICTIMS=$run_dir/victims.txt ${PLUSARGS:-}" \
      > "$log" 2>&1
    status=$?
    ;;
  *)
    finish "FAIL $test_name: unknown simulator $sim"
    ;;
esac

grep -E '^(FIGURE|INFO|ERROR)' "$log" | head -40
result=$(grep -E "^(PASS|FAIL) $test_name" "$log" | tail -1)
[ -n "$result" ] || finish "FAIL $test_name: no result line, exit $status (see $log)"
[ $status -eq 0 ] || [ "${result%% *}" = FAIL ] || finish "FAIL $test_name: exit $status after PASS (see $log)"
finish "$result"
