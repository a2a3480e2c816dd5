rtl/control/bbk_job_table.v
rtl/control/bbk_reconfig.v
rtl/control/bbk_csr.v
