-f rtl/odc.f
-GGBE_EN=0
