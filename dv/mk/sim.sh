#!/usr/bin/env bash
# Builds and runs one Verilator test; the caller passes its settings in the
# environment (see sim_rule in the Makefile).
set -uo pipefail

if [[ -z $TOP_MODULE || -z $SOURCES ]]; then
  echo "$NAME: ${NAME}_TOP or ${NAME}_SOURCES is not set"
  exit 1
fi

mkdir -p "$BUILD_DIR"
ldflags=()
if [[ -n $LDLIBS ]]; then
  ldflags=(-LDFLAGS "$LDLIBS")
fi

# shellcheck disable=SC2086
if ! "$VERILATOR" $VFLAGS --build-jobs "$JOBS" --Mdir "$BUILD_DIR/obj" --top-module "$TOP_MODULE" \
  -o sim $SOURCES $CSOURCES "${ldflags[@]}" > "$BUILD_DIR/build.log" 2>&1; then
  grep -E '^%(Error|Warning)|error:' "$BUILD_DIR/build.log" | head -n 30
  echo "$NAME: build failed, see $BUILD_DIR/build.log"
  exit 1
fi

root=$(pwd)
# shellcheck disable=SC2086
(cd "$BUILD_DIR" && SEY_ROOT="$root" timeout "$TIMEOUT" ./obj/sim $PLUSARGS) 2>&1 \
  | tee "$BUILD_DIR/run.log"
status=${PIPESTATUS[0]}

if [[ $status -eq 124 ]]; then
  echo "$NAME: timeout after ${TIMEOUT}s"
  exit 1
fi
summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$BUILD_DIR/run.log" | tail -n 1)
if [[ -z $summary ]]; then
  echo "$NAME: no summary line"
  exit 1
fi
read -r passed _ failed _ <<< "$summary"
if [[ $status -ne 0 || $failed -ne 0 || $passed -eq 0 ]]; then
  exit 1
fi
