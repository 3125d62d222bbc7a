#!/usr/bin/env bash
# Usage: dv/tests/cipher/split_equiv.sh COMMIT [WORK]
# Proves the cb_cipher of the working tree equal to the flat cb_cipher of COMMIT.
set -euo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
commit=${1:?name the commit of the flat cb_cipher}
work=${2:-$root/build/cipher_split_equiv}

rm -rf "$work" && mkdir -p "$work/gold" "$work/gate"
for file in cb_pkg.sv cb_aes_pkg.sv cb_cipher.sv; do
  git -C "$root" show "$commit:rtl/$file" > "$work/gold/$file"
done
for file in cb_pkg.sv cb_aes_pkg.sv cb_cipher_pkg.sv cb_cipher_key.sv cb_cipher_round_key.sv \
  cb_cipher_stream.sv cb_cipher_pipe.sv cb_cipher.sv; do
  cp "$root/rtl/$file" "$work/gate/$file"
done
cp "$root/dv/tests/cipher/split.eqy" "$root/dv/tests/cipher/boxes.sv" "$work/"

cd "$work"
if eqy -j "${JOBS:-4}" -f split.eqy > eqy.log 2>&1; then
  echo "PASS split_equiv: cb_cipher equals the flat cb_cipher of $commit"
else
  tail -20 eqy.log
  echo "FAIL split_equiv: see $work/eqy.log"
  exit 1
fi
