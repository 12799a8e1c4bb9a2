#!/bin/sh
# Simulator hook for dv/run_tests.py: FOLDER FILELIST TOP SEED [PLUSARGS...]
set -e
folder=$1
filelist=$2
top=$3
seed=$4
shift 4
exec poppy sim -f "$filelist" --top "$top" --seed "$seed" -initreg "random:$seed" "$@"
