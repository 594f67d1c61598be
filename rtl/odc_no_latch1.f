-f rtl/odc.f
-GNUM_LATCH=1
