-f rtl/gq_top.f
-GN_CAV=3
-GN_CH=16
-GN_LAYERS=8
