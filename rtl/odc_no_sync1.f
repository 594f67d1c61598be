-f rtl/odc.f
-GSYNC1_EN=0
