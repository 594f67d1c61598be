-f rtl/odc.f
-GHOLDOVER_EN=0
