#!/usr/bin/env bash
# Runs the top-level testbench on a netlist in the team simulator, four-state from X, with the
# cell models' timing paths and checks off.
# Arguments: file list, seed, plusargs.
filelist=$1
seed=$2
shift 2
exec poppy sim -f "$filelist" --top tb --seed "$seed" --timescale 1ns/1ps -nospecify "$@"
