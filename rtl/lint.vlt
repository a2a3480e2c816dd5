`verilator_config

// Every module includes the shared definitions in its body and uses a few of
// them, so unused parameters are waived for that one file.
lint_off -rule UNUSEDPARAM -file "*rtl/bbk_defs.vh"

// SLANG
// make lint passes the text after "slang:" on to slang. The definitions file
// holds only localparams, so its warnings are all unused parameters (see above).
// slang: --suppress-warnings rtl/bbk_defs.vh
