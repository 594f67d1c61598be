-f rtl/odc.f
-GLOOP_DIFF_EN=0
