#!/bin/sh
set -e
here=$(dirname "$0")
out=${1:-build/model}
mkdir -p "$out"
cc -O2 -std=c11 -Wall -Wextra -Werror -o "$out/mzsim" "$here/mzsim.c" "$here/mz_model.c"
cc -O2 -std=c11 -Wall -Wextra -Werror -fPIC -shared -o "$out/libmzmodel.so" "$here/mz_model.c"
