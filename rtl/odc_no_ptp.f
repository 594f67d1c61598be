-f rtl/odc.f
-GPTP_EN=0
