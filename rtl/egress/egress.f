+incdir+rtl/egress
rtl/egress/bbk_reply_pool.v
rtl/egress/bbk_egress_reply_queue.v
rtl/egress/bbk_egress_enq.v
rtl/egress/bbk_egress_drr.v
rtl/egress/bbk_egress_offer.v
rtl/egress/bbk_egress_purge.v
rtl/egress/bbk_egress_sched.v
rtl/egress/bbk_result_header.v
rtl/egress/bbk_result_params.v
rtl/egress/bbk_result_lines.v
rtl/egress/bbk_result_reread.v
rtl/egress/bbk_result_commit.v
rtl/egress/bbk_result_take.v
rtl/egress/bbk_result_status.v
rtl/egress/bbk_result_port.v
rtl/egress/bbk_egress_buffer.v
rtl/egress/bbk_egress.v
