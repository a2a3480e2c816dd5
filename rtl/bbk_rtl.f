+incdir+rtl
-f rtl/common/common.f
-f rtl/lanes/lanes.f
-f rtl/ingress/ingress.f
-f rtl/tracker/tracker.f
-f rtl/accumulator/accumulator.f
-f rtl/egress/egress.f
-f rtl/control/control.f
rtl/bbk_top.v
