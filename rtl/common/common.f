rtl/common/bbk_timebase.v
rtl/common/bbk_fifo.v
