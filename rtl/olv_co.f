// Olivet-DBA sources, co build
+define+OLV_BUILD_CO
-f rtl/olv_sr.f
