#!/usr/bin/env bash
# Runs the top-level testbench in the team simulator, four-state from X.
# Arguments: file list, seed, plusargs.
filelist=$1
seed=$2
shift 2
exec poppy sim -f "$filelist" --top tb --seed "$seed" --timescale 1ns/1ps "$@"
