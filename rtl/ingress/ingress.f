+incdir+rtl
rtl/ingress/bbk_csum_tree.v
rtl/ingress/bbk_ingress_header.v
rtl/ingress/bbk_ingress_parser.v
rtl/ingress/bbk_payload_buffer.v
rtl/ingress/bbk_ingress_port.v
rtl/ingress/bbk_admit_merge.v
rtl/ingress/bbk_ingress.v
