`verilator_config

// assertions disable on reset, which verilator reports as a reset used both ways
lint_off -rule SYNCASYNCNET

// every module that imports the packages uses only some of their constants
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
