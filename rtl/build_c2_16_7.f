-f rtl/gq_top.f
-GN_CAV=2
-GN_CH=16
-GN_LAYERS=7
