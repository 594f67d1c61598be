-f rtl/odc.f
-GNUM_PORTS=1
