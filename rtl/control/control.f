rtl/control/bbk_job_table.v
rtl/control/bbk_reconfig_release.v
rtl/control/bbk_reconfig.v
rtl/control/bbk_csr_axil.v
rtl/control/bbk_csr_regs.v
rtl/control/bbk_csr_count_bank.v
rtl/control/bbk_csr_counters.v
rtl/control/bbk_csr.v
