`verilator_config

// Every module includes the shared definitions in its body and uses a few of
// them. Verilator 5.052 drops a file-scoped waiver once a file has been
// included twice, so unused parameters are waived everywhere here and slang
// checks them instead, outside the definitions file.
lint_off -rule UNUSEDPARAM

// SLANG
// make lint passes the text after "slang:" on to slang. The definitions file
// holds only localparams, so its warnings are all unused parameters.
// slang: -Wunused-parameter --suppress-warnings rtl/bbk_defs.vh
