`verilator_config

// Every waiver below names the rule, the file and the reason.
