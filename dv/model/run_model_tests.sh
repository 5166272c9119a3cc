#!/bin/bash
# builds the reference model self-checks and runs them
set -e
cd "$(dirname "$0")/../.."
out=${MODEL_BUILD_DIR:-${BUILD_DIR:-build}/model}
mkdir -p "$out"
g++ -std=c++17 -O2 -Wall -Wextra -o "$out/model_tests" dv/model/*.cpp dv/model/tests/model_tests.cpp
"$out/model_tests"
