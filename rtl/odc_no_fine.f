-f rtl/odc.f
-GFINE_EN=0
