-f rtl/gq_top.f
-GN_CAV=6
-GN_CH=16
-GN_LAYERS=5
