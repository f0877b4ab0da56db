-f rtl/gq_top.f
-GN_CAV=4
-GN_CH=32
-GN_LAYERS=4
