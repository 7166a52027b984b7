#!/usr/bin/env bash
# Reference model checks

set -u

if [ $# -ne 1 ]; then
    echo "usage: $0 BUILD_DIR" >&2
    exit 2
fi

model_dir=$(cd "$(dirname "$0")" && pwd)
py_dir=$(cd "$model_dir/../py" && pwd)
mkdir -p "$1"
build_dir=$(cd "$1" && pwd)
cflags=(-std=c99 -O2 -Wall -Wextra -pedantic -Werror -I"$model_dir")
sources=("$model_dir/abx_model.c" "$model_dir/abx_model_job.c")
passed=0
failed=0

# Add the closing counts of one step, or one failure if it printed none
tally() {
    local log=$1 status=$2 counts
    counts=$(tail -n 1 "$log" | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$/\1 \2/p')
    if [ -z "$counts" ]; then
        echo "step printed no counts (exit $status)"
        failed=$((failed + 1))
        return
    fi
    set -- $counts
    passed=$((passed + $1))
    failed=$((failed + $2))
    if [ "$status" -ne 0 ] && [ "$2" -eq 0 ]; then
        failed=$((failed + 1))
    fi
}

# Build the self test and the shared library
echo "building the model in $build_dir"
rm -f "$build_dir/model_selftest" "$build_dir/libabx_model.so"
if gcc "${cflags[@]}" "$model_dir/model_selftest.c" "${sources[@]}" -lm -o "$build_dir/model_selftest" &&
    gcc "${cflags[@]}" -fPIC -shared "${sources[@]}" -o "$build_dir/libabx_model.so"; then
    passed=$((passed + 1))
else
    echo "build failed"
    failed=$((failed + 1))
fi

# Run the self test
echo "running model_selftest"
"$build_dir/model_selftest" 2>&1 | tee "$build_dir/model_selftest.log"
tally "$build_dir/model_selftest.log" "${PIPESTATUS[0]}"

# Set up NumPy and ml-dtypes
venv="$build_dir/venv"
echo "preparing Python environment in $venv"
if [ ! -x "$venv/bin/python" ]; then
    python3 -m venv "$venv"
fi
if ! "$venv/bin/pip" install -q -r "$py_dir/requirements.txt"; then
    echo "pip install failed"
    failed=$((failed + 1))
fi

# Run the NumPy checks
for script in check_formats check_gemm; do
    echo "running $script.py"
    "$venv/bin/python" "$py_dir/$script.py" "$build_dir" 2>&1 | tee "$build_dir/$script.log"
    tally "$build_dir/$script.log" "${PIPESTATUS[0]}"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
