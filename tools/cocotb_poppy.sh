#!/bin/bash
# One cocotb test module on Poppy, called by dv/run/run.py with the toplevel and a file of sources
set -euo pipefail
top=$1
sources=$2

export PYGPI_PYTHON_BIN=$(cocotb-config --python-bin)
export GPI_USERS="$(cocotb-config --libpython);$(cocotb-config --pygpi-entry-point)"

# Poppy's two-state random start applies to one module, named in the suite's sim.toml
random_init=()
if [[ -n ${SIM_RANDOM_INIT:-} ]]; then
  random_init=(--two-state="random:$COCOTB_RANDOM_SEED" --two-state-module "$SIM_RANDOM_INIT")
fi

# One thread on one evaluation path (--threads 1 --repeat): a run gives the same result however
# loaded the machine is, and the CI's parallel jobs already fill every core
exec poppy sim --threads 1 --repeat -f "$sources" --top "$top" --timescale 1ns/1ps --seed "$COCOTB_RANDOM_SEED" \
  -vpi "$(cocotb-config --lib-name-path vpi icarus)" "${random_init[@]}"
