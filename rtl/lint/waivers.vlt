`verilator_config

// The shared definitions are included into every module body, and each module uses only a few.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'GCTP_*'"
