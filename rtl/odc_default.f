-f rtl/odc.f
