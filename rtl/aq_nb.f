-f rtl/aq_rtl.f
-GWIDEBAND=0
