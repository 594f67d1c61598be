-GNUM_PORTS=1
-GSYNC1_EN=0
-GNUM_LATCH=0
-GFINE_EN=0
-GHOLDOVER_EN=0
-GLOOP_DIFF_EN=0
-GGBE_EN=0
-GRING_EN=0
-GPTP_EN=0
-f rtl/odc.f
