-f rtl/gq_top.f
-GN_CAV=7
-GN_CH=32
-GN_LAYERS=7
