`verilator_config

// assertions disable on reset, which verilator reports as a reset used both ways
lint_off -rule SYNCASYNCNET
